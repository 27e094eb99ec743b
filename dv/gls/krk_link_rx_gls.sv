// Link receiver netlist in the RTL chip

module krk_link_rx
  import krk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input time_info_t time_i,
    input logic       enable_i,
    input logic       soft_reset_i,

    input logic              rx_valid_i,
    input logic              rx_sop_i,
    input logic [LINK_W-1:0] rx_data_i,

    output result_t remote_o  [N_CHANNELS],
    output logic    link_gap_o,

    output logic                          packet_ok_o,
    output logic                          crc_error_o,
    output logic                          framing_error_o,
    output logic                          gap_o,
    output logic                          expect_valid_o,
    output logic         [LINK_SEQ_W-1:0] expect_o,
    output error_event_t                  error_o,
    output error_event_t                  channel_error_o
);

  localparam int ResultW = $bits(result_t);

  logic [N_CHANNELS*ResultW-1:0] remote_out;

  // Element 0 of an unpacked array port sits at the top of the flat netlist port
  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_channel
    assign remote_o[c] = remote_out[(N_CHANNELS-1-c)*ResultW+:ResultW];
  end

  krk_link_rx_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_i),
      .enable_i       (enable_i),
      .soft_reset_i   (soft_reset_i),
      .rx_valid_i     (rx_valid_i),
      .rx_sop_i       (rx_sop_i),
      .rx_data_i      (rx_data_i),
      .remote_o       (remote_out),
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
