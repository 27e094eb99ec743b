// Reset from X on a unit netlist

`timescale 1ns / 1ps

module krk_gls_x_unit_tb;
  import krk_pkg::*;

  localparam int ClockHalf = 1500;

  integer reset_cycles = 16;
  integer cycles = 200;
  integer cycle = 0;
  integer failures = 0;
  integer first_known = -1;

  reg clk = 1'b0;
  reg rst_n;

  always #(ClockHalf * 1ps) clk = ~clk;

  // Tie every input to zero, which is idle for every request and valid bit.
  // Each unit gathers its control outputs into one vector.
`ifdef KRK_GLS_X_LINK_TX
  localparam string Unit = "krk_link_tx";
  localparam int NumControls = 4;

  logic tx_valid;
  logic tx_sop;
  logic packet_sent;
  error_event_t error;
  wire [NumControls-1:0] controls = {tx_valid, tx_sop, packet_sent, error.valid};
  localparam string Names = "tx_valid_o tx_sop_o packet_sent_o error_o.valid";

  krk_link_tx u_unit (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (1'b0),
      .soft_reset_i (1'b0),
      .export_mask_i('0),
      .local_i      ('0),
      .tx_valid_o   (tx_valid),
      .tx_sop_o     (tx_sop),
      .tx_data_o    (),
      .sequence_o   (),
      .packet_sent_o(packet_sent),
      .drop_count_o (),
      .error_o      (error)
  );
`elsif KRK_GLS_X_INTEGRATOR
  import krk_integrator_pkg::N_CONTEXTS;

  localparam string Unit = "krk_integrator";
  localparam int NumControls = 4 + N_CONTEXTS;

  logic acq_ready;
  reg_rsp_t weight_rsp;
  window_result_t result;
  error_event_t error;
  logic [N_CONTEXTS-1:0] context_busy;
  wire [NumControls-1:0] controls = {acq_ready, weight_rsp.ack, result.valid, error.valid, context_busy};
  localparam string Names = "acq_ready_o weight_rsp_o.ack result_o.valid error_o.valid context_busy_o";

  krk_integrator u_unit (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .channel_i     ('0),
      .time_i        ('0),
      .prior_tag_i   ('0),
      .tag_i         ('0),
      .sample_i      ('0),
      .acq_i         ('0),
      .acq_ready_o   (acq_ready),
      .weight_req_i  ('0),
      .weight_rsp_o  (weight_rsp),
      .result_o      (result),
      .credit_i      ('0),
      .error_o       (error),
      .context_busy_o(context_busy),
      .order_count_o ()
  );
`elsif KRK_GLS_X_DISCRIMINATOR
  localparam string Unit = "krk_discriminator";
  localparam int NumControls = 1;

  result_t result;
  wire [NumControls-1:0] controls = result.valid;
  localparam string Names = "result_o.valid";

  krk_discriminator u_unit (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .load_i  (1'b0),
      .params_i('0),
      .window_i('0),
      .result_o(result)
  );
`elsif KRK_GLS_X_INGRESS
  localparam string Unit = "krk_ingress";
  localparam int NumControls = 4;

  ingress_word_t word;
  reg_rsp_t reg_rsp;
  error_event_t error;
  logic irq;
  wire [NumControls-1:0] controls = {word.valid, reg_rsp.ack, error.valid, irq};
  localparam string Names = "ingress_o.valid reg_rsp_o.ack error_o.valid irq_o";

  krk_ingress u_unit (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .feedline_i('0),
      .adc_i     ('0),
      .ingress_o (word),
      .reg_req_i ('0),
      .reg_rsp_o (reg_rsp),
      .error_o   (error),
      .irq_o     (irq)
  );
`elsif KRK_GLS_X_CAPTURE
  localparam string Unit = "krk_capture";
  localparam int NumControls = 2;

  reg_rsp_t reg_rsp;
  reg_rsp_t data_rsp;
  wire [NumControls-1:0] controls = {reg_rsp.ack, data_rsp.ack};
  localparam string Names = "reg_rsp_o.ack data_rsp_o.ack";

  krk_capture u_unit (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_i       ('0),
      .sample_time_i('0),
      .adc_i        ('0),
      .sample_i     ('0),
      .acq_event_i  ('0),
      .acq_ready_i  ('0),
      .reg_req_i    ('0),
      .reg_rsp_o    (reg_rsp),
      .data_req_i   ('0),
      .data_rsp_o   (data_rsp)
  );
`elsif KRK_GLS_X_NCO_MIXER
  localparam string Unit = "krk_nco_mixer";
  localparam int NumControls = 1 + N_CHANNELS;

  reg_rsp_t reg_rsp;
  cplx_sample_t [N_CHANNELS-1:0] samples;
  logic [N_CHANNELS-1:0] sample_valid;
  wire [NumControls-1:0] controls = {reg_rsp.ack, sample_valid};
  localparam string Names = "reg_rsp_o.ack sample_o[].valid";

  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_channel
    assign sample_valid[c] = samples[c].valid;
  end

  krk_nco_mixer u_unit (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ingress_i  ('0),
      .time_info_i('0),
      .reg_req_i  ('0),
      .reg_rsp_o  (reg_rsp),
      .sample_o   (samples)
  );
`elsif KRK_GLS_X_READOUT_REGS
  localparam string Unit = "krk_readout_regs";
  localparam int NumControls = 2 + N_CHANNELS;

  reg_rsp_t reg_rsp;
  reg_rsp_t weight_rsp;
  reg_req_t [N_CHANNELS-1:0] channel_req;
  logic [N_CHANNELS-1:0] channel_req_valid;
  wire [NumControls-1:0] controls = {reg_rsp.ack, weight_rsp.ack, channel_req_valid};
  localparam string Names = "reg_rsp_o.ack weight_rsp_o.ack channel_weight_req_o[].valid";

  for (genvar c = 0; c < N_CHANNELS; c++) begin : g_channel
    assign channel_req_valid[c] = channel_req[c].valid;
  end

  krk_readout_regs u_unit (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .reg_req_i           ('0),
      .reg_rsp_o           (reg_rsp),
      .weight_req_i        ('0),
      .weight_rsp_o        (weight_rsp),
      .channel_weight_req_o(channel_req),
      .channel_weight_rsp_i('0),
      .params_o            (),
      .context_busy_i      ('0),
      .order_count_i       ('0),
      .refused_i           ('0),
      .result_i            ('0)
  );
`else
  initial begin
    $display("FAIL no unit selected");
    $finish;
  end
  localparam string Unit = "none";
  localparam int NumControls = 1;
  wire [NumControls-1:0] controls = 1'bx;
  localparam string Names = "";
`endif

  // Find an X or Z bit
  function automatic integer unknown_bits(input [NumControls-1:0] value);
    integer i;
    unknown_bits = 0;
    for (i = 0; i < NumControls; i = i + 1) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) unknown_bits = unknown_bits + 1;
    end
  endfunction

  // Sample the outputs in the middle of each cycle
  initial begin
    $display("check %0s from X, control outputs: %0s", Unit, Names);
    if ($value$plusargs("cycles=%d", cycles)) $display("run %0d cycles after reset", cycles);

    // Hold reset from time zero
    if ($value$plusargs("reset_cycles=%d", reset_cycles) && reset_cycles == 0)
      $display("run without a reset");
    else $display("hold reset for %0d cycles from time zero", reset_cycles);
    rst_n = reset_cycles == 0;
    for (cycle = 0; cycle < reset_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (first_known < 0 && unknown_bits(controls) == 0) begin
        first_known = cycle;
        $display("control outputs known in reset cycle %0d", cycle);
      end
    end
    if (first_known < 0 && reset_cycles > 0) $display("control outputs still unknown at the end of reset");

    // Release the reset, then check every cycle
    rst_n = 1'b1;
    $display("reset released");
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (unknown_bits(controls) != 0) begin
        failures = failures + 1;
        if (failures <= 20) $display("FAIL cycle %0d after reset: controls are %b", cycle, controls);
      end
      if (cycle % 50 == 49) $display("cycle %0d after reset, %0d cycles with unknown controls", cycle + 1, failures);
    end

    if (failures == 0) $display("PASS %0s: every control output known for %0d cycles after reset", Unit, cycles);
    else $display("FAIL %0s: unknown control outputs in %0d cycles after reset", Unit, failures);
    $finish;
  end

endmodule
