// Capture buffer cover points

`include "krk_assert.svh"

module krk_capture_cover
  import krk_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input time_info_t                       time_i,
    input adc_word_t  [    N_FEEDLINES-1:0] adc_i,
    input logic                             soft_reset_q,
    input logic                             busy_q,
    input logic                             armed_q,
    input logic                             pending_d,
    input logic                             done_q,
    input logic                             channel_source_d,
    input logic       [     FEEDLINE_W-1:0] raw_source,
    input adc_word_t                        raw,
    input reg_req_t                         reg_req_i,
    input reg_req_t                         data_req_i
);

  logic soft_reset_delay_q;
  logic first;
  logic follow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_delay_q <= 1'b0;
    end else begin
      soft_reset_delay_q <= soft_reset_q;
    end
  end

  krk_cover_release u_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (soft_reset_q),
      .first_o (first),
      .follow_o(follow)
  );

  `KRK_COVER(capture_done, done_q, clk_i, rst_ni)
  `KRK_COVER(capture_armed_by_acquire, armed_q && pending_d, clk_i, rst_ni)
  `KRK_COVER(capture_load_while_busy, busy_q && time_i.load, clk_i, rst_ni)
  `KRK_COVER(capture_reset_in_capture, soft_reset_q && !soft_reset_delay_q && busy_q, clk_i, rst_ni)
  `KRK_COVER(capture_reset_access_after, follow && (reg_req_i.valid || data_req_i.valid), clk_i,
             rst_ni)

  // Only a chip with a third feedline has a raw source of 2 and an absent one
  if (N_FEEDLINES > 2) begin : g_third_feedline
    logic raw_capture;
    assign raw_capture = busy_q && !channel_source_d;

    `KRK_COVER(capture_raw_third_feedline, raw_capture && raw_source == FEEDLINE_W'(2) && raw.valid,
               clk_i, rst_ni)
    `KRK_COVER(capture_raw_absent_zero,
               raw_capture && int'(raw_source) >= N_FEEDLINES && adc_i[0].valid, clk_i, rst_ni)
  end

endmodule

bind krk_capture krk_capture_cover u_cover (.*);
