// Parity unit cover points

`include "krk_assert.svh"

module krk_parity_unit_cover
  import krk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        arm_valid_i,
    input logic        armed_o,
    input logic        load_i,
    input bus_result_t result_o
);

  `KRK_COVER(parity_result, result_o.valid, clk_i, rst_ni)
  `KRK_COVER(parity_result_state_1, result_o.valid && result_o.state == STATE_W'(1), clk_i, rst_ni)
  `KRK_COVER(parity_rearm_while_armed, arm_valid_i && armed_o, clk_i, rst_ni)
  `KRK_COVER(parity_armed_across_load, armed_o && load_i, clk_i, rst_ni)

endmodule

bind krk_parity_unit krk_parity_unit_cover u_cover (.*);
