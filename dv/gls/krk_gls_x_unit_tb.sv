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

  // A unit that drives register traffic after reset clears traffic_done while it runs
  reg traffic_done = 1'b1;
  integer traffic_failures = 0;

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
`elsif KRK_GLS_X_TIMEBASE
  localparam string Unit = "krk_timebase";
  localparam int NumControls = 3 + 2 * $bits(time_info_t) + DEADLINE_W + 2;

  logic sync = 1'b0;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;
  time_info_t time_now;
  deadline_t time_next;
  time_info_t time_delayed;
  error_event_t error;
  logic irq_alarm;
  wire [NumControls-1:0] controls = {
    reg_rsp.ack, reg_rsp.resp, time_now, time_next, time_delayed, error.valid, irq_alarm
  };
  localparam string Names = "reg_rsp_o.ack reg_rsp_o.resp time_o time_next_o time_d_o error_o.valid irq_sync_alarm_o";

  krk_timebase u_unit (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sync_i          (sync),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp),
      .time_o          (time_now),
      .time_next_o     (time_next),
      .time_d_o        (time_delayed),
      .error_o         (error),
      .irq_sync_alarm_o(irq_alarm)
  );

  // Timebase registers
  localparam logic [11:0] LoadValueLo = 12'h008;
  localparam logic [11:0] LoadValueHi = 12'h00C;
  localparam logic [11:0] Ctrl = 12'h010;
  localparam logic [11:0] SyncPeriod = 12'h018;
  localparam logic [11:0] Status = 12'h01C;
  localparam logic [11:0] EpochReg = 12'h020;
  localparam logic [11:0] GlitchCount = 12'h024;
  localparam logic [11:0] AlarmCount = 12'h028;
  localparam logic [11:0] MissingCount = 12'h02C;
  localparam logic [11:0] SyncCount = 12'h030;

  localparam logic [31:0] CtrlLoadNow = 32'h1;
  localparam logic [31:0] CtrlSyncArm = 32'h2;
  localparam logic [31:0] CtrlRealign = 32'h4;

  // SYNC_WIDTH is left at its reset value
  localparam int SyncWidth = 4;
  localparam int Period = 40;
  localparam int AckLimit = 8;
  localparam int LoadSettle = 8;
  localparam longint unsigned NowValue = 64'h0000_0001_0000_1000;
  localparam longint unsigned AlignValue = 64'h0000_0000_0000_2000;

  // The realignment sets the expected edge to AlignValue + 2 * Period, and
  // the missing sync follows half a period after it
  localparam longint unsigned MissingTime = AlignValue + 2 * Period + Period / 2 + LoadSettle;

  integer error_events = 0;
  integer alarm_pulses = 0;
  reg error_last = 1'b0;
  reg alarm_last = 1'b0;

  // Count rising edges of the error and alarm outputs
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (error.valid === 1'b1 && error_last !== 1'b1) error_events = error_events + 1;
      if (irq_alarm === 1'b1 && alarm_last !== 1'b1) alarm_pulses = alarm_pulses + 1;
    end
    error_last = error.valid;
    alarm_last = irq_alarm;
  end

  task automatic traffic_fail(input string message);
    traffic_failures = traffic_failures + 1;
    $display("FAIL traffic: %0s", message);
  endtask

  // Drive inputs just after the rising edge
  task automatic step(input integer count);
    repeat (count) @(posedge clk);
    #(100ps);
  endtask

  task automatic access(input bit write, input logic [11:0] offset, input logic [31:0] wdata,
                        output logic [31:0] rdata);
    integer waited;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = WIN_TIMEBASE | REG_ADDR_W'(offset);
    reg_req.wdata = wdata;
    step(1);
    reg_req = '0;
    waited = 0;
    while (reg_rsp.ack !== 1'b1 && waited < AckLimit) begin
      step(1);
      waited = waited + 1;
    end
    rdata = reg_rsp.rdata;
    if (reg_rsp.ack !== 1'b1) traffic_fail($sformatf("no answer at 0x%03h within %0d cycles", offset, AckLimit));
    else if (reg_rsp.resp !== RESP_OKAY) traffic_fail($sformatf("response %b at 0x%03h", reg_rsp.resp, offset));
    step(1);
  endtask

  task automatic write_reg(input logic [11:0] offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    access(1'b1, offset, wdata, rdata);
  endtask

  task automatic expect_reg(input string name, input logic [11:0] offset, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] rdata;
    access(1'b0, offset, '0, rdata);
    $display("%0s reads 0x%08h", name, rdata);
    if ((rdata & mask) !== (expected & mask))
      traffic_fail($sformatf("%0s reads 0x%08h, expected 0x%08h in mask 0x%08h", name, rdata, expected, mask));
  endtask

  task automatic expect_near(input string what, input longint unsigned base);
    if (time_now.now < base || time_now.now > base + 2 * LoadSettle)
      traffic_fail($sformatf("timestamp 0x%016h after %0s, expected 0x%016h or a little later", time_now.now,
                             what, base));
    else $display("timestamp 0x%016h after %0s, epoch %0d", time_now.now, what, time_now.epoch);
  endtask

  task automatic sync_pulse(input integer width);
    sync = 1'b1;
    step(width);
    sync = 1'b0;
  endtask

  // Load, align, glitch, realign and miss a sync after reset. A period
  // shorter than the run puts a missing sync inside it.
  initial begin : traffic
    integer waited;
    traffic_done = 1'b0;
    wait (rst_n === 1'b1);
    step(8);

    // Load the timestamp now
    $display("traffic: LOAD_NOW to 0x%016h", NowValue);
    write_reg(LoadValueLo, NowValue[31:0]);
    write_reg(LoadValueHi, NowValue[63:32]);
    write_reg(Ctrl, CtrlLoadNow);
    step(LoadSettle);
    expect_near("LOAD_NOW", NowValue);

    // Arm an alignment and send a full-width pulse
    $display("traffic: SYNC_ARM to 0x%016h with a period of %0d cycles", AlignValue, Period);
    write_reg(SyncPeriod, Period);
    write_reg(LoadValueLo, AlignValue[31:0]);
    write_reg(LoadValueHi, AlignValue[63:32]);
    write_reg(Ctrl, CtrlSyncArm);
    sync_pulse(SyncWidth);
    step(LoadSettle);
    expect_near("alignment", AlignValue);
    expect_reg("STATUS", Status, 32'h1, 32'h5);

    // Send a glitch, then an early pulse with realignment on
    $display("traffic: glitch, then an early pulse with REALIGN");
    sync_pulse(1);
    step(2);
    write_reg(Ctrl, CtrlRealign);
    sync_pulse(SyncWidth);
    step(LoadSettle);
    expect_near("realignment", AlignValue + Period);

    // Wait past the missing sync of the next expected edge
    $display("traffic: wait for a missing sync");
    waited = 0;
    while (time_now.now !== MissingTime && waited < 4 * Period) begin
      step(1);
      waited = waited + 1;
    end
    if (time_now.now !== MissingTime)
      traffic_fail($sformatf("timestamp 0x%016h never reached 0x%016h", time_now.now, MissingTime));

    // Read the counters and the epoch before the next missing sync
    expect_reg("MISSING_COUNT", MissingCount, 32'd1, '1);
    expect_reg("ALARM_COUNT", AlarmCount, 32'd1, '1);
    expect_reg("SYNC_COUNT", SyncCount, 32'd2, '1);
    expect_reg("GLITCH_COUNT", GlitchCount, 32'd1, '1);
    expect_reg("EPOCH", EpochReg, 32'd3, 32'h3);
    $display("traffic: %0d error events and %0d alarm pulses", error_events, alarm_pulses);
    if (error_events != 2) traffic_fail($sformatf("%0d error events, expected 2", error_events));
    if (alarm_pulses == 0) traffic_fail("no alarm pulse");
    traffic_done = 1'b1;
  end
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

    if (!traffic_done) begin
      traffic_failures = traffic_failures + 1;
      $display("FAIL traffic: register traffic did not finish within %0d cycles", cycles);
    end
    if (failures == 0 && traffic_failures == 0)
      $display("PASS %0s: every control output known for %0d cycles after reset", Unit, cycles);
    else if (failures != 0) $display("FAIL %0s: unknown control outputs in %0d cycles after reset", Unit, failures);
    else $display("FAIL %0s: %0d traffic checks failed", Unit, traffic_failures);
    $finish;
  end

endmodule
