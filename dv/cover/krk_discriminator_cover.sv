// Discriminator cover points

`include "krk_assert.svh"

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

bind krk_discriminator krk_discriminator_cover u_cover (.*);
