# Sign-off timing of a routed unit at one corner, run by laypnr in the flow's environment
# The corner is timed alone, so that the port clock follows the clock tree of that corner. Timed
# together, the port clock takes one latency that spans both corners (LPN-0102), and each corner's
# ports are then timed against the other corner's tree as well.
set corner $::env(SIGNOFF_CORNER)
define_corners $corner
foreach file $::env(${corner}_LIB_FILES) {
  read_liberty -corner $corner $file
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
set_propagated_clock [get_clocks clk]
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef
align_virtual_clocks clk_ports
source $::env(SIGNOFF_CORNER_TCL)
