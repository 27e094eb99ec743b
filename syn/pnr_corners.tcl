# Karakul-QRS layout figures per corner

# Run by the flow after its final report, with the routed design and its
# extracted parasitics loaded. Each line is "name value", read by pnr_report.py.
set report [open $::env(REPORTS_DIR)/krk_corners.rpt w]

# Cells and utilization, physical-only cells left out
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "area [format %.1f $area]"
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($units * $units)}]
puts $report "core_area [format %.1f $core_area]"
puts $report "utilization [format %.1f [expr {100.0 * $area / $core_area}]]"

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# Worst setup and hold slack of each corner, in picoseconds
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report "setup_$corner [format %.1f $setup]"
  puts $report "hold_$corner [format %.1f $hold]"

  # Recovery and removal of the asynchronous clears, from the reset port.
  # A unit with no such check writes none, which the table reads as a fault.
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -corner $corner -path_group asynchronous -path_delay $delay \
      -group_path_count 1]
    if {[llength $paths]} {
      set slack [sta::time_sta_ui [[lindex $paths 0] slack]]
      puts $report "${check}_$corner [format %.1f $slack]"
    } else {
      puts $report "${check}_$corner none"
    }
  }
}
close $report

# Keep the worst paths of each corner for the reader
set paths $::env(REPORTS_DIR)/krk_paths.rpt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 3 -fields {fanout cap slew} >> $paths
  report_checks -corner $corner -path_delay min -group_path_count 3 -fields {fanout cap slew} >> $paths
  report_checks -corner $corner -path_group asynchronous -path_delay min_max -fields {fanout cap slew} \
    >> $paths
}
