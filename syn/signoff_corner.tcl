# Sign-off slacks and worst paths of one corner of the routed design
# Sourced once for each corner, in a timing session of that corner alone.

set corner $::env(SIGNOFF_CORNER)
set report_file $::env(REPORTS_DIR)/6_signoff_$corner.rpt
set paths_file $::env(REPORTS_DIR)/6_signoff_paths_$corner.rpt

# Round each slack to 1 fs
# A latch that borrows time has a slack of exactly zero at its D pin, which floating point can
# leave a few attoseconds below zero. Rounded, such a zero is written as 0.000, while a slack of
# -0.001 ps or worse keeps its sign and is counted as missed.
proc slack_ps { value } {
  set rounded [expr { round($value * 1000.0) / 1000.0 }]
  if { $rounded == 0.0 } {
    set rounded 0.0
  }
  return [format "%.3f" $rounded]
}
set out [open $report_file w]
puts $out "setup_slack $corner [slack_ps [sta::worst_slack -corner $corner -max]]"
puts $out "hold_slack $corner [slack_ps [sta::worst_slack -corner $corner -min]]"
close $out

# Write the worst paths of the corner
set out [open $paths_file w]
close $out
foreach delay {max min} {
  set out [open $paths_file a]
  puts $out "corner $corner, path delay $delay"
  close $out
  report_checks -corner $corner -path_delay $delay -group_path_count 5 -endpoint_path_count 1 \
    -fields {slew cap fanout} -format full_clock_expanded >> $paths_file
}

# Write the worst setup paths that end at edge-triggered registers and macros
# The five worst setup ends are often clock-gate latches that borrow time at a slack of zero, which
# hide the worst flip-flop path behind them.
set out [open $paths_file a]
puts $out "corner $corner, path delay max, edge-triggered ends"
close $out
if { [catch { report_checks -corner $corner -path_delay max -to [all_registers -edge_triggered -data_pins] \
                -group_path_count 5 -endpoint_path_count 1 -fields {slew cap fanout} >> $paths_file } message] } {
  set out [open $paths_file a]
  puts $out "report failed: $message"
  close $out
}
