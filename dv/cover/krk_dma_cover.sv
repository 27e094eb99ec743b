// Record path cover points

`include "krk_assert.svh"

module krk_dma_cover
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     soft_reset,
    input logic     enable,
    input logic     notify,
    input result_t  local_i      [NumChannels],
    input logic     error_valid_i,
    input reg_req_t reg_req_i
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

  logic record_arrives;

  always_comb begin
    record_arrives = error_valid_i;
    for (int c = 0; c < NumChannels; c++) begin
      record_arrives = record_arrives || local_i[c].valid;
    end
  end

  `KRK_COVER(dma_reset_record_after, first && enable && record_arrives, clk_i, rst_ni)
  `KRK_COVER(dma_reset_access_after, follow && reg_req_i.valid, clk_i, rst_ni)
  `KRK_COVER(dma_notify, notify, clk_i, rst_ni)

endmodule

bind krk_dma krk_dma_cover #(.NumChannels(NumChannels)) u_cover (.*);
