# Slow-corner timing of one module

set module $::env(KRK_MODULE)
set report_file $::env(KRK_REPORT)
set path_count 5

# Read the cell libraries, the models of the modules below and the netlist
foreach lib $::env(KRK_LIBS) {
  read_liberty $lib
}
set models {}
foreach lib $::env(KRK_MODELS) {
  read_liberty $lib
  lappend models [file rootname [file tail $lib]]
}
read_verilog $::env(KRK_NETLIST)
link_design $module
read_sdc $::env(KRK_SDC)

# Give each input the worst slew and each output the largest load that a
# parent puts on it. The model then holds the slow first gate behind a loaded
# driver, and the paths inside see the load on a driver shared with an output.
if {$::env(KRK_SLEWS) ne ""} {
  set slews [open $::env(KRK_SLEWS) r]
  foreach line [split [read $slews] "\n"] {
    lassign $line kind port value
    if {$kind eq "input"} {
      set_input_transition $value [get_ports $port]
    } elseif {$kind eq "output"} {
      set_load $value [get_ports $port]
    }
  }
  close $slews
}

# Leave out recovery and removal checks. Resets are not buffered before
# placement, so only data pins have meaningful timing here.
set sta_recovery_removal_checks_enabled 0

# Keep port paths apart from the paths between flops, macros and models
set inputs [all_inputs -no_clocks]
if {[llength $inputs]} {
  group_path -name input -from $inputs
}
if {[llength [all_outputs]]} {
  group_path -name output -to [all_outputs]
}
set groups {internal core_clock input input output output}

# Name the child instance that a pin belongs to
proc child_of_top {pin models} {
  if {[$pin is_top_level_port]} {
    return "port [get_full_name $pin]"
  }
  set instance [$pin instance]
  set top [sta::top_instance]
  while {[$instance parent] ne $top} {
    set instance [$instance parent]
  }
  set cell [[$instance cell] name]
  if {[$instance is_leaf] && [lsearch -exact $models $cell] < 0} {
    return ""
  }
  return "[get_full_name $instance] ($cell)"
}

proc crossings {path_end models} {
  set crossed {}
  set pins [lreverse [[$path_end path] pins]]
  set start [get_full_name [get_property $path_end startpoint]]
  while {[llength $pins] > 1 && [get_full_name [lindex $pins 0]] ne $start} {
    set pins [lrange $pins 1 end]
  }
  foreach pin $pins {
    set child [child_of_top $pin $models]
    if {$child ne "" && $child ne [lindex $crossed end]} {
      lappend crossed $child
    }
  }
  if {![llength $crossed]} {
    return "own logic only"
  }
  return [join $crossed " > "]
}

# A path from an input to an output belongs to the input group alone
proc from_input {name path_end} {
  return [expr {$name eq "output" && [[get_property $path_end startpoint] is_top_level_port]}]
}

# Write the constraint check, the worst endpoints and the worst path per group
set out [open $report_file w]
puts $out "== $module, constraint check (empty when clean)"
close $out
check_setup -verbose >> $report_file
set result [open $::env(KRK_RESULT) w]
puts $result "cells\t[sta::network_leaf_instance_count]"
foreach {name group} $groups {
  if {![sta::is_path_group_name $group]} {
    puts $result "${name}_slack\tnone"
    puts $result "${name}_tns\t0"
    puts $result "${name}_failing\t0"
    continue
  }
  set out [open $report_file a]
  puts $out "== group $group"
  close $out
  report_checks -path_delay max -path_group $group -format end -group_path_count 20 \
    -endpoint_path_count 1 -digits 1 >> $report_file
  report_checks -path_delay max -path_group $group -format full -fields {fanout cap slew} \
    -digits 1 >> $report_file

  # Sum the failing endpoints of the group and sort them by the instances
  # that their paths cross, with the instance indices left out. A path end
  # dies at the next search, so keep only the pins and slack of each kind.
  set failing [find_timing_paths -path_delay max -path_group $group -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  set tns 0.0
  set skipped 0
  set kinds {}
  foreach path_end $failing {
    if {[from_input $name $path_end]} {
      incr skipped
      continue
    }
    set slack [sta::time_sta_ui [$path_end slack]]
    set tns [expr {$tns + $slack}]
    set kind [regsub -all {\[[0-9]+\]} [crossings $path_end $models] {[*]}]
    if {[dict exists $kinds $kind]} {
      dict set kinds $kind count [expr {[dict get $kinds $kind count] + 1}]
    } else {
      dict set kinds $kind [dict create count 1 slack $slack \
        start [get_property $path_end startpoint] end [get_property $path_end endpoint]]
    }
  }
  puts $result [format "%s_tns\t%.1f" $name $tns]
  puts $result "${name}_failing\t[expr {[llength $failing] - $skipped}]"

  # Keep the worst paths
  set worst [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 1000 -endpoint_path_count 1]
  set worst [lrange [lmap path_end $worst {
    if {[from_input $name $path_end]} {
      continue
    }
    set path_end
  }] 0 [expr {$path_count - 1}]]
  if {[llength $worst]} {
    puts $result [format "%s_slack\t%.1f" $name [sta::time_sta_ui [[lindex $worst 0] slack]]]
  } else {
    puts $result "${name}_slack\tnone"
  }
  foreach path_end $worst {
    puts $result [format "path\t%s\t%.1f\t%s\t%s\t%s" $name \
      [sta::time_sta_ui [$path_end slack]] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] [crossings $path_end $models]]
  }

  # Report the worst path of each kind of failing path
  dict for {kind entry} $kinds {
    dict with entry {
      puts $result [format "failing\t%s\t%d\t%.1f\t%s\t%s\t%s" $name $count $slack \
        [get_full_name $start] [get_full_name $end] $kind]
      set out [open $report_file a]
      puts $out "== failing in group $group, $count endpoints through $kind"
      close $out
      report_checks -path_delay max -from $start -to $end -format full \
        -fields {fanout cap slew} -digits 1 >> $report_file
    }
  }
}
close $result

# Record the slew at every input and the load at every output of every model
# instance for the next pass
set slews [open $::env(KRK_SLEW_OUT) w]
set scene [sta::cmd_scene]
foreach model $models {
  foreach instance [get_cells -quiet -filter "ref_name == $model" *] {
    foreach pin [get_pins -of_objects $instance -filter "direction == input"] {
      puts $slews [format "%s\tinput\t%s\t%.2f" $model [$pin port_name] \
        [get_property $pin slew_max]]
    }
    foreach pin [get_pins -of_objects $instance -filter "direction == output"] {
      set load [sta::capacitance_sta_ui [[$pin net] capacitance $scene max]]
      puts $slews [format "%s\toutput\t%s\t%.2f" $model [$pin port_name] $load]
    }
  }
}
close $slews

# Write the model that the parent reads in place of this netlist
if {$::env(KRK_MODEL_OUT) ne ""} {
  write_timing_model -library_name $module -cell_name $module $::env(KRK_MODEL_OUT)
}
