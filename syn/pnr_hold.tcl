# Hold repair buffer limit

# Let timing repair insert hold buffers up to 60 % of the cells. A unit laid
# out alone has short paths from every input port and between many flops, and
# with the clock uncertainty of the SDC the stock limit of 20 % stops the flow
# before hold is met.
if {[info procs krk_stock_repair_timing_helper] eq ""} {
  rename ::repair_timing_helper ::krk_stock_repair_timing_helper
  proc ::repair_timing_helper {args} {
    ::krk_stock_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
