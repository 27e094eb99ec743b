// Parity unit cover points

`include "krk_assert.svh"

module krk_parity_unit_cover
  import krk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        arm_valid_i,
    input parity_arm_t arm_i,
    input logic        armed_o,
    input logic        load_i,
    input bus_result_t result_o
);

  `KRK_COVER(parity_result, result_o.valid, clk_i, rst_ni)
  `KRK_COVER(parity_result_state_1, result_o.valid && result_o.state == STATE_W'(1), clk_i, rst_ni)
  `KRK_COVER(parity_rearm_while_armed, arm_valid_i && armed_o, clk_i, rst_ni)
  `KRK_COVER(parity_armed_across_load, armed_o && load_i, clk_i, rst_ni)

  // Only a chip of more than sixteen channels has mask bits above 15
  if (N_CHANNELS > 16) begin : g_upper
    localparam logic [N_CHANNELS-1:0] Upper = ~N_CHANNELS'(16'hffff);

    // Note an arm that names an upper channel
    logic upper_arm;
    logic upper_armed_q;

    assign upper_arm = arm_valid_i && ((arm_i.local_mask | arm_i.remote_mask) & Upper) != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upper_armed_q <= 1'b0;
      end else if (arm_valid_i) begin
        upper_armed_q <= upper_arm;
      end
    end

    `KRK_COVER(parity_arm_upper_mask, upper_arm, clk_i, rst_ni)
    `KRK_COVER(parity_result_upper_mask, result_o.valid && upper_armed_q, clk_i, rst_ni)
  end

endmodule

bind krk_parity_unit krk_parity_unit_cover u_cover (.*);
