// Sample ingress cover points

`include "krk_assert.svh"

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

bind krk_ingress krk_ingress_cover u_cover (.*);
