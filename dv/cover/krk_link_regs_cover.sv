// Link register cover points

`include "krk_assert.svh"

module krk_link_regs_cover
  import krk_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     tx_soft_reset_o,
    input logic     rx_soft_reset_o,
    input reg_req_t reg_req_i
);

  logic tx_first;
  logic tx_follow;
  logic rx_first;
  logic rx_follow;

  krk_cover_release u_tx_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (tx_soft_reset_o),
      .first_o (tx_first),
      .follow_o(tx_follow)
  );

  krk_cover_release u_rx_release (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .reset_i (rx_soft_reset_o),
      .first_o (rx_first),
      .follow_o(rx_follow)
  );

  `KRK_COVER(tx_reset_access_after, tx_follow && reg_req_i.valid, clk_i, rst_ni)
  `KRK_COVER(rx_reset_access_after, rx_follow && reg_req_i.valid, clk_i, rst_ni)

endmodule

bind krk_link_regs krk_link_regs_cover u_cover (.*);
