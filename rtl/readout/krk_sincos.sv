// Sine and cosine of one phase

`include "krk_assert.svh"

module krk_sincos
  import krk_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [NCO_PHASE_W-1:0] phase_i,
    output logic [   SINCOS_W-1:0] sin_o,
    output logic [   SINCOS_W-1:0] cos_o
);

  localparam int QuadrantWidth = 2;
  localparam int IndexWidth = 11;
  localparam int HalfIndexWidth = IndexWidth - 1;
  localparam int ResidualWidth = 16;
  localparam int TableWidth = 26;
  localparam int TableFraction = 3;
  localparam int IndexLsb = NCO_PHASE_W - QuadrantWidth - IndexWidth;
  localparam int ResidualLsb = IndexLsb - ResidualWidth;

  // The offset from the segment middle is 2 * residual - 65535 in units of
  // 2^-28 of a quadrant. HalfPi turns it into 2^-26 radian units. The scaled
  // offset is rounded to nearest because truncation would turn every output
  // by 2^-27 radian. It is odd and never ties, so the angle stays symmetric.
  localparam int OffsetWidth = ResidualWidth + 1;
  localparam int HalfPiWidth = 18;
  localparam logic signed [HalfPiWidth-1:0] HalfPi = 18'sd102944;
  localparam int HalfPiShift = 18;
  localparam int ScaledWidth = OffsetWidth + HalfPiWidth;
  localparam logic signed [ScaledWidth-1:0] AngleHalf = ScaledWidth'(1) <<< (HalfPiShift - 1);
  localparam int AngleWidth = 16;
  localparam int AngleFraction = 26;

  // Slopes use the top bits of the table entries. The correction is rounded
  // and keeps eight guard bits, because truncation and the round-half-up
  // ties on three guard bits bias the outputs.
  localparam int SlopeDrop = 10;
  localparam int SlopeWidth = TableWidth - SlopeDrop;
  localparam int CorrectionWidth = AngleWidth + SlopeWidth;
  localparam int GuardBits = 8;
  localparam int CorrectionShift = AngleFraction - SlopeDrop - GuardBits;
  localparam logic signed [CorrectionWidth-1:0] CorrectionHalf =
      CorrectionWidth'(1) <<< (CorrectionShift - 1);
  localparam int FineWidth = TableWidth + GuardBits + 2;
  localparam int ValueShift = TableFraction + GuardBits;
  localparam int ValueWidth = SINCOS_W + 1;
  localparam logic signed [FineWidth-1:0] RoundHalf = FineWidth'(1) <<< (ValueShift - 1);

  localparam logic [SINCOS_W-1:0] MostNegative = {1'b1, {(SINCOS_W - 1) {1'b0}}};

  // Split the phase
  logic [QuadrantWidth-1:0] quadrant;
  logic [IndexWidth-1:0] index;
  logic signed [OffsetWidth-1:0] offset;
  logic signed [ScaledWidth-1:0] offset_scaled;
  logic signed [AngleWidth-1:0] angle;

  assign quadrant = phase_i[NCO_PHASE_W-1-:QuadrantWidth];
  assign index = phase_i[IndexLsb+:IndexWidth];
  assign offset = {~phase_i[IndexLsb-1], phase_i[ResidualLsb+:ResidualWidth-1], 1'b1};
  assign offset_scaled = offset * HalfPi;
  assign angle = AngleWidth'((offset_scaled + AngleHalf) >>> HalfPiShift);

  // Read the segment sine and cosine, one from each octant half of the table
  logic upper_octant;
  logic [HalfIndexWidth-1:0] lower_index;
  logic [HalfIndexWidth-1:0] upper_index;
  logic [TableWidth-1:0] lower_entry;
  logic [TableWidth-1:0] upper_entry;
  logic [TableWidth-1:0] sine_entry;
  logic [TableWidth-1:0] cosine_entry;

  assign upper_octant = index[IndexWidth-1];
  assign lower_index  = upper_octant ? ~index[HalfIndexWidth-1:0] : index[HalfIndexWidth-1:0];
  assign upper_index  = upper_octant ? index[HalfIndexWidth-1:0] : ~index[HalfIndexWidth-1:0];

  krk_sincos_table #(
      .Upper(1'b0)
  ) u_lower_table (
      .index_i(lower_index),
      .value_o(lower_entry)
  );

  krk_sincos_table #(
      .Upper(1'b1)
  ) u_upper_table (
      .index_i(upper_index),
      .value_o(upper_entry)
  );

  assign sine_entry   = upper_octant ? upper_entry : lower_entry;
  assign cosine_entry = upper_octant ? lower_entry : upper_entry;

  logic [QuadrantWidth-1:0] quadrant_lookup_q;
  logic [TableWidth-1:0] sine_entry_q;
  logic [TableWidth-1:0] cosine_entry_q;
  logic signed [AngleWidth-1:0] angle_q;

  always_ff @(posedge clk_i) begin
    quadrant_lookup_q <= quadrant;
    sine_entry_q <= sine_entry;
    cosine_entry_q <= cosine_entry;
    angle_q <= angle;
  end

  // Multiply the angle by both slopes
  logic signed [SlopeWidth:0] sine_slope;
  logic signed [SlopeWidth:0] cosine_slope;

  assign sine_slope   = {1'b0, cosine_entry_q[SlopeDrop+:SlopeWidth]};
  assign cosine_slope = {1'b0, sine_entry_q[SlopeDrop+:SlopeWidth]};

  logic [QuadrantWidth-1:0] quadrant_correct_q;
  logic [TableWidth-1:0] sine_base_q;
  logic [TableWidth-1:0] cosine_base_q;
  logic signed [CorrectionWidth-1:0] sine_correction_q;
  logic signed [CorrectionWidth-1:0] cosine_correction_q;

  always_ff @(posedge clk_i) begin
    quadrant_correct_q <= quadrant_lookup_q;
    sine_base_q <= sine_entry_q;
    cosine_base_q <= cosine_entry_q;
    sine_correction_q <= CorrectionWidth'(angle_q * sine_slope) + CorrectionHalf;
    cosine_correction_q <= CorrectionWidth'(angle_q * cosine_slope) + CorrectionHalf;
  end

  // Apply the correction and round
  logic signed [ FineWidth-1:0] sine_fine;
  logic signed [ FineWidth-1:0] cosine_fine;
  logic signed [ValueWidth-1:0] sine_value;
  logic signed [ValueWidth-1:0] cosine_value;

  assign sine_fine = $signed(
      {2'b00, sine_base_q, {GuardBits{1'b0}}}
  ) + FineWidth'(sine_correction_q >>> CorrectionShift) + RoundHalf;
  assign cosine_fine = $signed(
      {2'b00, cosine_base_q, {GuardBits{1'b0}}}
  ) - FineWidth'(cosine_correction_q >>> CorrectionShift) + RoundHalf;
  assign sine_value = ValueWidth'(sine_fine >>> ValueShift);
  assign cosine_value = ValueWidth'(cosine_fine >>> ValueShift);

  // Map the first quadrant to the phase quadrant
  logic signed [ValueWidth-1:0] sin_first;
  logic signed [ValueWidth-1:0] cos_first;
  logic signed [ValueWidth-1:0] sin_mapped;
  logic signed [ValueWidth-1:0] cos_mapped;

  assign sin_first  = quadrant_correct_q[0] ? cosine_value : sine_value;
  assign cos_first  = quadrant_correct_q[0] ? sine_value : cosine_value;
  assign sin_mapped = quadrant_correct_q[1] ? -sin_first : sin_first;
  assign cos_mapped = ^quadrant_correct_q ? -cos_first : cos_first;

  logic [SINCOS_W-1:0] sin_q;
  logic [SINCOS_W-1:0] cos_q;

  always_ff @(posedge clk_i) begin
    sin_q <= sin_mapped[SINCOS_W-1:0];
    cos_q <= cos_mapped[SINCOS_W-1:0];
  end

  assign sin_o = sin_q;
  assign cos_o = cos_q;

  `KRK_ASSERT_INIT(phase_split_fits, ResidualLsb >= 0)
  `KRK_ASSERT_INIT(correction_shift_positive, CorrectionShift > 0)
  `KRK_ASSERT_INIT(
      angle_fits,
      (((longint'(2) ** ResidualWidth - 1) * longint'(HalfPi)) >> HalfPiShift) < 2 ** (AngleWidth - 1))
  `KRK_ASSERT(sine_value_fits, sin_mapped[ValueWidth-1] == sin_mapped[ValueWidth-2], clk_i, rst_ni)
  `KRK_ASSERT(cosine_value_fits, cos_mapped[ValueWidth-1] == cos_mapped[ValueWidth-2], clk_i,
              rst_ni)
  `KRK_ASSERT(sine_symmetric, sin_q != MostNegative, clk_i, rst_ni)
  `KRK_ASSERT(cosine_symmetric, cos_q != MostNegative, clk_i, rst_ni)

endmodule
