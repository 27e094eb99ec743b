// Reset synchronizer

`include "krk_assert.svh"

module krk_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is a variable of its own, so that lint sees the released
  // reset only as an asynchronous reset and reports any synchronous use of it.
  logic [STAGES-2:0] stage_q;
  logic release_q;

  `KRK_ASSERT_INIT(two_stages_or_more, STAGES >= 2)

  // Assert at once and release after STAGES clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q   <= '0;
      release_q <= 1'b0;
    end else begin
      stage_q   <= (STAGES - 1)'({stage_q, 1'b1});
      release_q <= stage_q[STAGES-2];
    end
  end

  assign rst_no = release_q;

  `KRK_ASSERT_ON_RESET(held_while_input_low, !rst_ni |-> !rst_no, clk_i)
  `KRK_ASSERT_ON_RESET(output_known, rst_ni |-> !$isunknown(rst_no), clk_i)

endmodule
