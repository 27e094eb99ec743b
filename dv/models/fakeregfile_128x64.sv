// Simulation model of fakeregfile_128x64

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_q[128];

  // Return random data on every cycle without a read, and on a read of the
  // row being written, because neither result is specified for the macro.
  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= random_word();
    end
  end

endmodule
