// Readout subsystem

`include "krk_assert.svh"

module krk_readout
  import krk_pkg::*;
  import krk_integrator_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input adc_word_t  [N_FEEDLINES-1:0] adc_i,
    input time_info_t                   time_i,

    // Acquires in, results and errors out
    input  acq_event_t     [ N_CHANNELS-1:0] acq_event_i,
    output logic           [ N_CHANNELS-1:0] acq_ready_o,
    output result_t        [ N_CHANNELS-1:0] result_o,
    input  record_credit_t [ N_CHANNELS-1:0] credit_i,
    output error_event_t   [N_FEEDLINES-1:0] ingress_error_o,
    output error_event_t   [ N_CHANNELS-1:0] integrator_error_o,

    // Register windows
    input  reg_req_t [N_FEEDLINES-1:0] ingress_req_i,
    output reg_rsp_t [N_FEEDLINES-1:0] ingress_rsp_o,
    input  reg_req_t                   nco_req_i,
    output reg_rsp_t                   nco_rsp_o,
    input  reg_req_t                   readout_req_i,
    output reg_rsp_t                   readout_rsp_o,
    input  reg_req_t                   weight_req_i,
    output reg_rsp_t                   weight_rsp_o,
    input  reg_req_t                   capture_req_i,
    output reg_rsp_t                   capture_rsp_o,
    input  reg_req_t                   capture_data_req_i,
    output reg_rsp_t                   capture_data_rsp_o
);

  ingress_word_t [N_FEEDLINES-1:0] ingress_word;
  cplx_sample_t [N_CHANNELS-1:0] sample;
  reg_req_t [N_CHANNELS-1:0] channel_weight_req;
  reg_rsp_t [N_CHANNELS-1:0] channel_weight_rsp;
  disc_params_t [N_CHANNELS-1:0] params;
  logic [N_CHANNELS-1:0][N_CONTEXTS-1:0] context_busy;
  logic [N_CHANNELS-1:0][ORDER_COUNT_W-1:0] order_count;
  logic [N_CHANNELS-1:0] refused;
  logic [N_CHANNELS-1:0] delivered;

  // The error records raise the INGRESS cause, so the ingress pulses are spare
  logic [N_FEEDLINES-1:0] unused_ingress_irq;

  // Ingress per feedline
  for (genvar f = 0; f < N_FEEDLINES; f++) begin : g_feedline
    krk_ingress u_ingress (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .feedline_i(FEEDLINE_W'(f)),
        .adc_i     (adc_i[f]),
        .ingress_o (ingress_word[f]),
        .reg_req_i (ingress_req_i[f]),
        .reg_rsp_o (ingress_rsp_o[f]),
        .error_o   (ingress_error_o[f]),
        .irq_o     (unused_ingress_irq[f])
    );
  end

  // NCO and mixer bank
  krk_nco_mixer u_nco_mixer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ingress_i  (ingress_word),
      .time_info_i(time_i),
      .reg_req_i  (nco_req_i),
      .reg_rsp_o  (nco_rsp_o),
      .sample_o   (sample)
  );

  // Delay the timestamp once for every channel and the capture buffer, so that
  // each sees the tag of its sample. The load bit is reset because it marks a
  // jump.
  timestamp_t tag_time_q[SAMPLE_TO_INTEGRATOR];
  epoch_t tag_epoch_q[SAMPLE_TO_INTEGRATOR];
  logic [SAMPLE_TO_INTEGRATOR-1:0] tag_load_q;
  sample_tag_t prior_tag;
  sample_tag_t sample_tag;

  always_ff @(posedge clk_i) begin
    tag_time_q[0]  <= time_i.now;
    tag_epoch_q[0] <= time_i.epoch;
    for (int s = 1; s < SAMPLE_TO_INTEGRATOR; s++) begin
      tag_time_q[s]  <= tag_time_q[s-1];
      tag_epoch_q[s] <= tag_epoch_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_load_q <= '0;
    end else begin
      tag_load_q <= {tag_load_q[SAMPLE_TO_INTEGRATOR-2:0], time_i.load};
    end
  end

  // The first stage also serves the integrators' retirement check
  assign prior_tag.now = tag_time_q[0][OPEN_TIME_W-1:0];
  assign prior_tag.epoch = tag_epoch_q[0];
  assign prior_tag.load = tag_load_q[0];

  assign sample_tag.now = tag_time_q[SAMPLE_TO_INTEGRATOR-1][OPEN_TIME_W-1:0];
  assign sample_tag.epoch = tag_epoch_q[SAMPLE_TO_INTEGRATOR-1];
  assign sample_tag.load = tag_load_q[SAMPLE_TO_INTEGRATOR-1];

  // Integrator and discriminator per channel
  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_channel
    window_result_t window;

    krk_integrator u_integrator (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .channel_i     (CHANNEL_W'(c)),
        .time_i        (time_i),
        .prior_tag_i   (prior_tag),
        .tag_i         (sample_tag),
        .sample_i      (sample[c]),
        .acq_i         (acq_event_i[c]),
        .acq_ready_o   (acq_ready_o[c]),
        .weight_req_i  (channel_weight_req[c]),
        .weight_rsp_o  (channel_weight_rsp[c]),
        .result_o      (window),
        .credit_i      (credit_i[c]),
        .error_o       (integrator_error_o[c]),
        .context_busy_o(context_busy[c]),
        .order_count_o (order_count[c])
    );

    krk_discriminator u_discriminator (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .load_i  (time_i.load),
        .params_i(params[c]),
        .window_i(window),
        .result_o(result_o[c])
    );

    assign refused[c]   = integrator_error_o[c].valid;
    assign delivered[c] = result_o[c].valid;
  end

  // Readout registers and weight access
  krk_readout_regs u_readout_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (readout_req_i),
      .reg_rsp_o           (readout_rsp_o),
      .weight_req_i        (weight_req_i),
      .weight_rsp_o        (weight_rsp_o),
      .channel_weight_req_o(channel_weight_req),
      .channel_weight_rsp_i(channel_weight_rsp),
      .params_o            (params),
      .context_busy_i      (context_busy),
      .order_count_i       (order_count),
      .refused_i           (refused),
      .result_i            (delivered)
  );

  // Capture buffer
  krk_capture u_capture (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .time_i       (time_i),
      .sample_time_i(tag_time_q[SAMPLE_TO_INTEGRATOR-1]),
      .adc_i        (adc_i),
      .sample_i     (sample),
      .acq_event_i  (acq_event_i),
      .acq_ready_i  (acq_ready_o),
      .reg_req_i    (capture_req_i),
      .reg_rsp_o    (capture_rsp_o),
      .data_req_i   (capture_data_req_i),
      .data_rsp_o   (capture_data_rsp_o)
  );

  // Every result carries a channel tag of its own channel
  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_checks
    `KRK_ASSERT(result_on_own_channel,
                result_o[c].valid |-> result_o[c].tag[TAG_W-1-:CHANNEL_W] == CHANNEL_W'(c), clk_i,
                rst_ni)
  end

endmodule
