// Assertion macros for SymbiYosys

// Read ahead of the design in one compilation unit. The include guard then
// keeps the simulation macros out, because read_slang has no $isunknown and
// X values do not exist in a proof.
`define KRK_ASSERT_SVH

`define KRK_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

`define KRK_ASSERT_KNOWN(name, sig, clk, rst_n)

`define KRK_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

`define KRK_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

`define KRK_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "parameter check %s failed in %m", `"name`"); \
  end
