# Sign-off figures of the routed design

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set paths_file $::env(REPORTS_DIR)/6_signoff_paths.rpt
set block [ord::get_db_block]

# Count logic cells and macros
set cell_count 0
set macro_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if { [string match BLOCK* [$master getType]] } {
    incr macro_count
  } elseif { [$master isFiller] || [$master getType] eq "CORE_WELLTAP"
             || [string match ENDCAP* [$master getType]]
             || [regexp {^(TAPCELL|FILLER|DECAP)} $name] } {
    continue
  } else {
    incr cell_count
  }
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
}

# Measure the area used inside the core
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] }]
set utilization [expr { 100.0 * $cell_area / $core_area }]

# Count signal nets that have pins to join but no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {SIGNAL CLOCK RESET} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# Write one line per figure
set out [open $report_file w]
puts $out "cells $cell_count"
puts $out "macros $macro_count"
puts $out [format "utilization %.1f" $utilization]
puts $out [format "core_area_um2 %.0f" [expr { $core_area / $dbu / $dbu }]]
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
foreach corner $::env(CORNERS) {
  puts $out "setup_slack $corner [slack_ps [sta::worst_slack -corner $corner -max]]"
  puts $out "hold_slack $corner [slack_ps [sta::worst_slack -corner $corner -min]]"
}
puts $out "unrouted_nets $unrouted"
close $out

# Write the worst paths of each corner
set out [open $paths_file w]
close $out
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set out [open $paths_file a]
    puts $out "corner $corner, path delay $delay"
    close $out
    report_checks -corner $corner -path_delay $delay -group_path_count 5 -endpoint_path_count 1 \
      -fields {slew cap fanout} -format full_clock_expanded >> $paths_file
  }
}

# Write the worst setup paths that end at edge-triggered registers and macros
# The five worst setup ends of each corner are often clock-gate latches that borrow time at a
# slack of zero, which hide the worst flip-flop path behind them.
foreach corner $::env(CORNERS) {
  set out [open $paths_file a]
  puts $out "corner $corner, path delay max, edge-triggered ends"
  close $out
  if { [catch { report_checks -corner $corner -path_delay max -to [all_registers -edge_triggered -data_pins] \
                  -group_path_count 5 -endpoint_path_count 1 -fields {slew cap fanout} >> $paths_file } message] } {
    set out [open $paths_file a]
    puts $out "report failed: $message"
    close $out
  }
}
