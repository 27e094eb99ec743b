// NCO and mixer cover points

`include "krk_assert.svh"

module krk_nco_mixer_cover
  import krk_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   write_ctrl,
    input logic                                   feedline_exists,
    input logic            [      FEEDLINE_W-1:0] written_feedline,
    input logic            [N_CHANNELS-1:0][FEEDLINE_W-1:0] feedline_q,
    input ingress_word_t   [     N_FEEDLINES-1:0] ingress_q
);

  // Only a chip with a third feedline has a select of 2 and an absent select
  if (N_FEEDLINES > 2) begin : g_third_feedline
    localparam logic [FEEDLINE_W-1:0] Third = FEEDLINE_W'(2);

    logic third_mixed;

    always_comb begin
      third_mixed = 1'b0;
      for (int c = 0; c < N_CHANNELS; c++) begin
        third_mixed = third_mixed || feedline_q[c] == Third;
      end
      third_mixed = third_mixed && ingress_q[2].valid;
    end

    `KRK_COVER(nco_select_third_feedline, write_ctrl && written_feedline == Third, clk_i, rst_ni)
    `KRK_COVER(nco_select_absent_ignored, write_ctrl && !feedline_exists, clk_i, rst_ni)
    `KRK_COVER(nco_mixes_third_feedline, third_mixed, clk_i, rst_ni)
  end

endmodule

bind krk_nco_mixer krk_nco_mixer_cover u_cover (.*);
