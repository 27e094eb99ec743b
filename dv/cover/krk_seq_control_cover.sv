// Sequencer control cover points

`include "krk_assert.svh"

module krk_seq_control_cover
  import krk_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         soft_reset_i,
    input logic         start_i,
    input logic         wait_active_q,
    input logic         wait_filled,
    input logic         wait_timeout,
    input slot_status_t wait_status,
    input cancel_t      aq_cancel_o,
    input logic         barrier_done,
    input logic         barrier_broken
);

  // Remember an acquire cancel since the start
  logic cancelled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= 1'b0;
    end else begin
      if (start_i || soft_reset_i) begin
        cancelled_q <= 1'b0;
      end else if (aq_cancel_o.valid) begin
        cancelled_q <= 1'b1;
      end
    end
  end

  logic timed_out;
  assign timed_out = wait_timeout && !wait_filled;

  `KRK_COVER(wait_filled_by_result, wait_active_q && wait_filled, clk_i, rst_ni)
  `KRK_COVER(wait_timeout_default, timed_out, clk_i, rst_ni)
  `KRK_COVER(wait_result_meets_timeout, wait_filled && wait_timeout, clk_i, rst_ni)
  `KRK_COVER(wait_timeout_link_gap, timed_out && wait_status.flags.link_gap, clk_i, rst_ni)
  `KRK_COVER(wait_timeout_after_cancel, timed_out && cancelled_q, clk_i, rst_ni)
  `KRK_COVER(barrier_released, barrier_done && !barrier_broken, clk_i, rst_ni)

endmodule

bind krk_seq_control krk_seq_control_cover u_cover (.*);
