# Karakul-QRS timing constraints

# One clock of 333.33 MHz, in picoseconds. The flow reads the period for
# synthesis from the clk_period line, so keep that name.
set clk_period 3000
set clock_port [get_ports clk_i]
create_clock -name core_clock -period $clk_period $clock_port
set_clock_uncertainty 50 [get_clocks core_clock]

# Port budgets: a neighbour flop launches or captures every port
set input_delay_max [expr {$clk_period * 0.25}]
set input_delay_min [expr {$clk_period * 0.05}]
set output_delay_max [expr {$clk_period * 0.25}]
set output_delay_min [expr {$clk_period * 0.02}]

# Inputs, including the reset. sync_i comes from the reference clock that the
# chips share and is captured by an ordinary flop, so it is timed like data.
set data_inputs [all_inputs]
set clock_index [lsearch -exact $data_inputs $clock_port]
if {$clock_index >= 0} {
  set data_inputs [lreplace $data_inputs $clock_index $clock_index]
}
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs

# Outputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

# At the chip top the reset port reaches only the clears of the reset
# synchronizer, which releases the chip reset on a clock edge, so that one
# path is not timed. Everywhere else rst_ni is the synchronized reset: a unit
# laid out alone times its recovery and removal checks from the port delays.
set reset_sync_input [get_pins -quiet u_reset_sync/rst_ni]
if {[llength $reset_sync_input]} {
  set_false_path -from [get_ports rst_ni] -through $reset_sync_input
}
