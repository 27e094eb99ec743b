// Barrier cover points

`include "krk_assert.svh"

module krk_barrier_cover
  import krk_pkg::*;
#(
    parameter int NumSeq = N_SEQUENCERS,
    parameter int KeyW = 67
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              release_group,
    input logic [NumSeq-1:0] release_mask,
    input logic [NumSeq-1:0] break_now,
    input logic [  KeyW-1:0] final_left,
    input logic [  KeyW-1:0] final_right
);

  // Only a barrier of more than sixteen sequencers pads its cursor tree
  if (NumSeq > 16) begin : g_padded
    localparam logic [NumSeq-1:0] Upper = ~NumSeq'(16'hffff);

    // The right half of the last compare holds the upper members and the
    // padding leaves
    `KRK_COVER(barrier_cursor_from_padded_half, release_group && final_right > final_left, clk_i,
               rst_ni)
    `KRK_COVER(barrier_release_upper_members, (release_mask & Upper) != '0, clk_i, rst_ni)
    `KRK_COVER(barrier_break_upper_member, (break_now & Upper) != '0, clk_i, rst_ni)
  end

endmodule

bind krk_barrier krk_barrier_cover #(
    .NumSeq(NumSeq),
    .KeyW  (KeyW)
) u_cover (.*);
