// Link receiver for equivalence runs

module krk_link_rx_eqy
  import krk_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  time_info_t                           time_i,
    input  logic                                 enable_i,
    input  logic                                 soft_reset_i,
    input  logic                                 rx_valid_i,
    input  logic                                 rx_sop_i,
    input  logic         [           LINK_W-1:0] rx_data_i,
    output result_t      [       N_CHANNELS-1:0] remote_o,
    output logic                                 link_gap_o,
    output logic                                 packet_ok_o,
    output logic                                 crc_error_o,
    output logic                                 framing_error_o,
    output logic                                 gap_o,
    output logic                                 expect_valid_o,
    output logic         [       LINK_SEQ_W-1:0] expect_o,
    output error_event_t                         error_o,
    output error_event_t                         channel_error_o
);

  // Pack the remote slots, which eqy cannot match as an unpacked port
  result_t remote[N_CHANNELS];

  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_remote
    assign remote_o[c] = remote[c];
  end

  krk_link_rx u_link_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .enable_i       (enable_i),
      .soft_reset_i   (soft_reset_i),
      .rx_valid_i     (rx_valid_i),
      .rx_sop_i       (rx_sop_i),
      .rx_data_i      (rx_data_i),
      .remote_o       (remote),
      .link_gap_o     (link_gap_o),
      .packet_ok_o    (packet_ok_o),
      .crc_error_o    (crc_error_o),
      .framing_error_o(framing_error_o),
      .gap_o          (gap_o),
      .expect_valid_o (expect_valid_o),
      .expect_o       (expect_o),
      .error_o        (error_o),
      .channel_error_o(channel_error_o)
  );

endmodule
