# Settings of the layout's timing repair, sourced before every step of the flow

# Hold repair may pad nearly every register of a unit
# A unit laid out alone has ports in front of most of its registers, and each input path takes the
# earliest arrival of the clock tree as the port clock and meets registers at the latest, so its
# hold repair needs more buffers than the default limit of 20 % of the cells. The limit
# is raised for the repair of every step; what hold still misses fails the sign-off.
if { [info procs ::gva_repair_timing_helper] eq "" && [info procs ::repair_timing_helper] ne "" } {
  rename ::repair_timing_helper ::gva_repair_timing_helper
  proc ::repair_timing_helper { args } {
    ::gva_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
