// Discriminator pipeline types

package krk_discriminator_pkg;

  localparam int SUM_W = krk_pkg::ACC_W + 1;
  localparam int SHIFT_W = 6;
  localparam int PRODUCT_W = krk_pkg::COEF_W + krk_pkg::IQ_W;
  localparam int DISTANCE_W = krk_pkg::PROJ_W + 1;

  // Result fields that pass through unchanged
  typedef struct packed {
    logic valid;
    krk_pkg::tag_t tag;
    krk_pkg::epoch_t epoch;
    logic [krk_pkg::OPEN_TIME_W-1:0] open_time;
    krk_pkg::result_flags_t flags;
  } disc_meta_t;

  typedef struct packed {
    logic signed [krk_pkg::COEF_W-1:0] m00;
    logic signed [krk_pkg::COEF_W-1:0] m01;
    logic signed [krk_pkg::COEF_W-1:0] m10;
    logic signed [krk_pkg::COEF_W-1:0] m11;
  } matrix_t;

  typedef struct packed {
    logic signed [krk_pkg::PROJ_W-1:0] threshold0;
    logic signed [krk_pkg::PROJ_W-1:0] threshold1;
    logic [krk_pkg::PROJ_W-2:0] margin;
  } bounds_t;

endpackage
