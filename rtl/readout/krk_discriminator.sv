// State discriminator of one channel

`include "krk_assert.svh"

module krk_discriminator
  import krk_pkg::*;
  import krk_discriminator_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           load_i,
    input  disc_params_t   params_i,
    input  window_result_t window_i,
    output result_t        result_o
);

  localparam int IqMax = 2 ** (IQ_W - 1) - 1;
  localparam int ShiftLimit = ACC_W;
  localparam int FullW = PRODUCT_W + 1 + COEF_FRAC + 1;

  // Every result carries the parameter set it entered with, so a commit
  // between two results never mixes two sets inside one result.

  // Stage 1: add the rounding term
  disc_meta_t round_meta_q;
  logic signed [SUM_W-1:0] round_i_q, round_q_q;
  logic signed [SUM_W-1:0] round_i_d, round_q_d;
  logic [SHIFT_W-1:0] round_shift_q;
  matrix_t round_matrix_q;
  bounds_t round_bounds_q;
  logic signed [SUM_W-1:0] rounding;
  disc_meta_t window_meta;

  always_comb begin
    window_meta.valid = window_i.valid;
    window_meta.tag = window_i.tag;
    window_meta.epoch = window_i.epoch;
    window_meta.open_time = window_i.open_time;
    window_meta.flags = window_i.flags;
    rounding = '0;
    if (params_i.shift != '0) begin
      rounding = SUM_W'(1) << (params_i.shift - 1'b1);
    end
    round_i_d = SUM_W'(window_i.acc_i) + rounding;
    round_q_d = SUM_W'(window_i.acc_q) + rounding;
    if (window_i.flags.refused) begin
      round_i_d = '0;
      round_q_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    round_meta_q <= window_meta;
    round_i_q <= round_i_d;
    round_q_q <= round_q_d;
    round_shift_q <= params_i.shift;
    round_matrix_q <= {params_i.m00, params_i.m01, params_i.m10, params_i.m11};
    round_bounds_q <= {params_i.threshold0, params_i.threshold1, params_i.margin};
  end

  // Stage 2: shift and saturate to the reported IQ
  function automatic logic signed [IQ_W:0] scale(logic signed [SUM_W-1:0] sum,
                                                 logic [SHIFT_W-1:0] shift);
    logic signed [SUM_W-1:0] shifted;
    logic clip;
    logic signed [IQ_W-1:0] value;
    shifted = sum >>> shift;
    if (shift >= SHIFT_W'(ShiftLimit)) begin
      shifted = '0;
    end
    clip  = 1'b0;
    value = shifted[IQ_W-1:0];
    if (shifted > SUM_W'(IqMax)) begin
      clip  = 1'b1;
      value = IQ_W'(IqMax);
    end else if (shifted < -SUM_W'(IqMax) - 1) begin
      clip  = 1'b1;
      value = -IQ_W'(IqMax) - 1'b1;
    end
    return {clip, value};
  endfunction

  disc_meta_t scale_meta_q, scale_meta_d;
  logic signed [IQ_W-1:0] scale_i_q, scale_i_d;
  logic signed [IQ_W-1:0] scale_q_q, scale_q_d;
  matrix_t scale_matrix_q;
  bounds_t scale_bounds_q;
  logic clip_i;
  logic clip_q;

  always_comb begin
    {clip_i, scale_i_d} = scale(round_i_q, round_shift_q);
    {clip_q, scale_q_d} = scale(round_q_q, round_shift_q);
    scale_meta_d = round_meta_q;
    scale_meta_d.flags.clip = round_meta_q.flags.clip || clip_i || clip_q;
  end

  always_ff @(posedge clk_i) begin
    scale_meta_q <= scale_meta_d;
    scale_i_q <= scale_i_d;
    scale_q_q <= scale_q_d;
    scale_matrix_q <= round_matrix_q;
    scale_bounds_q <= round_bounds_q;
  end

  // Stage 3: rotate and scale by the matrix
  disc_meta_t rotate_meta_q;
  logic signed [PRODUCT_W-1:0] p00_q, p01_q, p10_q, p11_q;
  logic signed [IQ_W-1:0] rotate_i_q, rotate_q_q;
  bounds_t rotate_bounds_q;

  always_ff @(posedge clk_i) begin
    rotate_meta_q <= scale_meta_q;
    p00_q <= scale_matrix_q.m00 * scale_i_q;
    p01_q <= scale_matrix_q.m01 * scale_q_q;
    p10_q <= scale_matrix_q.m10 * scale_i_q;
    p11_q <= scale_matrix_q.m11 * scale_q_q;
    rotate_i_q <= scale_i_q;
    rotate_q_q <= scale_q_q;
    rotate_bounds_q <= scale_bounds_q;
  end

  // Stage 4: distance of each projection from its threshold
  function automatic logic signed [DISTANCE_W-1:0] distance(logic signed [PRODUCT_W-1:0] a,
                                                            logic signed [PRODUCT_W-1:0] b,
                                                            logic signed [PROJ_W-1:0] threshold);
    logic signed [FullW-1:0] full;
    // Fold the threshold in before the shift: floor((x - t*2^14) / 2^14) = floor(x / 2^14) - t
    full = FullW'(a) + FullW'(b) - (FullW'(threshold) <<< COEF_FRAC);
    return DISTANCE_W'(full >>> COEF_FRAC);
  endfunction

  disc_meta_t project_meta_q;
  logic signed [DISTANCE_W-1:0] distance0_q, distance1_q;
  logic signed [IQ_W-1:0] project_i_q, project_q_q;
  logic [PROJ_W-2:0] project_margin_q;

  always_ff @(posedge clk_i) begin
    project_meta_q <= rotate_meta_q;
    distance0_q <= distance(p00_q, p01_q, rotate_bounds_q.threshold0);
    distance1_q <= distance(p10_q, p11_q, rotate_bounds_q.threshold1);
    project_i_q <= rotate_i_q;
    project_q_q <= rotate_q_q;
    project_margin_q <= rotate_bounds_q.margin;
  end

  // Stage 5: pick the state and test the margin
  function automatic logic near(logic signed [DISTANCE_W-1:0] offset, logic [PROJ_W-2:0] margin);
    logic signed [DISTANCE_W:0] sum;
    sum = (DISTANCE_W + 1)'(offset) + (DISTANCE_W + 1)'(margin);
    if (offset[DISTANCE_W-1]) begin
      return sum > 0;
    end
    return offset < $signed({2'b00, margin});
  endfunction

  disc_meta_t decide_meta_q, decide_meta_d;
  logic [STATE_W-1:0] decide_state_q, decide_state_d;
  logic signed [IQ_W-1:0] decide_i_q, decide_q_q;
  logic near0;
  logic near1;

  always_comb begin
    near0 = near(distance0_q, project_margin_q);
    near1 = near(distance1_q, project_margin_q);
    if (distance0_q < 0) begin
      decide_state_d = STATE_W'(0);
    end else if (distance1_q < 0) begin
      decide_state_d = STATE_W'(1);
    end else begin
      decide_state_d = STATE_W'(2);
    end
    decide_meta_d = project_meta_q;
    decide_meta_d.flags.erasure = project_meta_q.flags.erasure || near0 ||
        (decide_state_d != STATE_W'(0) && near1);
    if (project_meta_q.flags.refused) begin
      decide_state_d = STATE_W'(0);
      decide_meta_d.flags.erasure = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    decide_meta_q <= decide_meta_d;
    decide_state_q <= decide_state_d;
    decide_i_q <= project_i_q;
    decide_q_q <= project_q_q;
  end

  // Stage 6: result register
  disc_meta_t result_meta_q;
  logic [STATE_W-1:0] result_state_q;
  logic signed [IQ_W-1:0] result_i_q, result_q_q;

  always_ff @(posedge clk_i) begin
    result_meta_q  <= decide_meta_q;
    result_state_q <= decide_state_q;
    result_i_q     <= decide_i_q;
    result_q_q     <= decide_q_q;
  end

  // Count the loads of every stage cycle
  function automatic load_count_t count_load(load_count_t loads, logic load);
    if (load && loads != load_count_t'(LOAD_COUNT_MAX)) begin
      return loads + 1'b1;
    end
    return loads;
  endfunction

  load_count_t loads_q[DISCRIMINATOR_LATENCY];

  always_ff @(posedge clk_i) begin
    loads_q[0] <= window_i.loads;
    for (int s = 1; s < DISCRIMINATOR_LATENCY; s++) begin
      loads_q[s] <= count_load(loads_q[s-1], load_i);
    end
  end

  // Valid bits of every stage
  logic [DISCRIMINATOR_LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DISCRIMINATOR_LATENCY-2:0], window_i.valid};
    end
  end

  always_comb begin
    result_o.valid = valid_q[DISCRIMINATOR_LATENCY-1];
    result_o.tag = result_meta_q.tag;
    result_o.state = result_state_q;
    result_o.flags = result_meta_q.flags;
    result_o.epoch = result_meta_q.epoch;
    result_o.loads = count_load(loads_q[DISCRIMINATOR_LATENCY-1], load_i);
    result_o.open_time = result_meta_q.open_time;
    result_o.i = result_i_q;
    result_o.q = result_q_q;
  end

  logic unused_meta_valid;
  assign unused_meta_valid = result_meta_q.valid;

  // Pipeline checks
  `KRK_ASSERT_KNOWN(window_valid_known, window_i.valid, clk_i, rst_ni)
  `KRK_ASSERT(
      refused_is_erased,
      result_o.valid && result_o.flags.refused |-> result_o.flags.erasure && result_o.state == '0 && result_o.i == '0 && result_o.q == '0,
      clk_i, rst_ni)
  `KRK_ASSERT(state_in_range, result_o.valid |-> result_o.state != 2'd3, clk_i, rst_ni)
  `KRK_COVER(clipped, result_o.valid && result_o.flags.clip, clk_i, rst_ni)
  `KRK_COVER(erased_by_margin, result_o.valid && result_o.flags.erasure && !result_o.flags.refused,
             clk_i, rst_ni)

endmodule
