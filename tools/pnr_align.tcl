# Port clock alignment for laypnr, and the layout's own settings of each step

# Give clk_ports the arrival of clk at the registers, and keep it so at every step
align_virtual_clocks -follow clk_ports
if { [info exists ::env(LAYOUT_HOOK_TCL)] } {
  source $::env(LAYOUT_HOOK_TCL)
}
