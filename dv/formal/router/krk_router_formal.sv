// Router proof harness

module krk_router_formal
  import krk_pkg::*;
#(
    parameter int NumChannels = 2,
    parameter int NumSequencers = 2,
    parameter int NumParity = 1,
    parameter int NumSlots = 2
) (
    input logic                                         clk_i,
    input logic [               $bits(time_info_t)-1:0] time_bits_i,
    input logic [      NumChannels*$bits(result_t)-1:0] local_bits_i,
    input logic [      NumChannels*$bits(result_t)-1:0] remote_bits_i,
    input logic                                         link_gap_i,
    input logic [   NumSequencers*$bits(arm_req_t)-1:0] arm_bits_i,
    input logic [NumSequencers*$bits(parity_arm_t)-1:0] parity_arm_bits_i,
    input logic [                    NumSequencers-1:0] release_valid_i,
    input logic [             NumSequencers*SLOT_W-1:0] release_slot_bits_i,
    input logic [                    NumSequencers-1:0] soft_reset_i,
    input logic [                 $bits(reg_req_t)-1:0] reg_req_bits_i
);

  // Hold reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  time_info_t time_info;
  result_t local_result[NumChannels];
  result_t remote_result[NumChannels];
  arm_req_t arm[NumSequencers];
  parity_arm_t parity_arm[NumSequencers];
  logic [SLOT_W-1:0] release_slot[NumSequencers];
  reg_req_t reg_req;

  assign time_info = time_bits_i;
  assign reg_req   = reg_req_bits_i;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign local_result[c]  = local_bits_i[c*$bits(result_t)+:$bits(result_t)];
    assign remote_result[c] = remote_bits_i[c*$bits(result_t)+:$bits(result_t)];
  end

  for (genvar s = 0; s < NumSequencers; s++) begin : g_sequencer
    assign arm[s] = arm_bits_i[s*$bits(arm_req_t)+:$bits(arm_req_t)];
    assign parity_arm[s] = parity_arm_bits_i[s*$bits(parity_arm_t)+:$bits(parity_arm_t)];
    assign release_slot[s] = release_slot_bits_i[s*SLOT_W+:SLOT_W];
  end

  slot_status_t slot_status[NumSequencers][NumSlots];
  logic [NumParity-1:0] parity_enable;
  logic [SEQ_W-1:0] parity_owner[NumParity];
  result_t local_out[NumChannels];
  result_t remote_out[NumChannels];
  logic [NumChannels-1:0] remote_record_enable;
  reg_rsp_t reg_rsp;

  krk_router #(
      .NumChannels  (NumChannels),
      .NumSequencers(NumSequencers),
      .NumParity    (NumParity),
      .NumSlots     (NumSlots)
  ) u_router (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .time_i                (time_info),
      .local_i               (local_result),
      .remote_i              (remote_result),
      .link_gap_i            (link_gap_i),
      .arm_i                 (arm),
      .parity_arm_i          (parity_arm),
      .release_valid_i       (release_valid_i),
      .release_slot_i        (release_slot),
      .soft_reset_i          (soft_reset_i),
      .slot_status_o         (slot_status),
      .parity_enable_o       (parity_enable),
      .parity_owner_o        (parity_owner),
      .local_o               (local_out),
      .remote_o              (remote_out),
      .remote_record_enable_o(remote_record_enable),
      .reg_req_i             (reg_req),
      .reg_rsp_o             (reg_rsp)
  );

  krk_router_check #(
      .NumChannels  (NumChannels),
      .NumSequencers(NumSequencers),
      .NumSlots     (NumSlots)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .time_i         (time_info),
      .local_i        (local_result),
      .remote_i       (remote_result),
      .arm_i          (arm),
      .release_valid_i(release_valid_i),
      .release_slot_i (release_slot),
      .soft_reset_i   (soft_reset_i),
      .slot_status_i  (slot_status)
  );

endmodule
