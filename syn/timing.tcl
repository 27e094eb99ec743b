# Slow-corner timing of a synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Leave out recovery and removal checks. Resets are not buffered before
# placement, so only data pins have meaningful timing here.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(WORK_HOME)/timing.rpt
set corner WC

# Read cell count and area from the synthesis statistics. The last section
# holds the whole design, also when the hierarchy is kept.
set stat [open $::env(REPORTS_DIR)/synth_stat.txt r]
set text [read $stat]
close $stat
set total [string range $text [string last "\n=== " $text] end]
set cells unknown
set area unknown
set macros {}
foreach line [split $total "\n"] {
  if {$cells eq "unknown" && [regexp {^\s*(\d+)\s+(?:\S+\s+)?cells$} $line -> count]} {
    set cells $count
  }
  if {[regexp {^\s*(\d+)\s+\S+\s+(fake\S+)$} $line -> count macro]} {
    lappend macros "$count $macro"
  }
}
foreach line [split $text "\n"] {
  if {[regexp {Chip area for (?:top )?module '.*': (\S+)} $line -> value]} {
    set area [format %.1f $value]
  }
}

# Write the constraint check and the detailed paths
set out [open $report_file w]
puts $out "== constraint check (empty when clean)"
close $out
check_setup -verbose >> $report_file
report_checks -path_delay max -corner $corner -format end -group_path_count 20 \
  -endpoint_path_count 1 -digits 1 >> $report_file
report_checks -path_delay max -corner $corner -format full_clock -fields {fanout cap slew} \
  -digits 1 >> $report_file

# Find the worst path between flops, apart from the port budgets
set internal [find_timing_paths -path_delay max -corner $corner \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
set internal_slack none
if {[llength $internal]} {
  set internal_slack [format %.1f [sta::time_sta_ui [[lindex $internal 0] slack]]]
}

# Write the summary that make prints
set worst [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set violations [sta::endpoint_violation_count max]
set out [open $report_file a]
puts $out "== summary"
puts $out "design           $::env(DESIGN_NAME)"
puts $out "cells            $cells"
puts $out "area             $area um^2, macros included"
puts $out "macros           [expr {[llength $macros] ? [join $macros {, }] : {none}}]"
set period [get_property [get_clocks core_clock] period]
puts $out [format "worst slack      %.1f ps at corner %s, period %.0f ps" $worst $corner $period]
puts $out [format "total negative   %.1f ps over %d endpoints" $tns $violations]
puts $out [format "flop to flop     %s ps worst slack" $internal_slack]
puts $out "== worst path"
close $out
report_checks -path_delay max -corner $corner -format full -digits 1 >> $report_file
if {[llength $internal]} {
  set out [open $report_file a]
  puts $out "== worst flop to flop path"
  close $out
  report_checks -path_delay max -corner $corner -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -format full -digits 1 >> $report_file
}
