# =============================================================================
# rp_corner_report.tcl : per-corner slack, size and routing of the final layout
# =============================================================================

set summary $::env(REPORTS_DIR)/rp_summary.rpt
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]

# size
set cell_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cell_count
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
set cell_area [expr { $cell_area / ($dbu * $dbu) }]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]

# nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set out [open $summary w]
puts $out "cells $cell_count"
puts $out [format "area %.1f" $cell_area]
puts $out [format "utilization %.1f" [expr { 100.0 * $cell_area / $core_area }]]
puts $out "unrouted $unrouted"
close $out

# worst slack of each corner, in ps
set out [open $summary a]
foreach corner [sta::corners] {
  puts $out "corner [$corner name]"
  foreach path_delay {max min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $corner $path_delay]]
    puts $out [format "worst slack %s %.1f" $path_delay $slack]
  }
}
close $out
