// Single-port SRAM macro model

module krk_fakeram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Return random data on every cycle without a read, because the macro
  // output is only specified in the cycle after a read.
  localparam int RandomWords = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < RandomWords; i++) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= random_word();
    end
  end

endmodule
