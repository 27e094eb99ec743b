// Complex mixer and six-to-one sum of one channel

`include "krk_assert.svh"

module krk_mixer
  import krk_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  ingress_word_t [N_FEEDLINES-1:0]               ingress_i,
    input  logic          [ FEEDLINE_W-1:0]               feedline_i,
    input  logic          [    N_LANES-1:0][SINCOS_W-1:0] sin_i,
    input  logic          [    N_LANES-1:0][SINCOS_W-1:0] cos_i,
    output cplx_sample_t                                  sample_o
);

  localparam int ProductWidth = INGRESS_W + SINCOS_W - 1;
  localparam int SumWidth = ProductWidth + 3;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (MIX_SHIFT - 1);

  // Select the feedline
  ingress_word_t selected;
  logic valid_q;
  logic taint_q;
  logic [N_LANES-1:0][INGRESS_W-1:0] sample_q;

  assign selected = ingress_i[feedline_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      taint_q <= 1'b0;
    end else begin
      valid_q <= selected.valid;
      taint_q <= |selected.taint;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q <= selected.sample;
  end

  // Multiply every lane by its cosine and sine
  logic product_valid_q;
  logic product_taint_q;
  logic signed [N_LANES-1:0][ProductWidth-1:0] cosine_product_q;
  logic signed [N_LANES-1:0][ProductWidth-1:0] sine_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_taint_q <= 1'b0;
    end else begin
      product_valid_q <= valid_q;
      product_taint_q <= taint_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      cosine_product_q[lane] <= ProductWidth'($signed(sample_q[lane]) * $signed(cos_i[lane]));
      sine_product_q[lane]   <= ProductWidth'($signed(sample_q[lane]) * $signed(sin_i[lane]));
    end
  end

  // Sum the lanes, negate the sine sum and round
  logic signed [SumWidth-1:0] sum_i;
  logic signed [SumWidth-1:0] sum_q;

  always_comb begin
    sum_i = RoundHalf;
    sum_q = RoundHalf;
    for (int lane = 0; lane < N_LANES; lane++) begin
      sum_i = sum_i + SumWidth'($signed(cosine_product_q[lane]));
      sum_q = sum_q - SumWidth'($signed(sine_product_q[lane]));
    end
  end

  logic out_valid_q;
  logic out_taint_q;
  logic signed [MIX_W-1:0] in_phase_q;
  logic signed [MIX_W-1:0] quadrature_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_taint_q <= 1'b0;
    end else begin
      out_valid_q <= product_valid_q;
      out_taint_q <= product_taint_q;
    end
  end

  always_ff @(posedge clk_i) begin
    in_phase_q   <= MIX_W'(sum_i >>> MIX_SHIFT);
    quadrature_q <= MIX_W'(sum_q >>> MIX_SHIFT);
  end

  assign sample_o.valid = out_valid_q;
  assign sample_o.taint = out_taint_q;
  assign sample_o.i = in_phase_q;
  assign sample_o.q = quadrature_q;

  `KRK_ASSERT_INIT(sum_fits_output, SumWidth - MIX_SHIFT <= MIX_W)
  `KRK_ASSERT(feedline_in_range, int'(feedline_i) < N_FEEDLINES, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(valid_known, sample_o.valid, clk_i, rst_ni)
  `KRK_ASSERT(valid_after_three, $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3)
                                 |-> sample_o.valid == $past(selected.valid, 3), clk_i, rst_ni)
  `KRK_ASSERT(taint_after_three, $past(rst_ni) && $past(rst_ni, 2) && $past(rst_ni, 3)
                                 |-> sample_o.taint == $past(|selected.taint, 3), clk_i, rst_ni)

endmodule
