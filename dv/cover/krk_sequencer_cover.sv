// Sequencer cover points

`include "krk_assert.svh"

module krk_sequencer_cover
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          soft_reset,
    input seq_status_e   status,
    input queue_status_t tq_status_i,
    input queue_status_t aq_status_i,
    input reg_req_t      reg_req_i,
    input reg_req_t      imem_req_i
);

  logic first;
  logic follow;

  krk_cover_release u_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (soft_reset),
      .first_o (first),
      .follow_o(follow)
  );

  // Count queued events and a running program as traffic
  logic soft_reset_q;
  logic busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_q <= 1'b0;
    end else begin
      soft_reset_q <= soft_reset;
    end
  end

  assign busy = status inside {SEQ_RUNNING, SEQ_WAITING, SEQ_BARRIER} || tq_status_i.count != '0 ||
      aq_status_i.count != '0;

  `KRK_COVER(seq_reset_in_traffic, soft_reset && !soft_reset_q && busy, clk_i, rst_ni)
  `KRK_COVER(seq_reset_access_after, follow && (reg_req_i.valid || imem_req_i.valid), clk_i, rst_ni)

endmodule

bind krk_sequencer krk_sequencer_cover u_cover (.*);
