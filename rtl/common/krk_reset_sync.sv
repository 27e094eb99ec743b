// Reset synchronizer

`include "krk_assert.svh"

module krk_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] stage_q;

  `KRK_ASSERT_INIT(two_stages_or_more, STAGES >= 2)

  // Assert at once and release after STAGES clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[STAGES-1];

  `KRK_ASSERT(held_while_input_low, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `KRK_ASSERT_KNOWN(output_known, rst_no, clk_i, rst_ni)

endmodule
