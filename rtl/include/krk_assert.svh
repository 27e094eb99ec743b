// Assertion macros

`ifndef KRK_ASSERT_SVH
`define KRK_ASSERT_SVH

// Call these macros without a trailing semicolon. Synthesis and the Yosys
// checks define SYNTHESIS, so the concurrent forms expand to nothing there.
// Lint would report each disable iff as a synchronous use of the asynchronous
// reset, so SYNCASYNCNET is off around it and nowhere else.
`ifndef SYNTHESIS

`define KRK_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge (clk)) \
    /* verilator lint_off SYNCASYNCNET */ disable iff (!(rst_n)) \
    /* verilator lint_on SYNCASYNCNET */ (prop)) \
  else $error("assertion %s failed", `"name`");

`define KRK_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `KRK_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define KRK_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge (clk)) \
    /* verilator lint_off SYNCASYNCNET */ disable iff (!(rst_n)) \
    /* verilator lint_on SYNCASYNCNET */ (prop)) \
  else $error("assumption %s failed", `"name`");

`define KRK_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge (clk)) \
    /* verilator lint_off SYNCASYNCNET */ disable iff (!(rst_n)) \
    /* verilator lint_on SYNCASYNCNET */ (prop));

// Check a reset itself, which the property reads as data, with no disable
`define KRK_ASSERT_ON_RESET(name, prop, clk) \
  name: assert property (@(posedge (clk)) \
    /* verilator lint_off SYNCASYNCNET */ (prop) \
    /* verilator lint_on SYNCASYNCNET */) \
  else $error("assertion %s failed", `"name`");

`else

`define KRK_ASSERT(name, prop, clk, rst_n)
`define KRK_ASSERT_KNOWN(name, sig, clk, rst_n)
`define KRK_ASSUME(name, prop, clk, rst_n)
`define KRK_COVER(name, prop, clk, rst_n)
`define KRK_ASSERT_ON_RESET(name, prop, clk)

`endif

// Check a parameter rule at elaboration, in every tool including synthesis
`define KRK_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "parameter check %s failed in %m", `"name`"); \
  end

`endif
