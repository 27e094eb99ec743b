// Cover points of the full build

`include "krk_assert.svh"

// Window contexts
module krk_integrator_cover #(
    parameter int NumContexts = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   load,
    input logic [NumContexts-1:0] open,
    input logic [NumContexts-1:0] done
);

  logic [NumContexts-1:0] open_q;
  logic [NumContexts-1:0] integrating;

  assign integrating = open & ~done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open;
    end
  end

  // Flag a window that opens while the other context still integrates
  logic opens_beside_other;

  always_comb begin
    opens_beside_other = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (open[c] && !open_q[c] && (integrating & ~(NumContexts'(1) << c)) != '0) begin
        opens_beside_other = 1'b1;
      end
    end
  end

  `KRK_COVER(window_opens_while_other_integrates, opens_beside_other, clk_i, rst_ni)
  `KRK_COVER(load_in_open_window, load && integrating != '0, clk_i, rst_ni)

endmodule

// Link transmitter
module krk_link_tx_cover
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int CountW = 5
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   enable_i,
    input logic                   soft_reset_i,
    input logic                   start,
    input logic [     CountW-1:0] count,
    input logic [            1:0] port_q,
    input logic [NumChannels-1:0] arrive,
    input logic [NumChannels-1:0] drop_d
);

  // Port words, in the order of the transmitter's own enumeration
  localparam logic [1:0] PortIdle = 2'd0;
  localparam logic [1:0] PortTrailer = 2'd3;

  logic soft_reset_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      soft_reset_q <= soft_reset_i;
      enable_q <= enable_i;
    end
  end

  `KRK_COVER(tx_full_packet, start && 32'(count) == NumChannels, clk_i, rst_ni)
  `KRK_COVER(tx_header_after_trailer, start && port_q == PortTrailer, clk_i, rst_ni)
  `KRK_COVER(tx_drop, drop_d != '0, clk_i, rst_ni)
  `KRK_COVER(tx_reset_cuts_packet,
             soft_reset_i && !soft_reset_q && port_q != PortIdle && port_q != PortTrailer, clk_i,
             rst_ni)
  `KRK_COVER(tx_reset_result_after, soft_reset_q && !soft_reset_i && arrive != '0, clk_i, rst_ni)
  `KRK_COVER(tx_disable_in_packet, enable_q && !enable_i && port_q != PortIdle, clk_i, rst_ni)

endmodule

// Capture buffer
module krk_capture_cover
  import krk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input time_info_t time_i,
    input logic       soft_reset_q,
    input logic       busy_q,
    input logic       armed_q,
    input logic       pending_d,
    input logic       done_q,
    input reg_req_t   reg_req_i,
    input reg_req_t   data_req_i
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

endmodule

// Sample ingress
module krk_ingress_cover
  import krk_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input adc_word_t adc_i,
    input logic      dc_write
);

  `KRK_COVER(ingress_invalid_cycle, !adc_i.valid, clk_i, rst_ni)
  `KRK_COVER(ingress_overrange, adc_i.valid && adc_i.overrange != '0, clk_i, rst_ni)
  `KRK_COVER(ingress_dc_write_meets_update, dc_write && adc_i.valid, clk_i, rst_ni)

endmodule

// Discriminator parameter commit
module krk_discriminator_cover
  import krk_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input disc_params_t   params_i,
    input window_result_t window_i
);

  disc_params_t params_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_q <= '0;
    end else begin
      params_q <= params_i;
    end
  end

  `KRK_COVER(commit_meets_result, window_i.valid && params_i != params_q, clk_i, rst_ni)

endmodule

bind krk_integrator krk_integrator_cover #(
    .NumContexts(N_CONTEXTS)
) u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .load(time_i.load),
    .open({
      status[1].held[HELD_RUN].valid && status[1].held[HELD_RUN].opened,
      status[0].held[HELD_RUN].valid && status[0].held[HELD_RUN].opened
    }),
    .done(done)
);
bind krk_link_tx krk_link_tx_cover #(
    .NumChannels(NumChannels),
    .CountW     ($bits(count))
) u_cover (.*);
bind krk_capture krk_capture_cover u_cover (.*);
bind krk_ingress krk_ingress_cover u_cover (.*);
bind krk_discriminator krk_discriminator_cover u_cover (.*);
