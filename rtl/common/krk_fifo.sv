// Synchronous FIFO

`include "krk_assert.svh"

module krk_fifo #(
    parameter int WIDTH = 8,
    parameter type T = logic [WIDTH-1:0],
    parameter int DEPTH = 4,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  T                      push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output T                      pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int PtrWidth = $clog2(DEPTH);

  `KRK_ASSERT_INIT(depth_power_of_two, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)

  T entry_q[DEPTH];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic out_of_reset_q;
  logic push;
  logic pop;

  // Accept nothing in reset or while flushing
  assign push_ready_o = out_of_reset_q && count_q != CountWidth'(DEPTH) && !flush_i;
  assign pop_valid_o = count_q != '0 && !flush_i;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Keep push_ready_o low while reset is asserted, because the pointers are
  // held and a push would be lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Store pushed data
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_data_i;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign pop_data_o = entry_q[read_ptr_q];
  assign count_o = count_q;

  // Handshake and occupancy checks
  logic pop_stalled;
  logic push_only;
  logic [PtrWidth-1:0] ptr_distance;

  assign pop_stalled = pop_valid_o && !pop_ready_i && !flush_i;
  assign push_only = push && !pop && !flush_i;
  assign ptr_distance = write_ptr_q - read_ptr_q;

  `KRK_ASSERT_KNOWN(push_valid_known, push_valid_i, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(pop_ready_known, pop_ready_i, clk_i, rst_ni)
  `KRK_ASSERT(count_in_bounds, count_q <= CountWidth'(DEPTH), clk_i, rst_ni)
  `KRK_ASSERT(no_push_when_full, push |-> count_q < CountWidth'(DEPTH), clk_i, rst_ni)
  `KRK_ASSERT(no_pop_when_empty, pop |-> count_q != '0, clk_i, rst_ni)
  `KRK_ASSERT(pointers_match_count, ptr_distance == PtrWidth'(count_q), clk_i, rst_ni)
  `KRK_ASSERT(pop_held, pop_stalled |=> flush_i || pop_valid_o && $stable(pop_data_o), clk_i,
              rst_ni)
  `KRK_ASSERT(push_counted, push_only |=> flush_i || count_q == $past(count_q) + 1'b1, clk_i,
              rst_ni)
  `KRK_COVER(filled, count_q == CountWidth'(DEPTH), clk_i, rst_ni)
  `KRK_COVER(push_pop_together, push && pop, clk_i, rst_ni)

endmodule
