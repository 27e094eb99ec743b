// Timebase proof harness

`include "krk_assert.svh"

module krk_timebase_formal
  import krk_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     sync_i,
    input reg_req_t reg_req_i
);

  reg_rsp_t reg_rsp;
  time_info_t time_info;
  deadline_t time_next;
  time_info_t time_d;
  error_event_t error;
  logic irq_sync_alarm;

  krk_timebase dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sync_i          (sync_i),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp),
      .time_o          (time_info),
      .time_next_o     (time_next),
      .time_d_o        (time_d),
      .error_o         (error),
      .irq_sync_alarm_o(irq_sync_alarm)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Hold reset in the first cycle, then leave it free
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // The host issues no request in the cycle after one
  logic request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= 1'b0;
    end else begin
      request_q <= reg_req_i.valid;
    end
  end

  `KRK_ASSUME(request_apart, !(reg_req_i.valid && request_q), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  // Reach the realignments with a pulse of their own. A SYNC_WIDTH write in
  // the middle of the aligning pulse can otherwise accept that pulse twice.
  logic sync_fell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_fell_q <= 1'b0;
    end else if (dut.align) begin
      sync_fell_q <= 1'b0;
    end else if (!dut.sync_q) begin
      sync_fell_q <= 1'b1;
    end
  end

  `KRK_COVER(cover_alignment, dut.align, clk_i, rst_ni)
  `KRK_COVER(cover_realignment, dut.realign && sync_fell_q, clk_i, rst_ni)
  `KRK_COVER(cover_load_now_on_accept, dut.load_now && dut.accept, clk_i, rst_ni)
  `KRK_COVER(cover_load_now_on_alignment, dut.load_now && dut.align, clk_i, rst_ni)
  `KRK_COVER(cover_load_now_on_realignment, dut.load_now && dut.realign && sync_fell_q, clk_i,
             rst_ni)

endmodule
