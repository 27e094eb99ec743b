// Software reset release window

module krk_cover_release #(
    parameter int Cycles = 16
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic reset_i,
    output logic first_o,
    output logic follow_o
);

  logic reset_q;
  logic [$clog2(Cycles+1)-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_q <= 1'b0;
      count_q <= '0;
    end else begin
      reset_q <= reset_i;
      if (reset_q && !reset_i) begin
        count_q <= $bits(count_q)'(Cycles - 1);
      end else if (count_q != '0 && !reset_i) begin
        count_q <= count_q - 1'b1;
      end else begin
        count_q <= '0;
      end
    end
  end

  assign first_o  = reset_q && !reset_i;
  assign follow_o = first_o || count_q != '0;

endmodule
