# Slow-corner timing of a synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Leave out recovery and removal checks. Resets are not buffered before
# placement, so only data pins have meaningful timing here.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(WORK_HOME)/timing.rpt
set corner WC

# Read cell count and area from the synthesis statistics
set cells unknown
set area unknown
set stat [open $::env(REPORTS_DIR)/synth_stat.txt r]
foreach line [split [read $stat] "\n"] {
  if {$cells eq "unknown" && [regexp {^\s*(\d+)\s+(\S+)\s+cells$} $line -> count value]} {
    set cells $count
    set area $value
  }
}
close $stat

# Write the detailed paths
report_checks -path_delay max -corner $corner -format end -group_path_count 20 \
  -endpoint_path_count 1 -digits 1 > $report_file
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
puts $out "area             $area um^2"
puts $out [format "worst slack      %.1f ps at corner %s, period 3000 ps" $worst $corner]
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
