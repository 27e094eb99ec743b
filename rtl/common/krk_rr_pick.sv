// Round-robin pick

`include "krk_assert.svh"

module krk_rr_pick #(
    parameter int WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] request_i,
    input  logic [WIDTH-1:0] above_i,
    output logic [WIDTH-1:0] grant_o,
    output logic [WIDTH-1:0] above_o
);

  `KRK_ASSERT_INIT(width_positive, WIDTH >= 1)

  // Bit i is set when any bit at or below i is set, in log depth
  function automatic logic [WIDTH-1:0] prefix_or(logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] result;
    result = mask;
    for (int distance = 1; distance < WIDTH; distance *= 2) begin
      result = result | (result << distance);
    end
    return result;
  endfunction

  // Take the lowest request above the last grant, else the lowest of all
  logic [WIDTH-1:0] pick;

  assign pick = (request_i & above_i) != '0 ? request_i & above_i : request_i;
  assign grant_o = pick & ~(prefix_or(pick) << 1);

  // Positions above the grant, for the next pick
  assign above_o = prefix_or(grant_o) & ~grant_o;

  `KRK_ASSERT(grant_one_hot, $onehot0(grant_o), clk_i, rst_ni)
  `KRK_ASSERT(grant_requested, (grant_o & ~request_i) == '0, clk_i, rst_ni)
  `KRK_ASSERT(grant_when_requested, request_i != '0 |-> grant_o != '0, clk_i, rst_ni)

endmodule
