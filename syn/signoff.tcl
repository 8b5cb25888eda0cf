# Sign-off figures of the routed design that do not depend on the corner
# The slacks of each corner are written by signoff_corner.tcl, in a timing session of that corner alone.

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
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
puts $out "unrouted_nets $unrouted"
close $out
