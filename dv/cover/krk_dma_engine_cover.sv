// DMA engine cover points

`include "krk_assert.svh"

module krk_dma_engine_cover #(
    parameter int MaxBurst = 16,
    parameter int BurstW = 5,
    parameter int OutstandingW = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    soft_reset_i,
    input logic                    start_records,
    input logic [      BurstW-1:0] start_length,
    input logic [OutstandingW-1:0] outstanding_q,
    input logic                    drop,
    input logic                    error_q,
    input logic                    phase_q,
    input logic                    m_axi_bvalid_i,
    input logic                    m_axi_bready_o,
    input logic [             1:0] m_axi_bresp_i
);

  logic soft_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_q <= 1'b0;
    end else begin
      soft_reset_q <= soft_reset_i;
    end
  end

  `KRK_COVER(dma_longest_burst, start_records && 32'(start_length) == MaxBurst, clk_i, rst_ni)
  `KRK_COVER(dma_second_lap, !phase_q, clk_i, rst_ni)
  `KRK_COVER(dma_ring_full_drop, drop && !error_q, clk_i, rst_ni)
  `KRK_COVER(dma_error_response, m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i != 2'b00, clk_i,
             rst_ni)
  `KRK_COVER(dma_reset_with_bursts, soft_reset_i && !soft_reset_q && outstanding_q != '0, clk_i,
             rst_ni)

endmodule

bind krk_dma_engine krk_dma_engine_cover #(
    .MaxBurst    (MaxBurst),
    .BurstW      ($bits(start_length)),
    .OutstandingW($bits(outstanding_q))
) u_cover (.*);
