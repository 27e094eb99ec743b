# Karakul-QRS timing constraints

# One clock of 333.33 MHz, in picoseconds
set clock_period 3000
set clock_port [get_ports clk_i]
create_clock -name core_clock -period $clock_period $clock_port
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets: a neighbour flop launches or captures every port
set input_delay_max [expr {$clock_period * 0.25}]
set input_delay_min [expr {$clock_period * 0.05}]
set output_delay_max [expr {$clock_period * 0.25}]
set output_delay_min [expr {$clock_period * 0.02}]

set reset_port [get_ports rst_ni]
set data_inputs {}
foreach port [all_inputs] {
  if {$port != $clock_port && $port != $reset_port} {
    lappend data_inputs $port
  }
}

# Inputs, including sync_i, which comes from the reference clock that the
# chips share and is captured by an ordinary flop
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_input_delay -max $input_delay_max -clock core_clock [get_ports sync_i]
set_input_delay -min $input_delay_min -clock core_clock [get_ports sync_i]

# Outputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

# The reset asserts asynchronously and is released through the reset
# synchronizer, so no path from the port is timed
set_input_delay -max $input_delay_max -clock core_clock $reset_port
set_input_delay -min $input_delay_min -clock core_clock $reset_port
set_false_path -from $reset_port
