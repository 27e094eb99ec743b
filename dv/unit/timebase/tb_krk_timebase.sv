// Timebase testbench

// The bench compares values of mixed widths as 64-bit integers, and its
// helpers take whole words and use only some bits.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_krk_timebase;
  import krk_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam logic [11:0] TimeLo = 12'h000;
  localparam logic [11:0] TimeHi = 12'h004;
  localparam logic [11:0] LoadLo = 12'h008;
  localparam logic [11:0] LoadHi = 12'h00c;
  localparam logic [11:0] Ctrl = 12'h010;
  localparam logic [11:0] SyncWidth = 12'h014;
  localparam logic [11:0] SyncPeriod = 12'h018;
  localparam logic [11:0] Status = 12'h01c;
  localparam logic [11:0] Epoch = 12'h020;
  localparam logic [11:0] GlitchCount = 12'h024;
  localparam logic [11:0] AlarmCount = 12'h028;
  localparam logic [11:0] MissingCount = 12'h02c;
  localparam logic [11:0] SyncCount = 12'h030;
  localparam logic [11:0] ExpectedLo = 12'h034;
  localparam logic [11:0] ExpectedHi = 12'h038;

  logic clk;
  logic rst_n;
  logic sync;
  reg_req_t req;
  reg_rsp_t rsp;
  time_info_t time_info;
  deadline_t time_next;
  time_info_t time_d;
  error_event_t error;
  logic irq;

  krk_timebase dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sync_i          (sync),
      .reg_req_i       (req),
      .reg_rsp_o       (rsp),
      .time_o          (time_info),
      .time_next_o     (time_next),
      .time_d_o        (time_d),
      .error_o         (error),
      .irq_sync_alarm_o(irq)
  );

  // Copy of the next value, which must equal the timebase in the next cycle
  time_info_t time_copy;
  logic copy_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_copy <= '0;
      copy_valid <= 1'b0;
    end else begin
      time_copy <= time_d;
      copy_valid <= 1'b1;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint unsigned cycle;

  task automatic fail(string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $finish;
  endtask

  task automatic expect_value(string what, longint unsigned actual, longint unsigned expected);
    if (actual != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model, one step per cycle
  // ---------------------------------------------------------------------------

  // The model follows the rules of the specification: a pulse that is high
  // at the port from cycle e for SYNC_WIDTH cycles is accepted in the cycle
  // after its last required sample, and the load it causes shows in cycle
  // e + SYNC_WIDTH + 1. A register request is performed in the cycle after
  // the request and answered in the cycle after that.
  longint unsigned m_now;
  int unsigned m_epoch;
  bit m_load;
  longint unsigned m_history[longint unsigned];
  bit m_sample[longint unsigned];
  int unsigned m_run;
  int unsigned m_run_before;
  bit m_arm;
  bit m_realign;
  bit m_aligned;
  bit m_alarm;
  longint unsigned m_expected;
  int unsigned m_period;
  int unsigned m_width;
  longint unsigned m_load_value;
  int unsigned m_glitch;
  int unsigned m_alarms;
  int unsigned m_missing;
  int unsigned m_syncs;
  error_event_t m_error;
  bit m_irq;
  reg_req_t m_req;
  reg_rsp_t m_rsp;
  int unsigned m_time_hi;
  longint unsigned m_next;
  int unsigned m_prev_width;
  int unsigned m_prev_period;
  longint unsigned m_prev_load_value;

  // Loads counted across resets
  int unsigned total_align;
  int unsigned total_realign;
  int unsigned total_load_now;
  int unsigned total_load_now_sync;
  int unsigned total_load_now_missing;

  function automatic int unsigned count_up(int unsigned value, bit clear, bit increment);
    if (clear) return 0;
    if (increment && value != 32'hffff_ffff) return value + 1;
    return value;
  endfunction

  function automatic void model_reset();
    m_now = 0;
    m_epoch = 0;
    m_load = 0;
    m_history.delete();
    m_sample.delete();
    m_run = 0;
    m_run_before = 0;
    m_arm = 0;
    m_realign = 0;
    m_aligned = 0;
    m_alarm = 0;
    m_expected = 0;
    m_period = 0;
    m_width = 4;
    m_load_value = 0;
    m_glitch = 0;
    m_alarms = 0;
    m_missing = 0;
    m_syncs = 0;
    m_error = '0;
    m_irq = 0;
    m_req = '0;
    m_rsp = '0;
    m_time_hi = 0;
    m_prev_width = 4;
    m_prev_period = 0;
    m_prev_load_value = 0;
  endfunction

  // Compute the next state from the state of this cycle and the inputs. The
  // load values and the missing limit follow a register write one cycle
  // later than the rest, so they use the values of the previous cycle. For
  // LOAD_VALUE and SYNC_PERIOD that is how the timebase behaves, while the
  // specification takes one value of each register per cycle. The run with
  // +write_cycle checks the specification's values in those cycles.
  function automatic void model_step(bit sync_sample, reg_req_t request);
    int unsigned width = m_width == 0 ? 1 : m_width;
    int unsigned prev_width = m_prev_width == 0 ? 1 : m_prev_width;
    bit accept;
    bit glitch;
    bit align;
    bit check;
    bit alarm;
    bit realign;
    bit missing;
    bit load_now;
    longint unsigned edge_time;
    logic [11:0] offset = m_req.addr[11:0];
    bit write = m_req.valid && m_req.write;
    bit read = m_req.valid && !m_req.write;
    reg_rsp_t response;
    longint unsigned next_now;

    m_history[cycle] = m_now;

    // Sample seen last cycle completes or breaks a pulse
    accept = m_run == width && m_run_before == width - 1;
    glitch = m_run == 0 && m_run_before != 0 && m_run_before < width;
    edge_time = m_history.exists(cycle - width) ? m_history[cycle - width] : 0;
    align = accept && m_arm;
    check = accept && !m_arm && m_aligned && m_period != 0;
    alarm = check && edge_time != m_expected;
    realign = alarm && m_realign;
    missing = m_aligned && m_period != 0 && !accept &&
        m_now > m_expected + (m_prev_period >> 1);
    load_now = write && offset == Ctrl && m_req.wdata[0];

    // Answer the request registered last cycle
    response = '0;
    if (m_req.valid) last_offset = offset;
    if (m_req.valid) begin
      response.ack = 1;
      response.resp = RESP_OKAY;
      case (offset)
        TimeLo: response.rdata = m_now[31:0];
        TimeHi: response.rdata = m_time_hi;
        LoadLo: response.rdata = m_load_value[31:0];
        LoadHi: response.rdata = m_load_value[63:32];
        Ctrl: response.rdata = {29'b0, m_realign, m_arm, 1'b0};
        SyncWidth: response.rdata = m_width;
        SyncPeriod: response.rdata = m_period;
        Status: response.rdata = {29'b0, m_arm, m_alarm, m_aligned};
        Epoch: response.rdata = m_epoch;
        GlitchCount: response.rdata = m_glitch;
        AlarmCount: response.rdata = m_alarms;
        MissingCount: response.rdata = m_missing;
        SyncCount: response.rdata = m_syncs;
        ExpectedLo: response.rdata = m_expected[31:0];
        ExpectedHi: response.rdata = m_expected[63:32];
        default: response.resp = RESP_DECERR;
      endcase
      if (!read) response.rdata = 0;
      if (read && offset == TimeLo) m_time_hi = m_now[63:32];
    end

    // Timestamp of the next cycle
    if (load_now) next_now = m_load_value;
    else if (align) next_now = m_prev_load_value + prev_width + 1;
    else if (realign) next_now = m_expected + prev_width + 1;
    else next_now = m_now + 1;
    m_next = next_now;

    // Error record and interrupt
    m_error = '0;
    if (alarm) begin
      m_error.valid = 1;
      m_error.source = '{unit: SRC_TIMEBASE, index: '0};
      m_error.cause = ERR_SYNC_ALARM;
      m_error.detail = edge_time[ERROR_DETAIL_W-1:0];
    end else if (missing) begin
      m_error.valid = 1;
      m_error.source = '{unit: SRC_TIMEBASE, index: '0};
      m_error.cause = ERR_SYNC_MISSING;
      m_error.detail = m_expected[ERROR_DETAIL_W-1:0];
    end
    m_irq = alarm || missing;

    // Expected edge
    if (align) m_expected = m_load_value + m_period;
    else if (check || missing) m_expected = m_expected + m_period;

    // Counters and status
    m_glitch = count_up(m_glitch, write && offset == GlitchCount, glitch);
    m_alarms = count_up(m_alarms, write && offset == AlarmCount, alarm);
    m_missing = count_up(m_missing, write && offset == MissingCount, missing);
    m_syncs = count_up(m_syncs, write && offset == SyncCount, accept);
    if (align) begin
      m_aligned = 1;
      m_arm = 0;
    end
    m_prev_width = m_width;
    m_prev_period = m_period;
    m_prev_load_value = m_load_value;
    if (write) begin
      case (offset)
        LoadLo: m_load_value[31:0] = m_req.wdata;
        LoadHi: m_load_value[63:32] = m_req.wdata;
        Ctrl: begin
          m_arm = m_req.wdata[1];
          m_realign = m_req.wdata[2];
        end
        SyncWidth: m_width = m_req.wdata[7:0];
        SyncPeriod: m_period = m_req.wdata;
        Status: if (m_req.wdata[1]) m_alarm = 0;
        default: ;
      endcase
    end
    if (alarm) m_alarm = 1;

    // Count the loads
    if (align) total_align++;
    if (realign) total_realign++;
    if (load_now) total_load_now++;
    if (load_now && (align || realign)) total_load_now_sync++;
    if (load_now && missing) total_load_now_missing++;

    // Advance
    m_load = load_now || align || realign;
    if (m_load) m_epoch = (m_epoch + 1) % 4;
    m_now = next_now;
    m_rsp = response;
    m_req = request;
    m_run_before = m_run;
    m_run = sync_sample ? (m_run == 255 ? 255 : m_run + 1) : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------

  reg_req_t next_req;
  bit next_sync;
  logic [11:0] last_offset;

  // One process performs every cycle's checks and model step, which advance
  // only hands over to. Verilator inlines each call of a task, so a body
  // called from many places here made the bench take minutes to verilate.
  event step_start;
  event step_done;

  initial begin
    forever begin
      @(step_start);
      #1;
      if (rst_n) begin
        expect_value("timestamp", time_info.now, m_now);
        expect_value("epoch", time_info.epoch, m_epoch);
        expect_value("load flag", time_info.load, m_load);
        if (copy_valid && time_copy !== time_info) begin
          fail($sformatf("copy of the next value %p, expected %p", time_copy, time_info));
        end
        if (error !== m_error) fail($sformatf("error %p, expected %p", error, m_error));
        expect_value("interrupt", irq, m_irq);
        if (rsp !== m_rsp) begin
          fail($sformatf("response %p at offset 0x%0h, expected %p", rsp, last_offset, m_rsp));
        end
        model_step(next_sync, next_req);
        expect_value("next timestamp", time_next, m_next[31:0]);
      end
      @(posedge clk);
      #1;
      cycle++;
      if (cycle > WatchdogCycles) begin
        fail("watchdog expired");
        $finish;
      end
      req = '0;
      next_req = '0;
      ->step_done;
    end
  end

  task automatic advance();
    ->step_start;
    @(step_done);
  endtask

  task automatic set_sync(bit value);
    sync = value;
    next_sync = value;
  endtask

  task automatic run(int cycles);
    repeat (cycles) advance();
  endtask

  task automatic access(bit write, logic [11:0] offset, logic [31:0] wdata,
                        output logic [31:0] rdata, output bus_resp_e resp);
    req.valid = 1'b1;
    req.write = write;
    req.addr = WIN_TIMEBASE | REG_ADDR_W'(offset);
    req.wdata = wdata;
    next_req = req;
    advance();
    while (!rsp.ack) advance();
    rdata = rsp.rdata;
    resp = rsp.resp;
  endtask

  task automatic write_reg(logic [11:0] offset, logic [31:0] wdata);
    logic [31:0] rdata;
    bus_resp_e resp;
    access(1'b1, offset, wdata, rdata, resp);
    expect_value($sformatf("write response at 0x%0h", offset), resp, RESP_OKAY);
  endtask

  task automatic read_reg(logic [11:0] offset, output logic [31:0] rdata);
    bus_resp_e resp;
    access(1'b0, offset, '0, rdata, resp);
    expect_value($sformatf("read response at 0x%0h", offset), resp, RESP_OKAY);
  endtask

  task automatic expect_reg(logic [11:0] offset, logic [31:0] expected);
    logic [31:0] rdata;
    read_reg(offset, rdata);
    expect_value($sformatf("register 0x%0h", offset), rdata, expected);
  endtask

  // Drive a pulse that is high at the port from the next cycle for a width
  task automatic pulse(int width, output longint unsigned edge_time);
    edge_time = m_now;
    set_sync(1'b1);
    run(width);
    set_sync(1'b0);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    set_sync(1'b0);
    req = '0;
    next_req = '0;
    model_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_registers();
    logic [31:0] rdata;
    bus_resp_e resp;
    $display("test registers and decode");
    expect_reg(SyncWidth, 4);
    write_reg(LoadLo, 32'h1234_5678);
    write_reg(LoadHi, 32'h9abc_def0);
    expect_reg(LoadLo, 32'h1234_5678);
    expect_reg(LoadHi, 32'h9abc_def0);
    access(1'b0, 12'h03c, '0, rdata, resp);
    expect_value("response at an unmapped offset", resp, RESP_DECERR);
    access(1'b1, 12'h800, 32'h1, rdata, resp);
    expect_value("response to a write at an unmapped offset", resp, RESP_DECERR);
  endtask

  task automatic test_load_now();
    longint unsigned value = 64'h0000_0001_0000_0000 - 12;
    longint unsigned write_cycle;
    logic [31:0] low;
    logic [31:0] high;
    $display("test LOAD_NOW and a consistent 64-bit read");
    write_reg(LoadLo, value[31:0]);
    write_reg(LoadHi, value[63:32]);
    req.valid = 1'b1;
    req.write = 1'b1;
    req.addr = WIN_TIMEBASE | REG_ADDR_W'(Ctrl);
    req.wdata = 32'h1;
    next_req = req;
    write_cycle = cycle;
    advance();
    advance();
    // The request was performed in the cycle after it, this cycle shows the value
    expect_value("timestamp after LOAD_NOW", time_info.now, value);
    expect_value("load flag after LOAD_NOW", time_info.load, 1);
    run(2);
    // Read across the carry into the high word: TIME_HI holds the read of TIME_LO
    read_reg(TimeLo, low);
    run(12);
    read_reg(TimeHi, high);
    expect_value("held TIME_HI", high, 0);
    expect_value("TIME_LO near the carry", low >= 32'hffff_fff0, 1);
    expect_reg(Epoch, 1);
  endtask

  task automatic test_deglitch();
    longint unsigned edge_time;
    $display("test deglitch width and glitch count");
    write_reg(SyncWidth, 4);
    for (int width = 1; width <= 3; width++) begin
      pulse(width, edge_time);
      run(5);
    end
    pulse(4, edge_time);
    run(5);
    pulse(9, edge_time);
    run(5);
    expect_reg(GlitchCount, 3);
    expect_reg(SyncCount, 2);
    expect_reg(Epoch, 1);
    write_reg(GlitchCount, 0);
    expect_reg(GlitchCount, 0);
  endtask

  // TS(e) reads LOAD_VALUE and the load shows in e + width + 1
  task automatic test_alignment(int width);
    longint unsigned edge_time;
    longint unsigned edge_cycle;
    longint unsigned value = 64'd50000 + width;
    int unsigned epoch_before = m_epoch;
    $display("test alignment with width %0d", width);
    write_reg(SyncWidth, width);
    write_reg(SyncPeriod, 0);
    write_reg(LoadLo, value[31:0]);
    write_reg(LoadHi, value[63:32]);
    write_reg(Ctrl, 32'h2);
    expect_reg(Status, {29'b0, 1'b1, 1'b0, m_aligned});
    run(3);
    edge_cycle = cycle;
    pulse(width, edge_time);
    while (cycle < edge_cycle + width + 1) advance();
    #1;
    expect_value("timestamp in cycle e + width + 1", time_info.now, value + width + 1);
    expect_value("load flag at alignment", time_info.load, 1);
    expect_value("epoch after alignment", time_info.epoch, (epoch_before + 1) % 4);
    run(2);
    expect_reg(Status, 32'h1);
  endtask

  task automatic test_period_and_alarm();
    longint unsigned edge_time;
    longint unsigned expected;
    logic [31:0] low;
    int unsigned period = 200;
    $display("test expected period, alarm with and without realign, missing sync");
    write_reg(SyncWidth, 3);
    write_reg(SyncPeriod, period);
    write_reg(LoadLo, 32'd1000);
    write_reg(LoadHi, 32'd0);
    write_reg(Ctrl, 32'h2);
    pulse(3, edge_time);
    run(5);
    expect_reg(ExpectedLo, 1000 + period);
    write_reg(MissingCount, 0);

    // On time: no alarm
    while (m_now != 1000 + period) advance();
    pulse(3, edge_time);
    run(5);
    expect_reg(AlarmCount, 0);
    expect_reg(ExpectedLo, 1000 + 2 * period);

    // Three cycles late without realign: alarm, no load
    expected = 1000 + 2 * period;
    while (m_now != expected + 3) advance();
    pulse(3, edge_time);
    run(5);
    expect_reg(AlarmCount, 1);
    expect_reg(Status, 32'h3);
    write_reg(Status, 32'h2);
    expect_reg(Status, 32'h1);
    expect_reg(ExpectedLo, expected + period);

    // Two cycles early with realign: the edge reads as E, so cycle e + 4 shows E + 4
    expected = expected + period;
    write_reg(Ctrl, 32'h4);
    while (m_now != expected - 2) advance();
    pulse(3, edge_time);
    advance();
    expect_value("timestamp after a realign", time_info.now, expected + 4);
    expect_value("load flag after a realign", time_info.load, 1);
    run(5);
    expect_reg(AlarmCount, 2);
    expect_reg(ExpectedLo, expected + period);

    // No pulse: missing once E + period/2 has passed
    expected = expected + period;
    while (m_now <= expected + period / 2 + 2) advance();
    expect_reg(MissingCount, 1);
    expect_reg(ExpectedLo, expected + period);
    write_reg(Ctrl, 32'h0);

    // Period zero: pulses are counted only
    write_reg(SyncPeriod, 0);
    write_reg(AlarmCount, 0);
    write_reg(SyncCount, 0);
    pulse(3, edge_time);
    run(20);
    pulse(3, edge_time);
    run(5);
    expect_reg(SyncCount, 2);
    expect_reg(AlarmCount, 0);
    read_reg(ExpectedHi, low);
  endtask

  // A wider SYNC_WIDTH written in the alignment cycle accepts the same pulse
  // again one cycle later, which is checked against the new E and realigns.
  // That load was prepared a cycle ahead, so it uses the old width.
  task automatic test_width_change_at_alignment();
    int unsigned width = 3;
    int unsigned period = 300;
    longint unsigned value = 64'd900000;
    longint unsigned edge_cycle;
    int unsigned syncs_before;
    int unsigned alarms_before;
    int unsigned epoch_before;
    $display("test SYNC_WIDTH widened in the alignment cycle with REALIGN set");
    write_reg(SyncWidth, width);
    write_reg(SyncPeriod, period);
    write_reg(LoadLo, value[31:0]);
    write_reg(LoadHi, value[63:32]);
    write_reg(Ctrl, 32'h6);
    run(3);
    syncs_before = m_syncs;
    alarms_before = m_alarms;
    epoch_before = m_epoch;

    // Hold the pulse one cycle past its width and time the write into the alignment cycle
    edge_cycle = cycle;
    set_sync(1'b1);
    for (int i = 0; i <= width; i++) begin
      if (i == width - 1) begin
        req.valid = 1'b1;
        req.write = 1'b1;
        req.addr = WIN_TIMEBASE | REG_ADDR_W'(SyncWidth);
        req.wdata = width + 1;
        next_req = req;
      end
      advance();
    end
    set_sync(1'b0);

    // Alignment shows in e + width + 1, the realignment one cycle later
    expect_value("cycle of the alignment", cycle, edge_cycle + width + 1);
    expect_value("timestamp at alignment", time_info.now, value + width + 1);
    expect_value("load flag at alignment", time_info.load, 1);
    advance();
    expect_value("timestamp after the second acceptance", time_info.now,
                 value + period + width + 1);
    expect_value("load flag after the second acceptance", time_info.load, 1);
    expect_value("epoch after two loads", time_info.epoch, (epoch_before + 2) % 4);
    run(5);
    expect_reg(SyncCount, syncs_before + 2);
    expect_reg(AlarmCount, alarms_before + 1);
    expect_reg(ExpectedLo, value + 2 * period);
    write_reg(Ctrl, 32'h0);
    write_reg(SyncPeriod, 0);
    write_reg(Status, 32'h2);
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests at the load boundaries
  // ---------------------------------------------------------------------------

  // Request timings below count from the edge cycle e of a pulse. A request
  // issued in cycle r is performed in r + 1, so one issued in e + width - 1
  // meets the accept cycle e + width.

  function automatic logic [31:0] ctrl_word(bit load_now, bit arm, bit realign);
    return {29'b0, realign, arm, load_now};
  endfunction

  function automatic int active_width(int width);
    return width == 0 ? 1 : width;
  endfunction

  // Issue a request in this cycle without waiting for its answer
  task automatic issue(bit write, logic [11:0] offset, logic [31:0] wdata);
    if (req.valid || m_req.valid) fail("request issued while another is in progress");
    req.valid = 1'b1;
    req.write = write;
    req.addr = WIN_TIMEBASE | REG_ADDR_W'(offset);
    req.wdata = wdata;
    next_req = req;
  endtask

  // Drive sync_i high in cycles 0 to high - 1 and issue one request at request_at
  task automatic drive_pulse(int high, int first, int last, int request_at, bit write,
                             logic [11:0] offset, logic [31:0] wdata);
    for (int t = first; t <= last; t++) begin
      set_sync(t >= 0 && t < high);
      if (t == request_at) issue(write, offset, wdata);
      advance();
    end
    set_sync(1'b0);
  endtask

  // Wait for the timestamp base + offset, with offset signed
  task automatic wait_time(longint unsigned base, int offset);
    longint unsigned value = base + longint'(offset);
    if (m_now > value || value - m_now > 100000) begin
      fail($sformatf("cannot wait from timestamp %0d to %0d", m_now, value));
      return;
    end
    while (m_now != value) advance();
  endtask

  task automatic read_all();
    logic [31:0] rdata;
    for (int offset = 0; offset <= 'h38; offset += 4) read_reg(12'(offset), rdata);
  endtask

  task automatic start_case(int width, int period, longint unsigned value, bit arm, bit realign);
    apply_reset();
    write_reg(SyncWidth, width);
    write_reg(SyncPeriod, period);
    write_reg(LoadLo, value[31:0]);
    write_reg(LoadHi, value[63:32]);
    write_reg(Ctrl, ctrl_word(1'b0, arm, realign));
    run(2);
  endtask

  task automatic align_case(int width, int period, longint unsigned value, bit realign);
    longint unsigned edge_time;
    start_case(width, period, value, 1'b1, realign);
    pulse(active_width(width), edge_time);
    run(3);
    if (!m_aligned) fail("alignment of the set-up missing");
  endtask

  task automatic test_load_now_at_sync_load();
    int unsigned meetings;
    longint unsigned value = 64'h0000_0031_7000_0000;
    $display("test LOAD_NOW around an alignment and a realignment");
    for (int width = 1; width <= 3; width += 2) begin
      for (int realign = 0; realign <= 1; realign++) begin
        for (int keep = 0; keep <= 1; keep++) begin
          for (int offset = -2; offset <= 2; offset++) begin
            // Realignment of an edge three cycles late, or the first alignment
            if (realign) begin
              align_case(width, 60, value, 1'b1);
              write_reg(LoadLo, value[31:0] + 32'h100);
              wait_time(m_expected, 3 - 4);
            end else begin
              start_case(width, 60, value, 1'b1, 1'b0);
            end
            meetings = total_load_now_sync;
            drive_pulse(width, -4, width + 5, width - 1 + offset, 1'b1, Ctrl,
                        realign ? ctrl_word(1'b1, 1'b0, keep) : ctrl_word(1'b1, keep, 1'b0));
            if (offset == 0 && total_load_now_sync != meetings + 1) begin
              fail($sformatf("LOAD_NOW did not meet the sync load (width %0d, realign %0d)",
                             width, realign));
            end
            run(3);
            read_all();
          end
        end
      end
    end
  endtask

  // Control writes and reads in the cycles around an accept
  task automatic test_ctrl_at_accept();
    longint unsigned value = 64'h0000_0000_4000_0000;
    $display("test CTRL writes and reads around an accept");
    for (int width = 1; width <= 3; width += 2) begin
      for (int kind = 0; kind < 8; kind++) begin
        for (int offset = -3; offset <= 2; offset++) begin
          bit write = 1'b1;
          logic [11:0] target = Ctrl;
          logic [31:0] wdata;
          int edge_offset = 2;
          case (kind)
            // SYNC_ARM set, then cleared, before the first alignment
            0: begin
              start_case(width, 60, value, 1'b0, 1'b0);
              wdata = ctrl_word(1'b0, 1'b1, 1'b0);
            end
            1: begin
              start_case(width, 60, value, 1'b1, 1'b0);
              wdata = ctrl_word(1'b0, 1'b0, 1'b0);
            end
            // REALIGN set, then cleared, for a late edge
            2: begin
              align_case(width, 60, value, 1'b0);
              wdata = ctrl_word(1'b0, 1'b0, 1'b1);
            end
            3: begin
              align_case(width, 60, value, 1'b1);
              wdata = ctrl_word(1'b0, 1'b0, 1'b0);
            end
            // SYNC_ARM set, then cleared, while aligned, which selects between the two load values
            4: begin
              align_case(width, 60, value, 1'b1);
              write_reg(LoadLo, value[31:0] + 32'h5000);
              wdata = ctrl_word(1'b0, 1'b1, 1'b1);
              edge_offset = -2;
            end
            5: begin
              align_case(width, 60, value, 1'b1);
              write_reg(LoadLo, value[31:0] + 32'h5000);
              write_reg(Ctrl, ctrl_word(1'b0, 1'b1, 1'b1));
              wdata = ctrl_word(1'b0, 1'b0, 1'b1);
              edge_offset = -2;
            end
            // Status and expected edge read across an alignment
            6: begin
              start_case(width, 60, value, 1'b1, 1'b0);
              write = 1'b0;
              target = Status;
              wdata = '0;
            end
            default: begin
              align_case(width, 60, value, 1'b1);
              write = 1'b0;
              target = ExpectedLo;
              wdata = '0;
            end
          endcase
          if (m_aligned) wait_time(m_expected, edge_offset - 5);
          drive_pulse(width, -5, width + 5, width - 1 + offset, write, target, wdata);
          run(3);
          read_all();
        end
      end
    end
  endtask

  task automatic test_period_at_accept();
    longint unsigned value = 64'h0000_0007_0000_0100;
    $display("test SYNC_PERIOD writes around an accept");
    for (int width = 1; width <= 3; width += 2) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int offset = -3; offset <= 2; offset++) begin
          logic [31:0] period = 90;
          int edge_offset = 2;
          case (kind)
            // New period at the alignment, which sets E
            0: start_case(width, 60, value, 1'b1, 1'b0);
            // Check disabled at a late edge with REALIGN set
            1: begin
              align_case(width, 60, value, 1'b1);
              period = 0;
            end
            // New period at an edge on time
            2: begin
              align_case(width, 60, value, 1'b1);
              edge_offset = 0;
            end
            default: align_case(width, 60, value, 1'b0);
          endcase
          if (m_aligned) wait_time(m_expected, edge_offset - 5);
          drive_pulse(width, -5, width + 5, width - 1 + offset, 1'b1, SyncPeriod, period);
          run(3);
          read_all();
        end
      end
    end
  endtask

  // SYNC_WIDTH is written only where sync_i is low in the request cycle and the next
  task automatic test_width_at_accept();
    int old_widths[6] = '{1, 2, 3, 1, 2, 4};
    int new_widths[6] = '{2, 1, 1, 3, 3, 2};
    longint unsigned value = 64'h0000_0000_0123_0000;
    $display("test SYNC_WIDTH writes while sync_i is low around an accept");
    foreach (old_widths[i]) begin
      for (int aligned = 0; aligned <= 1; aligned++) begin
        for (int choice = 0; choice <= 1; choice++) begin
          automatic int high = choice ? new_widths[i] : old_widths[i];
          for (int request_at = -4; request_at <= high + 3; request_at++) begin
            if (request_at >= -1 && request_at < high) continue;
            if (aligned) begin
              align_case(old_widths[i], 60, value, 1'b1);
              wait_time(m_expected, 2 - 6);
            end else begin
              start_case(old_widths[i], 60, value, 1'b1, 1'b0);
            end
            drive_pulse(high, -6, high + 6, request_at, 1'b1, SyncWidth, new_widths[i]);
            run(2);
            read_all();
          end
        end
      end
    end
  endtask

  task automatic test_width_extremes();
    int widths[4] = '{0, 1, 2, 255};
    longint unsigned value = 64'h0000_0002_ffff_ff00;
    longint unsigned edge_time;
    $display("test widths 0, 1, 2 and 255 with glitches, long pulses and realigns");
    foreach (widths[i]) begin
      automatic int width = active_width(widths[i]);
      start_case(widths[i], 2 * width + 320, value, 1'b1, 1'b1);
      expect_reg(SyncWidth, widths[i]);

      // Glitch one cycle short, then the alignment
      if (width > 1) begin
        pulse(width - 1, edge_time);
        run(3);
      end
      pulse(width, edge_time);
      run(3);
      if (!m_aligned) fail($sformatf("no alignment at width %0d", widths[i]));

      // One late pulse held far past its width
      wait_time(m_expected, 1);
      pulse(width + 300, edge_time);
      run(3);

      // Edges one early, on time and one late
      for (int d = -1; d <= 1; d++) begin
        wait_time(m_expected, d);
        pulse(width, edge_time);
        run(3);
      end
      read_all();
      if (width > 1) expect_reg(GlitchCount, 1);
      expect_reg(SyncCount, 5);
      expect_reg(AlarmCount, 3);
    end
  endtask

  // Pulses separated by one low cycle, on time and one cycle apart from E
  task automatic test_pulse_trains();
    longint unsigned value = 64'h0000_0000_0000_9000;
    $display("test pulses separated by one low cycle");
    for (int width = 1; width <= 3; width++) begin
      for (int extra = 1; extra <= 2; extra++) begin
        for (int realign = 0; realign <= 1; realign++) begin
          start_case(width, width + extra, value, 1'b1, realign);
          if (width > 1) begin
            set_sync(1'b1);
            run(width - 1);
            set_sync(1'b0);
            run(1);
          end
          repeat (8) begin
            set_sync(1'b1);
            run(width);
            set_sync(1'b0);
            run(1);
          end
          run(3);
          read_all();
        end
      end
    end
  endtask

  task automatic test_edge_near_expected();
    longint unsigned value = 64'h0000_0010_0000_0000;
    longint unsigned edge_time;
    $display("test edges at E - 1, E and E + 1 with REALIGN set and clear");
    for (int width = 1; width <= 4; width++) begin
      if (width == 3) continue;
      for (int realign = 0; realign <= 1; realign++) begin
        for (int d = -1; d <= 1; d++) begin
          align_case(width, 60, value, realign);
          wait_time(m_expected, d);
          pulse(width, edge_time);
          run(3);
          read_all();
        end
      end
    end
  endtask

  // First pulse after ALIGNED with SYNC_PERIOD written just before it. The
  // edge lies 40 cycles after E and a case ends within 200 cycles of E, so a
  // period of 60 has its limit passed when it is written and one over 400
  // never does.
  task automatic test_period_after_alignment(int period);
    longint unsigned value = 64'h0000_0000_0200_0000;
    int width = 2;
    bit limit_ahead = period > 400;
    $display("test SYNC_PERIOD %0d written just before the first pulse after ALIGNED", period);
    for (int realign = 0; realign <= 1; realign++) begin
      for (int offset = -6; offset <= 2; offset++) begin
        int unsigned missing_before;
        align_case(width, 0, value, realign);
        missing_before = m_missing;
        wait_time(value, 40 - 8);
        drive_pulse(width, -8, width + 5, width - 1 + offset, 1'b1, SyncPeriod, period);
        run(3);
        read_all();
        if (limit_ahead) begin
          expect_value($sformatf("missing syncs, period written at offset %0d", offset),
                       m_missing, missing_before);
        end
      end
    end
  endtask

  // LOAD_NOW around the first cycle past E + SYNC_PERIOD/2
  task automatic test_missing_at_load_now();
    longint unsigned value = 64'h0000_0000_0300_0000;
    longint unsigned expected;
    longint unsigned targets[4];
    $display("test LOAD_NOW in the cycles around a missing sync");
    for (int which = 0; which < 4; which++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        int unsigned meetings;
        align_case(2, 100, value, 1'b0);
        expected = m_expected;
        targets = '{expected + 5000, value - 1000, expected + 50, expected + 51};
        write_reg(LoadLo, targets[which][31:0]);
        write_reg(LoadHi, targets[which][63:32]);
        wait_time(expected, 50 + offset);
        meetings = total_load_now_missing;
        issue(1'b1, Ctrl, ctrl_word(1'b1, 1'b0, 1'b0));
        run(80);
        if (offset == 0 && total_load_now_missing == meetings) begin
          fail("LOAD_NOW did not meet the missing sync");
        end
        read_all();
      end
    end
  endtask

  // TS(e) and E = TS(e) + SYNC_PERIOD come from one LOAD_VALUE. Offset -1
  // puts the write in force from the accept cycle on.
  task automatic test_load_value_at_alignment(int low_offset, int high_offset);
    longint unsigned value = 64'h0000_0004_0000_0000;
    longint unsigned shown;
    logic [31:0] low;
    logic [31:0] high;
    int unsigned period = 400;
    $display("test LOAD_VALUE writes around an alignment at offsets %0d to %0d", low_offset,
             high_offset);
    for (int width = 1; width <= 3; width += 2) begin
      for (int word = 0; word <= 1; word++) begin
        for (int offset = low_offset; offset <= high_offset; offset++) begin
          start_case(width, period, value, 1'b1, 1'b0);
          for (int t = -5; t <= width + 4; t++) begin
            set_sync(t >= 0 && t < width);
            if (t == width - 1 + offset) issue(1'b1, word ? LoadHi : LoadLo, 32'h55);
            if (t == width + 1) shown = time_info.now;
            advance();
          end
          set_sync(1'b0);
          run(3);
          read_reg(ExpectedLo, low);
          read_reg(ExpectedHi, high);
          expect_value($sformatf("E after the alignment, write at offset %0d", offset),
                       {high, low}, shown - width - 1 + period);
          read_all();
        end
      end
    end
  endtask

  // A missing sync in the cycles before an accept moves E under the pending load
  task automatic test_missing_before_accept();
    longint unsigned value = 64'h0000_0000_0400_0000;
    longint unsigned edge_time;
    int unsigned period = 40;
    $display("test missing syncs in the cycles before an accept");
    for (int width = 1; width <= 3; width++) begin
      for (int realign = 0; realign <= 1; realign++) begin
        for (int d = -3; d <= 2; d++) begin
          align_case(width, period, value, realign);
          wait_time(m_expected, period / 2 + 2 - width + d);
          pulse(width, edge_time);
          run(3);
          read_all();
        end
      end
    end
  endtask

  // Assert rst_ni in this cycle, hold it for two edges and release it
  task automatic reset_now(bit keep_sync);
    rst_n = 1'b0;
    req = '0;
    next_req = '0;
    set_sync(keep_sync);
    model_reset();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic test_reset_at_decided_load();
    longint unsigned value = 64'h0000_0000_0500_0000;
    logic [31:0] rdata;
    $display("test reset in the cycle of a decided load and the cycle before");
    for (int kind = 0; kind < 3; kind++) begin
      for (int at = -1; at <= 1; at++) begin
        for (int first = 0; first < 3; first++) begin
          int width = 2;
          int reset_at;
          bit keep_sync = (at + first) % 2 == 0;
          if (kind == 0) begin
            start_case(width, 60, value, 1'b0, 1'b0);
            run(3);
          end else if (kind == 1) begin
            start_case(width, 60, value, 1'b1, 1'b0);
          end else begin
            align_case(width, 60, value, 1'b1);
            wait_time(m_expected, 3 - 4);
          end

          // Run up to the reset cycle: LOAD_NOW decided in t = 1, sync load in e + width
          reset_at = (kind == 0 ? 1 : width) + at;
          for (int t = -4; t < reset_at; t++) begin
            if (kind == 0 && t == 0) issue(1'b1, Ctrl, ctrl_word(1'b1, 1'b0, 1'b0));
            set_sync(kind != 0 && t >= 0);
            advance();
          end
          reset_now(kind != 0 && keep_sync);

          // Access in the first cycle after reset
          case (first)
            0: read_reg(TimeLo, rdata);
            1: read_reg(Status, rdata);
            default: write_reg(Ctrl, ctrl_word(1'b1, 1'b1, 1'b0));
          endcase
          set_sync(1'b0);
          run(6);
          read_all();
        end
      end
    end
  endtask

  task automatic test_random(int cycles);
    int unsigned align_start = total_align;
    int unsigned realign_start = total_realign;
    int unsigned load_now_start = total_load_now;
    int unsigned meet_start = total_load_now_sync;
    int unsigned counts[4];
    $display("test random pulses and register traffic for %0d cycles", cycles);
    write_reg(SyncPeriod, 60);
    write_reg(SyncWidth, 2);
    write_reg(Ctrl, 32'h6);
    for (int c = 0; c < cycles; c++) begin
      if (c % 20000 == 0) begin
        $display("  cycle %0d: %0d syncs, %0d glitches, %0d alarms, %0d missing", c, m_syncs,
                 m_glitch, m_alarms, m_missing);
      end
      if ($urandom_range(99) < 8) set_sync(!sync);

      // Aim a request at the cycle before an accept, the accept cycle or the one after
      if (!req.valid && !m_req.valid && !m_rsp.ack && sync &&
          m_run + 2 >= active_width(m_width) && m_run <= active_width(m_width) &&
          $urandom_range(99) < 30) begin
        case ($urandom_range(9))
          0, 1, 2, 3, 4: issue(1'b1, Ctrl, {29'b0, 2'($urandom_range(3)), 1'b1});
          5, 6: issue(1'b1, Ctrl, {29'b0, 2'($urandom_range(3)), 1'b0});
          7: issue(1'b1, SyncPeriod, 32'($urandom_range(300)));
          8: issue(1'b1, LoadLo, $urandom());
          default: issue(1'b0, 12'({$urandom_range(14), 2'b00}), '0);
        endcase
      end

      if (!req.valid && !m_req.valid && !m_rsp.ack && $urandom_range(99) < 5) begin
        req.valid = 1'b1;
        req.write = $urandom_range(99) < 30;
        req.addr = WIN_TIMEBASE | REG_ADDR_W'({$urandom_range(15), 2'b00});
        req.wdata = $urandom_range(99) < 50 ? 32'($urandom_range(7)) : $urandom();
        if (req.write && req.addr[11:0] == SyncPeriod) req.wdata = 32'($urandom_range(300));
        if (req.write && req.addr[11:0] == SyncWidth) req.wdata = 32'($urandom_range(5));
        next_req = req;
      end
      if ($urandom_range(29999) < 2) begin
        $display("  reset at cycle %0d", c);
        apply_reset();
      end
      advance();
    end

    // Every kind of load must have been reached
    counts = '{total_align - align_start, total_realign - realign_start,
               total_load_now - load_now_start, total_load_now_sync - meet_start};
    $display("  %0d alignments, %0d realignments, %0d LOAD_NOW, %0d LOAD_NOW with a sync load",
             counts[0], counts[1], counts[2], counts[3]);
    foreach (counts[i]) if (counts[i] == 0) fail("a kind of load was never reached");
  endtask

  task automatic report_result();
    $display("%0d cycles", cycle);
    if (errors == 0) $display("PASS timebase");
    else $display("FAIL timebase with %0d errors", errors);
    $finish;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    total_align = 0;
    total_realign = 0;
    total_load_now = 0;
    total_load_now_sync = 0;
    total_load_now_missing = 0;
    sync = 1'b0;
    next_sync = 1'b0;
    req = '0;
    next_req = '0;
    model_reset();
    $display("timebase test");
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Run only the writes in force in the cycle of a sync decision
    if ($test$plusargs("write_cycle")) begin
      test_load_value_at_alignment(-1, -1);
      test_period_after_alignment(1000);
      report_result();

      // Hold this process, because $finish ends the run only after this time step
      forever @(posedge clk);
    end

    // Access in the first cycle after reset
    test_registers();
    run(10);
    test_load_now();
    test_deglitch();
    test_alignment(4);
    test_alignment(1);
    test_alignment(7);
    test_period_and_alarm();
    test_width_change_at_alignment();
    test_load_now_at_sync_load();
    test_ctrl_at_accept();
    test_period_at_accept();
    test_width_at_accept();
    test_width_extremes();
    test_pulse_trains();
    test_edge_near_expected();
    test_period_after_alignment(60);
    test_missing_at_load_now();
    test_load_value_at_alignment(-3, -2);
    test_load_value_at_alignment(0, 2);
    test_missing_before_accept();
    test_reset_at_decided_load();
    apply_reset();
    test_random(100000);
    $display("reset in mid-traffic and an access in its first cycle");
    set_sync(1'b1);
    run(2);
    apply_reset();
    expect_reg(Status, 0);
    expect_reg(SyncWidth, 4);
    run(10);
    expect_reg(SyncCount, 0);
    report_result();
  end

endmodule
