// Single-port RAM wrapper

`include "krk_assert.svh"

module krk_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam bit IsWeight = DEPTH == 256 && WIDTH == 128;
  localparam bit IsInstruction = DEPTH == 4096 && WIDTH == 72;
  localparam bit IsCapture = DEPTH == 2048 && WIDTH == 78;
  localparam bit IsCorrection = DEPTH == 256 && WIDTH == 256;
  localparam bit IsFlip = DEPTH == 256 && WIDTH == 64;

`ifdef KRK_ASAP7_MACROS
  // Keep arrays in flops up to the memory size that synthesis accepts
  localparam int FlopBitsMax = 4096;
  localparam bit UseFlops = DEPTH * WIDTH <= FlopBitsMax;
`else
  localparam bit UseFlops = 1'b1;
`endif

  `KRK_ASSERT_INIT(depth_at_least_two, DEPTH >= 2)
  `KRK_ASSERT_INIT(width_positive, WIDTH >= 1)
  `KRK_ASSERT_INIT(macro_tiling_known,
                   UseFlops || IsWeight || IsInstruction || IsCapture || IsCorrection || IsFlip)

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
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // Read one word
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end else begin
`ifdef VERILATOR
        // Scramble the output after a write or an idle cycle, so that logic
        // relying on data the macros do not hold fails in simulation.
        rdata_q <= random_word();
`else
        rdata_q <= rdata_q;
`endif
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef KRK_ASAP7_MACROS
  if (!UseFlops && IsWeight) begin : g_weight
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end

  if (!UseFlops && IsInstruction) begin : g_instruction
    localparam int MacroWidth = 39;
    localparam int Banks = 2;

    logic [Banks-1:0][2*MacroWidth-1:0] bank_rdata;
    logic bank_q;

    // Place banks by the address MSB and split each word over two macros
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar slice = 0; slice < 2; slice++) begin : g_slice
        logic [MacroWidth-1:0] slice_wdata;

        if (slice == 0) begin : g_low
          assign slice_wdata = wdata_i[MacroWidth-1:0];
        end else begin : g_high
          assign slice_wdata = MacroWidth'(wdata_i[WIDTH-1:MacroWidth]);
        end

        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && addr_i[AddrWidth-1] == 1'(bank)),
            .we_in  (we_i),
            .addr_in(addr_i[AddrWidth-2:0]),
            .wd_in  (slice_wdata),
            .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
        );
      end
    end

    // Remember which bank was read
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        bank_q <= addr_i[AddrWidth-1];
      end
    end

    assign rdata_o = bank_rdata[bank_q][WIDTH-1:0];
  end

  if (!UseFlops && IsCapture) begin : g_capture
    localparam int MacroWidth = 39;

    for (genvar slice = 0; slice < 2; slice++) begin : g_slice
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[slice*MacroWidth+:MacroWidth]),
          .rd_out (rdata_o[slice*MacroWidth+:MacroWidth])
      );
    end
  end

  if (!UseFlops && IsCorrection) begin : g_correction
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end

  if (!UseFlops && IsFlip) begin : g_flip
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end
`endif

  // Accesses beyond a depth that is not a power of two
  if (DEPTH != 2 ** AddrWidth) begin : g_range
    `KRK_ASSERT(address_in_range, en_i |-> int'(addr_i) < DEPTH, clk_i, 1'b1)
  end

endmodule
