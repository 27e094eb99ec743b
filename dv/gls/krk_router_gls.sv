// Router netlist in the RTL chip

module krk_router
  import krk_pkg::*;
#(
    parameter int NumChannels = N_CHANNELS,
    parameter int NumSequencers = N_SEQUENCERS,
    parameter int NumParity = N_PARITY,
    parameter int NumSlots = N_REQ_SLOTS
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  time_info_t                       local_time_i,
    input  time_info_t                       remote_time_i,
    input  time_info_t                       parity_time_i,
    input  time_info_t                       wait_time_i,
    input  result_t                          local_i               [  NumChannels],
    input  result_t                          remote_i              [  NumChannels],
    input  logic                             link_gap_i,
    input  arm_req_t                         arm_i                 [NumSequencers],
    input  parity_arm_t                      parity_arm_i          [NumSequencers],
    input  logic         [NumSequencers-1:0] release_valid_i,
    input  logic         [       SLOT_W-1:0] release_slot_i        [NumSequencers],
    input  logic         [NumSequencers-1:0] soft_reset_i,
    output slot_status_t                     slot_status_o         [NumSequencers][NumSlots],
    output logic         [    NumParity-1:0] parity_enable_o,
    output logic         [        SEQ_W-1:0] parity_owner_o        [    NumParity],
    output result_t                          local_o               [  NumChannels],
    output result_t                          remote_o              [  NumChannels],
    output logic         [  NumChannels-1:0] remote_record_enable_o,
    input  reg_req_t                         reg_req_i,
    output reg_rsp_t                         reg_rsp_o
);

  localparam int ResultW = $bits(result_t);
  localparam int ArmW = $bits(arm_req_t);
  localparam int ParityArmW = $bits(parity_arm_t);
  localparam int StatusW = $bits(slot_status_t);

  logic [NumChannels*ResultW-1:0] local_in;
  logic [NumChannels*ResultW-1:0] remote_in;
  logic [NumSequencers*ArmW-1:0] arm_in;
  logic [NumSequencers*ParityArmW-1:0] parity_arm_in;
  logic [NumSequencers*SLOT_W-1:0] release_slot_in;
  logic [NumSequencers*NumSlots*StatusW-1:0] slot_status_out;
  logic [NumParity*SEQ_W-1:0] parity_owner_out;
  logic [NumChannels*ResultW-1:0] local_out;
  logic [NumChannels*ResultW-1:0] remote_out;

  // Element 0 of an unpacked array port sits at the top of the flat netlist port
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    localparam int Lsb = (NumChannels - 1 - c) * ResultW;
    assign local_in[Lsb+:ResultW] = local_i[c];
    assign remote_in[Lsb+:ResultW] = remote_i[c];
    assign local_o[c] = local_out[Lsb+:ResultW];
    assign remote_o[c] = remote_out[Lsb+:ResultW];
  end

  for (genvar s = 0; s < NumSequencers; s++) begin : g_sequencer
    localparam int Index = NumSequencers - 1 - s;
    assign arm_in[Index*ArmW+:ArmW] = arm_i[s];
    assign parity_arm_in[Index*ParityArmW+:ParityArmW] = parity_arm_i[s];
    assign release_slot_in[Index*SLOT_W+:SLOT_W] = release_slot_i[s];
    for (genvar k = 0; k < NumSlots; k++) begin : g_slot
      localparam int Lsb = (NumSequencers * NumSlots - 1 - (s * NumSlots + k)) * StatusW;
      assign slot_status_o[s][k] = slot_status_out[Lsb+:StatusW];
    end
  end

  for (genvar p = 0; p < NumParity; p++) begin : g_parity
    assign parity_owner_o[p] = parity_owner_out[(NumParity-1-p)*SEQ_W+:SEQ_W];
  end

  krk_router_netlist u_netlist (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .local_time_i          (local_time_i),
      .remote_time_i         (remote_time_i),
      .parity_time_i         (parity_time_i),
      .wait_time_i           (wait_time_i),
      .local_i               (local_in),
      .remote_i              (remote_in),
      .link_gap_i            (link_gap_i),
      .arm_i                 (arm_in),
      .parity_arm_i          (parity_arm_in),
      .release_valid_i       (release_valid_i),
      .release_slot_i        (release_slot_in),
      .soft_reset_i          (soft_reset_i),
      .slot_status_o         (slot_status_out),
      .parity_enable_o       (parity_enable_o),
      .parity_owner_o        (parity_owner_out),
      .local_o               (local_out),
      .remote_o              (remote_out),
      .remote_record_enable_o(remote_record_enable_o),
      .reg_req_i             (reg_req_i),
      .reg_rsp_o             (reg_rsp_o)
  );

endmodule
