// Karakul-QRS full chip

`include "krk_assert.svh"

module krk_qrs_top
  import krk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Converters
    input logic [N_FEEDLINES-1:0]                            adc_valid_i,
    input logic [N_FEEDLINES-1:0][N_LANES-1:0]               adc_overrange_i,
    input logic [N_FEEDLINES-1:0][N_LANES-1:0][SAMPLE_W-1:0] adc_sample_i,

    input logic sync_i,

    // Feedback link
    input  logic              link_rx_valid_i,
    input  logic              link_rx_sop_i,
    input  logic [LINK_W-1:0] link_rx_data_i,
    output logic              link_tx_valid_o,
    output logic              link_tx_sop_o,
    output logic [LINK_W-1:0] link_tx_data_o,

    // AXI4-Lite slave
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    output logic [           1:0] s_axil_bresp_o,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,

    // AXI4 master, write channels
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  DMA_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  DMA_DATA_W-1:0] m_axi_wdata_o,
    output logic [DMA_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [             1:0] m_axi_bresp_i,

    // Pulse triggers
    output logic [N_SEQUENCERS-1:0]                    trig_valid_o,
    output logic [N_SEQUENCERS-1:0][       WAVE_W-1:0] trig_wave_o,
    output logic [N_SEQUENCERS-1:0][        AMP_W-1:0] trig_amplitude_o,
    output logic [N_SEQUENCERS-1:0][FRAME_PHASE_W-1:0] trig_frame_phase_o,
    output logic [N_SEQUENCERS-1:0][      PHASE_W-1:0] trig_fine_delay_o,
    output logic [N_SEQUENCERS-1:0]                    trig_late_o,

    output logic irq_o
);

  logic rst_n;
  adc_word_t [N_FEEDLINES-1:0] adc;
  time_info_t time_info;
  acq_event_t [N_CHANNELS-1:0] acq_event;
  logic [N_CHANNELS-1:0] acq_ready;
  result_t [N_CHANNELS-1:0] local_result;
  record_credit_t [N_CHANNELS-1:0] local_credit;
  error_event_t [N_FEEDLINES-1:0] ingress_error;
  error_event_t [N_CHANNELS-1:0] integrator_error;
  reg_req_t [N_FEEDLINES-1:0] ingress_req;
  reg_rsp_t [N_FEEDLINES-1:0] ingress_rsp;
  reg_req_t nco_req;
  reg_rsp_t nco_rsp;
  reg_req_t readout_req;
  reg_rsp_t readout_rsp;
  reg_req_t weight_req;
  reg_rsp_t weight_rsp;
  reg_req_t capture_req;
  reg_rsp_t capture_rsp;
  reg_req_t capture_data_req;
  reg_rsp_t capture_data_rsp;

  // Check the sizes this build supports
  if (N_QUBITS != 4 && N_QUBITS != 16 && N_QUBITS != 24) begin : g_size_unknown
    $fatal(1, "KRK_QUBITS is %0d, but the sizes built are 4, 16 and 24 qubits", N_QUBITS);
  end
  `KRK_ASSERT_INIT(feedlines_fit_size, N_FEEDLINES == (N_QUBITS > 16 ? 3 : 2))
  `KRK_ASSERT_INIT(units_fit_format, N_CHANNELS <= FORMAT_UNITS && N_SEQUENCERS <= FORMAT_UNITS)
  `KRK_ASSERT_INIT(window_min_supported,
                   WINDOW_MIN >= WINDOW_MIN_FLOOR && WINDOW_MIN >= 3 * N_CHANNELS)

  // Release the reset synchronously
  krk_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Converter words
  for (genvar f = 0; f < N_FEEDLINES; f++) begin : g_adc
    assign adc[f].valid = adc_valid_i[f];
    assign adc[f].overrange = adc_overrange_i[f];
    assign adc[f].sample = adc_sample_i[f];
  end

  krk_control #(
      .FULL_BUILD(1'b1)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sync_i            (sync_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .link_rx_valid_i   (link_rx_valid_i),
      .link_rx_sop_i     (link_rx_sop_i),
      .link_rx_data_i    (link_rx_data_i),
      .link_tx_valid_o   (link_tx_valid_o),
      .link_tx_sop_o     (link_tx_sop_o),
      .link_tx_data_o    (link_tx_data_o),
      .trig_valid_o      (trig_valid_o),
      .trig_wave_o       (trig_wave_o),
      .trig_amplitude_o  (trig_amplitude_o),
      .trig_frame_phase_o(trig_frame_phase_o),
      .trig_fine_delay_o (trig_fine_delay_o),
      .trig_late_o       (trig_late_o),
      .irq_o             (irq_o),
      .time_o            (time_info),
      .acq_event_o       (acq_event),
      .acq_ready_i       (acq_ready),
      .local_result_i    (local_result),
      .local_credit_o    (local_credit),
      .readout_error_i   ({ingress_error, integrator_error}),
      .ingress_req_o     (ingress_req),
      .ingress_rsp_i     (ingress_rsp),
      .nco_req_o         (nco_req),
      .nco_rsp_i         (nco_rsp),
      .readout_req_o     (readout_req),
      .readout_rsp_i     (readout_rsp),
      .weight_req_o      (weight_req),
      .weight_rsp_i      (weight_rsp),
      .capture_req_o     (capture_req),
      .capture_rsp_i     (capture_rsp),
      .capture_data_req_o(capture_data_req),
      .capture_data_rsp_i(capture_data_rsp)
  );

  krk_readout u_readout (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .adc_i             (adc),
      .time_i            (time_info),
      .acq_event_i       (acq_event),
      .acq_ready_o       (acq_ready),
      .result_o          (local_result),
      .credit_i          (local_credit),
      .ingress_error_o   (ingress_error),
      .integrator_error_o(integrator_error),
      .ingress_req_i     (ingress_req),
      .ingress_rsp_o     (ingress_rsp),
      .nco_req_i         (nco_req),
      .nco_rsp_o         (nco_rsp),
      .readout_req_i     (readout_req),
      .readout_rsp_o     (readout_rsp),
      .weight_req_i      (weight_req),
      .weight_rsp_o      (weight_rsp),
      .capture_req_i     (capture_req),
      .capture_rsp_o     (capture_rsp),
      .capture_data_req_i(capture_data_req),
      .capture_data_rsp_o(capture_data_rsp)
  );

  `KRK_ASSERT_KNOWN(trigger_valid_known, trig_valid_o, clk_i, rst_n)
  `KRK_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)

endmodule
