// Decoder for equivalence runs

module krk_decoder_eqy
  import krk_pkg::*;
  import krk_decoder_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  bus_result_t     [   2*N_CHANNELS-1:0]   member_i,
    input  bus_result_t     [   2*N_CHANNELS-1:0]   last_i,
    input  decoder_config_t                         config_i,
    input  logic                                    arm_valid_i,
    input  decode_arm_t                             arm_i,
    input  epoch_t                                  epoch_i,
    input  logic                                    load_i,
    input  logic                                    cancel_i,
    input  logic                                    clear_reference_i,
    input  table_request_t                          table_i,
    output logic                                    table_ready_o,
    output logic                                    table_done_o,
    output logic            [         REG_DATA_W-1:0] table_rdata_o,
    output logic                                    armed_o,
    output logic                                    busy_o,
    output decoder_slot_t                           slot_o,
    output decode_event_t                           decode_o,
    output syndrome_t                               reference_o
);

  localparam int NumMembers = 2 * N_CHANNELS;

  // Hold the decoder in reset in the first cycle, so that both designs start
  // from their reset state rather than from any state
  logic started_q = 1'b0;
  logic decoder_rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign decoder_rst_n = rst_ni && started_q;

  // Unpack the members, which eqy cannot match as an unpacked port
  bus_result_t member[NumMembers];
  bus_result_t last[NumMembers];

  for (genvar m = 0; m < NumMembers; m++) begin : g_member
    assign member[m] = member_i[m];
    assign last[m]   = last_i[m];
  end

  decoder_slot_t slot;
  decode_event_t decode;

  krk_decoder u_decoder (
      .clk_i            (clk_i),
      .rst_ni           (decoder_rst_n),
      .member_i         (member),
      .last_i           (last),
      .config_i         (config_i),
      .arm_valid_i      (arm_valid_i),
      .arm_i            (arm_i),
      .epoch_i          (epoch_i),
      .load_i           (load_i),
      .cancel_i         (cancel_i),
      .clear_reference_i(clear_reference_i),
      .table_i          (table_i),
      .table_ready_o    (table_ready_o),
      .table_done_o     (table_done_o),
      .table_rdata_o    (table_rdata_o),
      .armed_o          (armed_o),
      .busy_o           (busy_o),
      .slot_o           (slot),
      .decode_o         (decode),
      .reference_o      (reference_o)
  );

  // Compare the correction only with its valid bit, because the slot and the
  // record carry a correction only in the cycle they are valid
  always_comb begin
    slot_o = slot;
    slot_o.correction = slot.valid ? slot.correction : '0;
    decode_o = decode;
    decode_o.correction = decode.valid ? decode.correction : '0;
  end

endmodule
