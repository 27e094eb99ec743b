// Single-port RAM for equivalence runs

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

  localparam int ArrayWidth = 256;

  // Keep the array in a black box that both designs share, as the flop array
  // of the RAM wrapper would make tens of thousands of registers. The box
  // holds the decoder's 256 rows of up to 256 bits. The write data is zeroed
  // outside writes, because the array ignores it there and the two designs
  // may differ in it.
  logic write;
  logic [ArrayWidth-1:0] write_data;
  logic [ArrayWidth-1:0] word;
  logic [WIDTH-1:0] rdata_q;

  assign write = en_i && we_i;
  assign write_data = write ? ArrayWidth'(wdata_i) : '0;

  krk_ram_array_eqy u_array (
      .clk_i  (clk_i),
      .write_i(write),
      .addr_i (8'(addr_i)),
      .wdata_i(write_data),
      .word_o (word)
  );

  // Read one word, and hold it otherwise, as the wrapper does in synthesis
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= word[WIDTH-1:0];
    end
  end

  assign rdata_o = rdata_q;

endmodule
