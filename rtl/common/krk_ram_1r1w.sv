// Two-port RAM wrapper

`include "krk_assert.svh"

module krk_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 32,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // The record buffer and the error times fill whole register-file macros
  localparam int MacroWidth = 64;
  localparam bit IsRegfile = DEPTH == 128 && (WIDTH == MacroWidth || WIDTH == 2 * MacroWidth);

`ifdef KRK_ASAP7_MACROS
  // Keep arrays in flops up to the memory size that synthesis accepts
  localparam int FlopBitsMax = 4096;
  localparam bit UseFlops = DEPTH * WIDTH <= FlopBitsMax;
`else
  localparam bit UseFlops = 1'b1;
`endif

  `KRK_ASSERT_INIT(depth_at_least_two, DEPTH >= 2)
  `KRK_ASSERT_INIT(width_positive, WIDTH >= 1)
  `KRK_ASSERT_INIT(macro_tiling_known, UseFlops || IsRegfile)

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

`ifdef VERILATOR
    localparam int RandomWords = (WIDTH + 31) / 32;

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word = '0;
      for (int i = 0; i < RandomWords; i++) begin
        word = WIDTH'({word, $urandom});
      end
      return word;
    endfunction
`endif

    // Write one word
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read one word
    always_ff @(posedge clk_i) begin
`ifdef VERILATOR
      // Scramble the output after an idle cycle or a read of the row being
      // written, so that logic relying on either fails in simulation.
      if (re_i && !(we_i && waddr_i == raddr_i)) begin
        rdata_q <= mem_q[raddr_i];
      end else begin
        rdata_q <= random_word();
      end
`else
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
`endif
    end

    assign rdata_o = rdata_q;
  end

`ifdef KRK_ASAP7_MACROS
  if (!UseFlops && IsRegfile) begin : g_regfile
    for (genvar slice = 0; slice < WIDTH / MacroWidth; slice++) begin : g_slice
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o[slice*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i[slice*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
  end
`endif

  // Accesses beyond a depth that is not a power of two
  if (DEPTH != 2 ** AddrWidth) begin : g_range
    `KRK_ASSERT(write_in_range, we_i |-> int'(waddr_i) < DEPTH, clk_i, 1'b1)
    `KRK_ASSERT(read_in_range, re_i |-> int'(raddr_i) < DEPTH, clk_i, 1'b1)
  end

endmodule
