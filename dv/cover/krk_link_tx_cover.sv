// Link transmitter cover points

`include "krk_assert.svh"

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
    input logic [NumChannels-1:0] drop_d,
    input logic [NumChannels-1:0] take,
    input logic [NumChannels-1:0] passed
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

  localparam int PacketMost = NumChannels < LINK_MAX_RESULTS ? NumChannels : LINK_MAX_RESULTS;

  `KRK_COVER(tx_full_packet, start && 32'(count) == PacketMost, clk_i, rst_ni)
  `KRK_COVER(tx_header_after_trailer, start && port_q == PortTrailer, clk_i, rst_ni)
  `KRK_COVER(tx_drop, drop_d != '0, clk_i, rst_ni)
  `KRK_COVER(tx_reset_cuts_packet,
             soft_reset_i && !soft_reset_q && port_q != PortIdle && port_q != PortTrailer, clk_i,
             rst_ni)
  `KRK_COVER(tx_reset_result_after, soft_reset_q && !soft_reset_i && arrive != '0, clk_i, rst_ni)
  `KRK_COVER(tx_disable_in_packet, enable_q && !enable_i && port_q != PortIdle, clk_i, rst_ni)

  // Only a chip of more channels than a packet holds passes results over
  if (NumChannels > LINK_MAX_RESULTS) begin : g_crowded
    localparam logic [NumChannels-1:0] Upper = ~NumChannels'(16'hffff);

    // Note whether the last packet passed a result over
    logic passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= 1'b0;
      end else if (start) begin
        passed_q <= passed != '0;
      end
    end

    `KRK_COVER(tx_pass_over, passed != '0, clk_i, rst_ni)
    `KRK_COVER(tx_packet_after_pass_over, start && passed_q && (take & Upper) != '0, clk_i, rst_ni)
    `KRK_COVER(tx_drop_in_pass_over, (passed & drop_d) != '0, clk_i, rst_ni)
    `KRK_COVER(tx_drop_upper_channel, (drop_d & Upper) != '0, clk_i, rst_ni)
  end

endmodule

bind krk_link_tx krk_link_tx_cover #(
    .NumChannels(NumChannels),
    .CountW     ($bits(count))
) u_cover (.*);
