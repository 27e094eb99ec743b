// Local timestamp copy

`include "krk_assert.svh"

module krk_time_copy
  import krk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  time_info_t time_d_i,
    input  time_info_t time_i,
    output time_info_t time_o
);

  // Load the timebase's next value, so the copy equals its registers in every
  // cycle. The copy must stay a module of its own, because synthesis would
  // merge it with the timebase's registers and rebuild the wide fanout that it
  // exists to split.
  time_info_t time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_d_i;
    end
  end

  assign time_o = time_q;

  `KRK_ASSERT(copy_matches_timebase, time_q == time_i, clk_i, rst_ni)

endmodule
