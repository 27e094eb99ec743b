// Integrator and discriminator unit testbench

module tb_krk_integrator;
  import krk_pkg::*;
  import krk_integrator_model_pkg::*;

  localparam int Channel = 5;
  localparam longint Watchdog = 3_000_000;
  // Keep every sample within the largest mixer output (six full-scale lanes
  // times the peak cosine, over 2^10), because larger samples can overflow the
  // 48-bit accumulators in a long window.
  localparam longint CosinePeak = 256 * 32767;
  localparam int MixLimit = int'(N_LANES * 2 ** (INGRESS_W - 1) * CosinePeak / 2 ** MIX_SHIFT);
  localparam int EdgeLengths[3] = '{WINDOW_MIN, 333, WINDOW_MAX};
  localparam longint HalfRange = 64'd1 << 31;

  // Cycles from a window result to its record in the record path staging,
  // through the discriminator and the router register, and its places
  localparam longint StageTransit = longint'(DISCRIMINATOR_LATENCY) + 1;
  localparam int StageDepth = 10;

  typedef enum int {
    SAMPLES_RANDOM,
    SAMPLES_CONSTANT,
    SAMPLES_EXTREME,
    SAMPLES_TONE
  } sample_mode_e;

  typedef struct {
    longint release_cycle;
    acq_event_t acq;
  } acq_item_t;

  typedef struct {
    bit write;
    int index;
    bit [31:0] data;
  } host_item_t;

  typedef struct {
    longint cycle;
    result_t result;
  } disc_expect_t;

  typedef struct {
    longint cycle;
    window_result_t window;
  } logged_result_t;

  typedef struct {
    int i;
    int q;
    int wi;
    int wq;
    longint step_i;
    longint step_q;
  } fraction_case_t;

  logic clk;
  logic rst_ni;
  time_info_t time_in;
  cplx_sample_t sample_in;
  acq_event_t acq_in;
  logic acq_ready;
  reg_req_t weight_req;
  reg_rsp_t weight_rsp;
  window_result_t window_out;
  error_event_t error_out;
  logic [1:0] context_busy;
  logic [3:0] order_count;
  disc_params_t params;
  result_t result_out;
  krk_integrator_pkg::open_time_t tag_now[SAMPLE_TO_INTEGRATOR];
  bit [1:0] tag_epoch[SAMPLE_TO_INTEGRATOR];
  logic [SAMPLE_TO_INTEGRATOR-1:0] tag_load;
  krk_integrator_pkg::sample_tag_t tag;
  krk_integrator_pkg::sample_tag_t prior_tag;
  record_credit_t credit_in;

  // Delay the timestamp to the sample, as the readout top level does for
  // every channel. Only the load bit is reset, as there.
  always_ff @(posedge clk) begin
    tag_now[0]   <= time_in.now[OPEN_TIME_W-1:0];
    tag_epoch[0] <= time_in.epoch;
    for (int s = 1; s < SAMPLE_TO_INTEGRATOR; s++) begin
      tag_now[s]   <= tag_now[s-1];
      tag_epoch[s] <= tag_epoch[s-1];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) tag_load <= '0;
    else tag_load <= {tag_load[SAMPLE_TO_INTEGRATOR-2:0], time_in.load};
  end

  assign prior_tag.now = tag_now[0];
  assign prior_tag.epoch = tag_epoch[0];
  assign prior_tag.load = tag_load[0];

  assign tag.now = tag_now[SAMPLE_TO_INTEGRATOR-1];
  assign tag.epoch = tag_epoch[SAMPLE_TO_INTEGRATOR-1];
  assign tag.load = tag_load[SAMPLE_TO_INTEGRATOR-1];

  krk_integrator dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .channel_i     (CHANNEL_W'(Channel)),
    .time_i        (time_in),
    .prior_tag_i   (prior_tag),
    .tag_i         (tag),
    .sample_i      (sample_in),
    .acq_i         (acq_in),
    .acq_ready_o   (acq_ready),
    .weight_req_i  (weight_req),
    .weight_rsp_o  (weight_rsp),
    .result_o      (window_out),
    .credit_i      (credit_in),
    .error_o       (error_out),
    .context_busy_o(context_busy),
    .order_count_o (order_count)
  );

  krk_discriminator u_discriminator (
    .clk_i   (clk),
    .rst_ni  (rst_ni),
    .load_i  (time_in.load),
    .params_i(params),
    .window_i(window_out),
    .result_o(result_out)
  );

  integrator_model model;
  longint cycle;
  int failures;
  int checks;
  string failed_checks[$];

  // Stimulus state, changed by the scenarios between clock edges
  bit [63:0] now_value;
  bit [1:0] epoch_value;
  bit load_request;
  bit [63:0] load_value;
  sample_mode_e sample_mode;
  int constant_i;
  int constant_q;
  int invalid_per_mille;
  int taint_per_mille;
  int tone_step;
  acq_item_t acq_queue[$];
  host_item_t host_queue[$];
  bit host_busy;
  host_item_t host_current;
  longint host_done;
  bit [SERIAL_W-1:0] next_serial;
  logged_result_t result_log[$];
  error_event_t error_log[$];
  disc_expect_t disc_expect[$];
  int busy_seen[4];
  int flag_seen[FLAGS_W];
  int state_seen[4];
  int full_cycles;
  int windows_seen;
  int word_waits;

  // Stand-in for the channel's staging in the record path. It takes the
  // head record once every stage_period cycles, as the round-robin pick does
  // when all sixteen channels wait, and returns a credit in the next cycle.
  int stage_period;
  longint stage_arrival[$];
  int stage_count;
  int stage_peak;
  int stage_overflows;
  int credit_next;
  bit check_latency;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      if (failed_checks.size() < 20) failed_checks.push_back(text);
      $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial forever begin
    @(posedge clk);
    if (cycle > Watchdog) begin
      $display("FAIL watchdog: no end after %0d cycles", cycle);
      $finish;
    end
  end

  // Compare the cycle that ends now with the model, then drive the next one
  initial forever begin : cycle_loop
    bit in_reset;
    bit sums_match;
    window_model expected;
    @(posedge clk);
    in_reset = !rst_ni;
    model.begin_cycle(cycle, time_in, in_reset, acq_in.valid === 1'b1, int'(credit_in));

    check(acq_ready === model.exp_ready, $sformatf("acq_ready %0b, expected %0b", acq_ready,
                                                   model.exp_ready));
    check(context_busy === model.exp_busy, $sformatf("context busy %b, expected %b",
                                                     context_busy, model.exp_busy));
    check(int'(order_count) == model.exp_count, $sformatf("acquires held %0d, expected %0d",
                                                          order_count, model.exp_count));
    check(error_out.valid === model.exp_error_valid, "error event valid");
    if (error_out.valid && model.exp_error_valid) begin
      check(error_out == model.exp_error, $sformatf("error event %h, expected %h", error_out,
                                                    model.exp_error));
      error_log.push_back(error_out);
    end
    busy_seen[context_busy]++;
    if (int'(order_count) == ACQ_ORDER_DEPTH) full_cycles++;

    check(window_out.valid === (model.exp_result != null), $sformatf(
          "window result valid %0b, expected %0b", window_out.valid, model.exp_result != null));
    if (window_out.valid && model.exp_result != null) begin
      expected = model.exp_result;
      check(window_out.tag == {CHANNEL_W'(Channel), expected.serial}, $sformatf(
            "result tag %h, expected serial %0d", window_out.tag, expected.serial));
      check(window_out.epoch == expected.epoch, "result epoch");
      check(window_out.open_time == expected.open_time, $sformatf(
            "serial %0d open time %h, expected %h", expected.serial, window_out.open_time,
            expected.open_time));
      check(window_out.flags.refused == (expected.refused || expected.retired), $sformatf(
            "serial %0d refused flag %0b", expected.serial, window_out.flags.refused));
      check(window_out.flags.erasure == (expected.refused || expected.retired), "erasure flag");
      check(int'(window_out.loads) == expected.loads, $sformatf(
            "serial %0d load count %0d, expected %0d", expected.serial, window_out.loads,
            expected.loads));
      check(window_out.flags.taint == expected.taint, "taint flag");
      check(window_out.flags.invalid == expected.invalid, "invalid flag");
      check(window_out.flags.sync == expected.sync, $sformatf("serial %0d sync flag %0b",
                                                              expected.serial, expected.sync));
      check(window_out.flags.late == expected.late, $sformatf("serial %0d late flag %0b",
                                                              expected.serial, expected.late));
      check({window_out.flags.link_gap, window_out.flags.timeout, window_out.flags.remote,
             window_out.flags.clip} == '0, "flags the integrator never sets");
      if (expected.refused || expected.retired) begin
        check(window_out.acc_i == '0 && window_out.acc_q == '0, "refused IQ");
      end else begin
        sums_match = model.accumulators_match(expected, longint'(window_out.acc_i),
                                              longint'(window_out.acc_q));
        check(sums_match, $sformatf("serial %0d accumulators %0d %0d, model %0d %0d",
                                    expected.serial, longint'(window_out.acc_i),
                                    longint'(window_out.acc_q), model.first_i, model.first_q));
        windows_seen++;
      end
      if (check_latency && !expected.refused && !expected.retired) begin
        check(cycle == expected.last_cycle + longint'(INTEGRATOR_LATENCY), $sformatf(
              "serial %0d left %0d cycles after its last sample", expected.serial,
              cycle - expected.last_cycle));
      end
      result_log.push_back('{cycle, window_out});
      disc_expect.push_back('{cycle + longint'(DISCRIMINATOR_LATENCY), discriminate(window_out, params)});
    end

    // Discriminator output, counting the loads of the pipeline cycles
    if (in_reset) disc_expect.delete();
    foreach (disc_expect[e]) begin
      if (time_in.load && disc_expect[e].cycle < cycle + longint'(DISCRIMINATOR_LATENCY) &&
          disc_expect[e].result.loads != load_count_t'(LOAD_COUNT_MAX)) begin
        disc_expect[e].result.loads++;
      end
    end
    if (disc_expect.size() != 0 && disc_expect[0].cycle == cycle) begin
      check(result_out.valid === 1'b1, "discriminator result missing");
      for (int f = 0; f < FLAGS_W; f++) flag_seen[f] += int'(result_out.flags[f]);
      state_seen[result_out.state]++;
      check(result_out == disc_expect[0].result, $sformatf("discriminator result %h, expected %h",
                                                           result_out, disc_expect[0].result));
      void'(disc_expect.pop_front());
    end else begin
      check(result_out.valid !== 1'b1, "unexpected discriminator result");
    end

    // Record path staging: take the head, then stage the arrivals
    if (in_reset) begin
      stage_arrival.delete();
      stage_count = 0;
      credit_next = 0;
    end else begin
      if (window_out.valid) stage_arrival.push_back(cycle + StageTransit);
      if (stage_count != 0 && cycle % longint'(stage_period) == 0) begin
        stage_count--;
        credit_next++;
      end
      while (stage_arrival.size() != 0 && stage_arrival[0] == cycle) begin
        void'(stage_arrival.pop_front());
        if (stage_count == StageDepth) begin
          stage_overflows++;
          credit_next++;
          check(1'b0, "record staging of the channel overflowed");
        end else begin
          stage_count++;
        end
      end
      if (stage_count > stage_peak) stage_peak = stage_count;
    end

    // Acquire handshake
    if (!in_reset && acq_in.valid && acq_ready) begin
      model.acquire(cycle, acq_in, time_in);
      void'(acq_queue.pop_front());
    end

    // Host answer
    if (weight_rsp.ack) begin
      check(host_busy, "weight answer without a request");
      check(weight_rsp.resp == RESP_OKAY, "weight access response");
      if (host_current.write) begin
        model.weights.write_ack(host_current.index, cycle);
      end else begin
        bit [31:0] data;
        check(model.weights.read_value(host_current.index, data), "read of unwritten weight");
        check(weight_rsp.rdata == data, $sformatf("weight %0d read %h, expected %h",
                                                  host_current.index, weight_rsp.rdata, data));
      end
      host_busy = 1'b0;
      host_done++;
    end

    model.end_cycle(cycle, sample_in, in_reset);
    cycle++;
    drive_next();
  end : cycle_loop

  // Draw from -limit to limit, taking either end one time in sixteen
  function automatic logic signed [MIX_W-1:0] random_value(int limit);
    if ($urandom_range(0, 15) == 0) return $urandom_range(0, 1) != 0 ? MIX_W'(limit) : MIX_W'(-limit);
    return MIX_W'(int'($urandom_range(0, 2 * limit)) - limit);
  endfunction

  // Drive the inputs of the next cycle
  task automatic drive_next();
    time_info_t next_time;
    cplx_sample_t next_sample;
    acq_event_t next_acq;
    reg_req_t next_req;

    now_value = now_value + 1;
    next_time.load = 1'b0;
    if (load_request) begin
      now_value = load_value;
      epoch_value = epoch_value + 1'b1;
      next_time.load = 1'b1;
      load_request = 1'b0;
    end
    next_time.now = now_value;
    next_time.epoch = epoch_value;

    next_sample.valid = $urandom_range(0, 999) >= invalid_per_mille;
    next_sample.taint = $urandom_range(0, 999) < taint_per_mille;
    unique case (sample_mode)
      SAMPLES_CONSTANT: begin
        next_sample.i = MIX_W'(constant_i);
        next_sample.q = MIX_W'(constant_q);
      end
      SAMPLES_EXTREME: begin
        next_sample.i = MIX_W'(-MixLimit);
        next_sample.q = MIX_W'(-MixLimit);
      end
      SAMPLES_TONE: begin
        real phase = 2.0 * 3.14159265358979 * real'(cycle * tone_step % 1024) / 1024.0;
        next_sample.i = MIX_W'($rtoi(MixLimit * $cos(phase)));
        next_sample.q = MIX_W'($rtoi(MixLimit * $sin(phase)));
      end
      default: begin
        next_sample.i = random_value(MixLimit);
        next_sample.q = random_value(MixLimit);
      end
    endcase

    next_acq = '0;
    if (acq_queue.size() != 0 && acq_queue[0].release_cycle <= cycle) begin
      next_acq = acq_queue[0].acq;
      next_acq.valid = 1'b1;
    end

    next_req = '0;
    if (!host_busy && host_queue.size() != 0 && rst_ni) begin
      host_current = host_queue.pop_front();
      host_busy = 1'b1;
      next_req.valid = 1'b1;
      next_req.write = host_current.write;
      next_req.addr = WIN_WEIGHTS + REG_ADDR_W'(Channel * WEIGHTS_STRIDE + 4 * host_current.index);
      next_req.wdata = host_current.data;
      if (host_current.write) begin
        model.weights.write_issue(host_current.index, host_current.data, cycle);
      end
    end

    time_in <= next_time;
    credit_in <= record_credit_t'(credit_next);
    credit_next = 0;
    sample_in <= next_sample;
    acq_in <= next_acq;
    weight_req <= next_req;
  endtask

  // Scenario helpers, which act between clock edges
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_quiet();
    longint start = cycle;
    while (acq_queue.size() != 0 || model.held() != 0 || host_busy || host_queue.size() != 0 ||
           disc_expect.size() != 0 || stage_arrival.size() != 0 || stage_count != 0) begin
      @(negedge clk);
      if (cycle - start > 200_000) begin
        check(1'b0, "scenario did not drain");
        return;
      end
    end
    wait_cycles(4);
  endtask

  // Queue an acquire whose window opens lead cycles from now
  task automatic acquire(int lead, int length, int base, int late_by = 0,
                         output bit [SERIAL_W-1:0] serial);
    acq_item_t item;
    serial = next_serial++;
    item.acq = '0;
    item.acq.valid = 1'b1;
    item.acq.late = late_by > 0;
    item.acq.id = EVENT_ID_W'(serial);
    item.acq.deadline = now_value[31:0] + 32'(lead);
    item.acq.payload.serial = serial;
    item.acq.payload.length = LENGTH_W'(length);
    item.acq.payload.base = BASE_W'(base);
    item.release_cycle = cycle + longint'(lead) + longint'(late_by) - longint'(ACQ_LEAD);
    acq_queue.push_back(item);
  endtask

  task automatic host_write(int index, bit [31:0] data);
    host_queue.push_back('{1'b1, index, data});
  endtask

  task automatic host_read(int index);
    host_queue.push_back('{1'b0, index, 32'h0});
  endtask

  task automatic host_wait();
    while (host_busy || host_queue.size() != 0) @(negedge clk);
  endtask

  function automatic int find_result(bit [SERIAL_W-1:0] serial, int from);
    for (int r = from; r < result_log.size(); r++) begin
      if (result_log[r].window.tag[SERIAL_W-1:0] == serial) return r;
    end
    return -1;
  endfunction

  function automatic bit refused(bit [SERIAL_W-1:0] serial, int from);
    int index = find_result(serial, from);
    return index >= 0 && result_log[index].window.flags.refused;
  endfunction

  function automatic disc_params_t random_params();
    disc_params_t p;
    p.shift = 6'($urandom_range(14, 24));
    p.m00 = COEF_W'($urandom);
    p.m01 = COEF_W'($urandom);
    p.m10 = COEF_W'($urandom);
    p.m11 = COEF_W'($urandom);
    p.threshold0 = PROJ_W'($urandom_range(0, 20000)) - 10000;
    p.threshold1 = PROJ_W'($urandom_range(0, 20000)) - 10000;
    p.margin = (PROJ_W - 1)'($urandom_range(0, 3000));
    return p;
  endfunction

  // Load every weight with random values through the host port
  task automatic load_weights(int mode);
    for (int n = 0; n < WEIGHT_DEPTH; n++) begin
      bit [31:0] data = $urandom;
      if (mode == 1) data = {16'h7fff, 16'h8000};
      host_write(n, data);
    end
    host_wait();
  endtask

  task automatic scenario_weights();
    $display("scenario: weight load and read back");
    load_weights(0);
    for (int r = 0; r < 64; r++) host_read($urandom_range(0, WEIGHT_DEPTH - 1));
    host_read(0);
    host_read(WEIGHT_DEPTH - 1);
    host_wait();
    wait_quiet();
  endtask

  // Book the contexts in each order: A then B, A then A, B then B, and B then A
  task automatic scenario_booking();
    bit [SERIAL_W-1:0] s[8];
    int first;
    $display("scenario: booking orders");
    first = model.booked_context.size();

    // A then B, overlapping
    acquire(30, 100, 0, 0, s[0]);
    acquire(60, 100, 40, 0, s[1]);
    wait_quiet();
    check(model.booked_context[first] == 0 && model.booked_context[first+1] == 1, "order A, B");

    // A, B, then A again behind its own window
    first = model.booked_context.size();
    acquire(30, 200, 0, 0, s[0]);
    acquire(40, 1000, 0, 0, s[1]);
    acquire(230, 100, 100, 0, s[2]);
    wait_quiet();
    check(model.booked_context[first+2] == 0, "order A, B, A");
    check(!refused(s[2], 0), "booking behind the own window");

    // B, then B again once A has gone idle and returned
    first = model.booked_context.size();
    acquire(30, 48, 0, 0, s[0]);
    acquire(40, 500, 0, 0, s[1]);
    acquire(130, 600, 0, 0, s[2]);
    acquire(540, 200, 3, 0, s[3]);
    wait_quiet();
    check(model.booked_context[first+1] == 1 && model.booked_context[first+3] == 1,
          "order A, B, A, B with B booked behind itself");
    check(!refused(s[3], 0), "second window of B");

    // B busy alone, so the next one takes A
    first = model.booked_context.size();
    acquire(30, 48, 0, 0, s[0]);
    acquire(35, 300, 0, 0, s[1]);
    acquire(120, 100, 0, 0, s[2]);
    wait_quiet();
    check(model.booked_context[first+1] == 1 && model.booked_context[first+2] == 0,
          "order A, B, then A while B runs");
  endtask

  // Windows of 1,024 cycles opened every 512 cycles
  task automatic scenario_overlap();
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    $display("scenario: continuous two-deep overlapping windows");
    for (int w = 0; w < 10; w++) acquire(40 + 512 * w, 1024, 0, 0, serial);
    wait_quiet();
    check(result_log.size() - first == 10, "ten overlap results");
    for (int r = first; r < result_log.size(); r++) begin
      check(result_log[r].window.flags[5:0] == '0, $sformatf(
            "overlap window %0d flags %b", r - first, result_log[r].window.flags));
    end
  endtask

  // Two interleaved chains of back-to-back windows with odd lengths
  task automatic scenario_back_to_back(bit fixed_lengths);
    bit [SERIAL_W-1:0] serial;
    int lengths[14];
    int starts_a[14];
    int first = result_log.size();
    int count;
    $display("scenario: back-to-back windows (%s lengths)", fixed_lengths ? "48 to 51" : "random");
    foreach (lengths[k]) begin
      lengths[k] = fixed_lengths ? 48 + k % 4 : $urandom_range(48, 160);
    end
    starts_a[0] = 40;
    for (int k = 1; k < 14; k++) starts_a[k] = starts_a[k-1] + lengths[k-1];
    for (int k = 0; k < 12; k++) begin
      int b_start = starts_a[k] + lengths[k] / 2;
      int b_length = starts_a[k+1] + lengths[k+1] / 2 - b_start;
      acquire(starts_a[k], lengths[k], $urandom_range(0, (WEIGHT_DEPTH - lengths[k]) / 4), 0,
              serial);
      acquire(b_start, b_length, $urandom_range(0, (WEIGHT_DEPTH - b_length) / 4), 0, serial);
    end
    wait_quiet();
    count = result_log.size() - first;
    check(count == 24, "24 back-to-back results");
    for (int r = first; r < result_log.size(); r++) begin
      check(!result_log[r].window.flags.refused && !result_log[r].window.flags.late, $sformatf(
            "back-to-back window %0d refused or late", r - first));
    end
  endtask

  // Windows of exactly WINDOW_MIN cycles back to back: one chain whose
  // windows take the contexts in turn, then one chain per context, each
  // window booked behind the one before it in its own context
  task automatic scenario_minimum_windows();
    localparam int Windows = 12;
    bit [SERIAL_W-1:0] serial;
    int first;
    int booked;
    int used[2];
    $display("scenario: back-to-back windows of the minimum length, %0d cycles", WINDOW_MIN);

    // Take the contexts in turn
    first = result_log.size();
    booked = model.booked_context.size();
    for (int k = 0; k < Windows; k++) begin
      acquire(40 + k * WINDOW_MIN, WINDOW_MIN, $urandom_range(0, (WEIGHT_DEPTH - WINDOW_MIN) / 4), 0,
              serial);
    end
    wait_quiet();
    check(result_log.size() - first == Windows, "one result per window of the single chain");
    for (int k = 0; k < Windows && booked + k < model.booked_context.size(); k++) begin
      check(model.booked_context[booked+k] == k % 2, $sformatf(
            "single chain window %0d in context %0d", k, model.booked_context[booked+k]));
    end
    for (int r = first; r < result_log.size(); r++) begin
      check(result_log[r].window.flags[5:0] == '0, $sformatf(
            "single chain window %0d flags %b", r - first, result_log[r].window.flags));
    end

    // Run one chain per context, half a window apart
    first = result_log.size();
    booked = model.booked_context.size();
    for (int k = 0; k < Windows; k++) begin
      acquire(40 + k * WINDOW_MIN, WINDOW_MIN, $urandom_range(0, (WEIGHT_DEPTH - WINDOW_MIN) / 4), 0,
              serial);
      acquire(40 + k * WINDOW_MIN + WINDOW_MIN / 2, WINDOW_MIN,
              $urandom_range(0, (WEIGHT_DEPTH - WINDOW_MIN) / 4), 0, serial);
    end
    wait_quiet();
    check(result_log.size() - first == 2 * Windows, "one result per window of the two chains");
    used = '{0, 0};
    for (int b = booked; b < model.booked_context.size(); b++) begin
      if (model.booked_context[b] >= 0) used[model.booked_context[b]]++;
    end
    check(used[0] == Windows && used[1] == Windows, $sformatf(
          "two chains: %0d windows in context A and %0d in B, expected %0d each", used[0], used[1],
          Windows));
    for (int r = first; r < result_log.size(); r++) begin
      check(result_log[r].window.flags[5:0] == '0, $sformatf(
            "two chains window %0d flags %b", r - first, result_log[r].window.flags));
    end
  endtask

  // A short window ends first and waits for the long one; then book around it
  task automatic scenario_held_result();
    bit [SERIAL_W-1:0] s[4];
    int first = result_log.size();
    int index0;
    int index1;
    $display("scenario: later window finishing first, booking on a held context");
    acquire(30, 600, 0, 0, s[0]);
    acquire(40, 48, 100, 0, s[1]);
    // B holds its result and A runs, so this one is refused
    acquire(200, 100, 0, 0, s[2]);
    // A's window ends at 630 and is the oldest, so this one books A
    acquire(630, 100, 0, 0, s[3]);
    wait_quiet();
    index0 = find_result(s[0], first);
    index1 = find_result(s[1], first);
    check(index0 >= 0 && index1 == index0 + 1, "held result after the older one");
    if (index0 >= 0 && index1 >= 0) begin
      check(result_log[index1].cycle == result_log[index0].cycle + 1,
            "held result leaves one cycle after the older one");
    end
    check(refused(s[2], first), "booking on a context with an unsent result is refused");
    check(!refused(s[3], first), "booking behind the oldest window");
    check(model.booked_context[model.booked_context.size()-1] == 0, "booked on context A");
  endtask

  // Fill the order store with refused acquires behind a long window
  task automatic scenario_refusals();
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    int errors = error_log.size();
    int full_before = full_cycles;
    $display("scenario: many refused acquires in a row");
    acquire(30, 1024, 0, 0, serial);
    for (int r = 0; r < 12; r++) begin
      int length = r % 3 == 0 ? 47 : r % 3 == 1 ? 1025 : 100;
      acquire(60 + r, length, r % 3 == 2 ? 250 : 0, 0, serial);
    end
    wait_quiet();
    check(result_log.size() - first == 13, "thirteen results");
    check(error_log.size() - errors == 12, "twelve refusal error events");
    check(full_cycles - full_before > 100, "order store stayed full");
    for (int r = first + 1; r < result_log.size(); r++) begin
      check(result_log[r].window.flags.refused && result_log[r].window.flags.erasure,
            "refused result flags");
      check(result_log[r].cycle == result_log[r-1].cycle + PaceGap, $sformatf(
            "refused results %0d cycles apart", result_log[r].cycle - result_log[r-1].cycle));
    end
  endtask

  // Peak rate with all sixteen channels waiting in the record path: windows of
  // 48 cycles in both contexts and three refused acquires behind a window.
  // Start once at every phase of the staging's pick, because the room left in
  // the staging depends on it.
  task automatic scenario_paced();
    bit [SERIAL_W-1:0] serial;
    int overall_peak = 0;
    $display("scenario: refused results paced at the peak rate with a slow record path");
    stage_period = 16;
    check_latency = 1'b1;
    for (int phase = 0; phase < stage_period; phase++) begin
      int first = result_log.size();
      int refused_seen = 0;
      int overflows = stage_overflows;
      while (cycle % longint'(stage_period) != longint'(phase)) @(negedge clk);
      stage_peak = 0;
      for (int w = 0; w < 16; w++) begin
        acquire(30 + 24 * w, 48, (w * 13) % 64, 0, serial);
        if (w % 5 == 2) begin
          for (int r = 1; r <= 3; r++) acquire(30 + 24 * w + r, 47, 0, 0, serial);
        end
      end
      wait_quiet();
      check(result_log.size() - first == 25, $sformatf(
            "phase %0d: one result per acquire at the peak rate", phase));
      for (int r = first; r < result_log.size(); r++) begin
        refused_seen += int'(result_log[r].window.flags.refused);
      end
      check(refused_seen == 9, $sformatf("phase %0d: %0d refused results, expected 9", phase,
                                         refused_seen));
      check(stage_overflows == overflows, $sformatf("phase %0d: no record lost in the staging",
                                                    phase));
      $display("  phase %0d: staging held at most %0d records", phase, stage_peak);
      if (stage_peak > overall_peak) overall_peak = stage_peak;
    end
    $display("  staging held at most %0d records at any phase", overall_peak);
    check_latency = 1'b0;
    stage_period = 1;
  endtask

  // An acquire held at the port by a full order store across a backward load
  task automatic scenario_stranded();
    bit [SERIAL_W-1:0] s[2];
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    int errors = error_log.size();
    int index;
    $display("scenario: acquire held at the port across a backward load");
    acquire(30, 1024, 0, 0, serial);
    for (int r = 0; r < ACQ_ORDER_DEPTH - 1; r++) acquire(40 + r, 47, 0, 0, serial);
    acquire(100, 48, 0, 0, s[0]);
    while (model.held() < ACQ_ORDER_DEPTH) @(negedge clk);
    wait_cycles(150);
    check(acq_in.valid && !acq_ready, "acquire held at the port");
    load_value = now_value - 64'd1_000_000;
    load_request = 1'b1;
    wait_cycles(2);
    acquire(40, 48, 0, 0, s[1]);
    wait_quiet();
    check(result_log.size() - first == ACQ_ORDER_DEPTH + 2, "one result per acquire");
    index = find_result(s[0], first);
    check(index >= 0, "result of the held acquire");
    if (index >= 0) begin
      window_result_t window = result_log[index].window;
      check(window.flags.refused && window.flags.erasure && window.flags.sync,
            "held acquire retired with the sync flag");
    end
    check(model.stranded_count == 1, "one acquire retired as it was taken");
    check(error_log.size() - errors == ACQ_ORDER_DEPTH, "refusal and retirement records");
    if (error_log.size() != 0) begin
      check(error_log[error_log.size()-1].cause == ERR_ACQUIRE_RETIRED, "retirement record last");
    end
    index = find_result(s[1], first);
    check(index >= 0 && !result_log[index].window.flags.refused, "next window integrates");
  endtask

  // Full-scale samples and weights over the longest window
  task automatic scenario_full_scale();
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    disc_params_t saved = params;
    $display("scenario: full-scale samples and weights over 1,024 cycles");
    load_weights(1);
    params.shift = '0;
    sample_mode = SAMPLES_EXTREME;
    acquire(30, 1024, 0, 0, serial);
    wait_quiet();
    sample_mode = SAMPLES_TONE;
    tone_step = 3;
    acquire(30, 1024, 0, 0, serial);
    acquire(300, 1024, 0, 0, serial);
    wait_quiet();
    check(result_log.size() - first == 3, "three full-scale results");
    if (result_log.size() - first == 3) begin
      check(longint'(result_log[first].window.acc_i) == 64'sd1024 * 64'sd103_074_496_560, $sformatf(
            "extreme sum %0d, expected 1024 x 103074496560", longint'(result_log[first].window.acc_i)));
      $display("  extreme sum %0d, below 2^47 by %0d", longint'(result_log[first].window.acc_i),
               (64'sd1 <<< 47) - longint'(result_log[first].window.acc_i));
    end
    sample_mode = SAMPLES_RANDOM;
    params = saved;
    load_weights(0);
  endtask

  // Constant samples and weights whose sums show how each product drops the
  // mixer's fraction bits. The sums per cycle were computed from the formulas
  // outside the model, with >>> rounding toward minus infinity.
  task automatic scenario_fraction();
    fraction_case_t cases[4] = '{
        '{100, -100, 1, 1, 64'sd1, 64'sd0},
        '{-1, -1, 1, 1, 64'sd0, -64'sd1},
        '{-201_320_421, 201_320_399, -32768, 32767, 64'sd1_578_448, -64'sd103_074_477_104},
        '{123_456_789, -98_765_431, 32767, -32768, 64'sd6_320_023_141, -64'sd56_888_116_715}
    };
    bit [SERIAL_W-1:0] serial;
    $display("scenario: product fractions with constant samples and weights");

    foreach (cases[c]) begin
      int first = result_log.size();
      for (int n = 0; n < WINDOW_MIN; n++) host_write(n, {16'(cases[c].wq), 16'(cases[c].wi)});
      host_wait();
      constant_i = cases[c].i;
      constant_q = cases[c].q;
      sample_mode = SAMPLES_CONSTANT;
      acquire(30, WINDOW_MIN, 0, 0, serial);
      wait_quiet();
      check(result_log.size() - first == 1, "one fraction result");
      if (result_log.size() - first == 1) begin
        longint acc_i = longint'(result_log[first].window.acc_i);
        longint acc_q = longint'(result_log[first].window.acc_q);
        longint expected_i = longint'(WINDOW_MIN) * cases[c].step_i;
        longint expected_q = longint'(WINDOW_MIN) * cases[c].step_q;
        check(acc_i == expected_i && acc_q == expected_q, $sformatf(
              "fraction case %0d sums %0d %0d, expected %0d %0d", c, acc_i, acc_q, expected_i,
              expected_q));
        $display("  case %0d: sums %0d %0d", c, acc_i, acc_q);
      end
    end

    // Restore random samples and weights
    sample_mode = SAMPLES_RANDOM;
    for (int n = 0; n < WINDOW_MIN; n++) host_write(n, $urandom);
    host_wait();
  endtask

  // Host writes and reads while windows read the same words
  task automatic scenario_host_traffic();
    bit [SERIAL_W-1:0] serial;
    $display("scenario: host weight writes and reads during windows");
    acquire(30, 200, 0, 0, serial);
    acquire(60, 300, 10, 0, serial);
    wait_cycles(20);
    for (int n = 0; n < 12; n++) begin
      host_write(n % 4 + 40 * (n / 4), $urandom);
      host_read($urandom_range(0, 100));
    end
    host_wait();
    wait_quiet();
  endtask

  // Acquires that leave their queue late
  task automatic scenario_late();
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    $display("scenario: late acquires");
    for (int late_by = 1; late_by <= 14; late_by++) begin
      acquire(30, 48, 0, late_by, serial);
      wait_quiet();
    end
    check(result_log.size() - first == 14, "fourteen late results");
    for (int r = first; r < result_log.size(); r++) begin
      check(result_log[r].window.flags.late, "late flag on a late acquire");
    end
  endtask

  // Timestamp loads during the lead and during the window
  task automatic scenario_jumps();
    bit [SERIAL_W-1:0] serial;
    int first;
    $display("scenario: timestamp loads in the lead and in the window");
    for (int offset = -12; offset <= 70; offset += 2) begin
      int delta = offset % 4 == 0 ? 5 : -7;
      first = result_log.size();
      acquire(30, 60, 0, 0, serial);
      wait_cycles(30 + offset);
      load_value = now_value + 64'(delta);
      load_request = 1'b1;
      wait_quiet();
      check(result_log.size() - first == 1, "one result per load test");
    end
  endtask

  // A backward load of 10^6 cycles with windows open, held and booked
  task automatic scenario_backward_load();
    bit [SERIAL_W-1:0] s[4];
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    int errors = error_log.size();
    longint load_cycle;
    $display("scenario: backward load of 10^6 cycles with windows open, held and booked");

    // A runs a long window and B holds a finished result. Acquires are taken
    // ACQ_LEAD cycles ahead, so the load comes just before the long window
    // ends, with B waiting to open and A booked.
    acquire(30, 1024, 0, 0, s[0]);
    acquire(40, 48, 10, 0, s[1]);
    acquire(1057, 100, 20, 0, s[2]);
    acquire(1058, 60, 30, 0, s[3]);
    while (model.held() < 4) @(negedge clk);
    check(context_busy == 2'b11, "both contexts busy before the load");

    load_value = now_value - 64'd1_000_000;
    load_request = 1'b1;
    wait_cycles(1);
    load_cycle = cycle;
    wait_quiet();

    check(result_log.size() - first == 4, "one result per held acquire");
    for (int r = 0; r < 4 && first + r < result_log.size(); r++) begin
      window_result_t window = result_log[first+r].window;
      bit retired = r >= 2;
      check(window.tag[SERIAL_W-1:0] == s[r], $sformatf("result %0d in acquire order", r));
      check(window.flags.refused == retired && window.flags.erasure == retired, $sformatf(
            "result %0d refused only when retired", r));
      check(window.flags.sync == (r != 1), $sformatf("result %0d sync flag", r));
      check(window.loads == 1, $sformatf("result %0d counts one load", r));
      check(result_log[first+r].cycle - load_cycle <= longint'(WINDOW_MAX) + 16, $sformatf(
            "result %0d within %0d cycles of the load", r, WINDOW_MAX + 16));
    end
    if (result_log.size() - first == 4) begin
      $display("  results leave %0d to %0d cycles after the load",
               result_log[first].cycle - load_cycle, result_log[first+3].cycle - load_cycle);
    end
    check(error_log.size() - errors == 2, "two retirement records");
    for (int e = errors; e < error_log.size(); e++) begin
      check(error_log[e].cause == ERR_ACQUIRE_RETIRED, "retirement record cause");
    end

    // The channel runs overlapping windows again
    first = result_log.size();
    for (int w = 0; w < 6; w++) acquire(30 + 60 * w, 100, w, 0, serial);
    wait_quiet();
    check(result_log.size() - first == 6, "six windows after the load");
    for (int r = first; r < result_log.size(); r++) begin
      check(result_log[r].window.flags[5:0] == '0, $sformatf(
            "window %0d after the load flags %b", r - first, result_log[r].window.flags));
    end
  endtask

  // A load that leaves a waiting window exactly ACQ_LEAD, or one more, cycles ahead
  task automatic scenario_retire_edge();
    bit [SERIAL_W-1:0] serial;
    $display("scenario: retirement at ACQ_LEAD and ACQ_LEAD + 1 cycles ahead");
    for (int ahead = ACQ_LEAD - 1; ahead <= ACQ_LEAD + 2; ahead++) begin
      int first = result_log.size();
      bit [31:0] deadline;
      acquire(30, 48, 0, 0, serial);
      deadline = now_value[31:0] + 32'd30;
      wait_cycles(25);
      load_value = {now_value[63:32], deadline - 32'(ahead)};
      load_request = 1'b1;
      wait_quiet();
      check(result_log.size() - first == 1, "one result");
      if (result_log.size() - first == 1) begin
        check(result_log[first].window.flags.refused == (ahead > ACQ_LEAD), $sformatf(
              "window %0d cycles ahead of the load retired %0b", ahead,
              result_log[first].window.flags.refused));
      end
    end
  endtask

  // Loads that leave a waiting window 2^31 - 1, 2^31 and 2^31 + 1 cycles
  // ahead, and a booking exactly 2^31 ahead
  task automatic scenario_half_range_edge();
    bit [SERIAL_W-1:0] s[3];
    bit [31:0] deadline;
    int first;
    int errors;
    $display("scenario: retirement at 2^31 - 1, 2^31 and 2^31 + 1 cycles ahead");
    for (longint ahead = HalfRange - 1; ahead <= HalfRange + 1; ahead++) begin
      first = result_log.size();
      acquire(30, 48, 0, 0, s[0]);
      deadline = now_value[31:0] + 32'd30;
      wait_cycles(25);
      load_value = {now_value[63:32], deadline - 32'(ahead)};
      load_request = 1'b1;
      wait_quiet();
      check(result_log.size() - first == 1, "one result");
      if (result_log.size() - first == 1) begin
        window_result_t window = result_log[first].window;
        bit retired = ahead <= HalfRange;
        check(window.flags.refused == retired && window.flags.sync, $sformatf(
              "window 0x%08x cycles ahead of the load retired %0b, expected %0b", ahead,
              window.flags.refused, retired));
        check(retired || window.flags.late, "kept window opens late");
      end
    end

    // A runs, B runs, and the booking behind A lies exactly 2^31 ahead
    first = result_log.size();
    errors = error_log.size();
    acquire(30, 100, 0, 0, s[0]);
    acquire(35, 48, 30, 0, s[1]);
    acquire(130, 48, 60, 0, s[2]);
    deadline = now_value[31:0] + 32'd130;
    while (model.held() < 3) @(negedge clk);
    check(model.booked_context[model.booked_context.size()-1] == 0, "booked behind A");
    wait_cycles(3);
    load_value = {now_value[63:32], deadline - 32'(HalfRange)};
    load_request = 1'b1;
    wait_quiet();
    check(result_log.size() - first == 3, "three results");
    if (result_log.size() - first == 3) begin
      check(!result_log[first].window.flags.refused && !result_log[first+1].window.flags.refused,
            "open windows keep running");
      check(result_log[first+2].window.flags.refused && result_log[first+2].window.flags.sync,
            "booking 2^31 ahead retired");
    end
    check(error_log.size() - errors == 1, "one retirement record");
  endtask

  // A forward load lets the bookings below pass the booking rule while the
  // long window of A has hundreds of cycles left. A second load then leaves
  // the booking of A 2^31 + span cycles ahead of the new timestamp and the
  // window waiting in the run slot of B two cycles further, so that their
  // deadlines read as reached for span cycles only.
  task automatic scenario_half_range_kept(bit after_deadline, int span);
    bit [SERIAL_W-1:0] s[4];
    bit [63:0] start = now_value;
    bit [31:0] deadline;
    int first = result_log.size();
    int errors = error_log.size();
    longint load_cycle;
    $display("scenario: booking 2^31 + %0d cycles ahead of a load %s its deadline", span,
             after_deadline ? "after" : "before");

    // Place the long window in A and a short one in B whose result waits
    acquire(30, 1024, 0, 0, s[0]);
    acquire(40, 48, 40, 0, s[1]);
    wait_cycles(150);
    load_value = now_value + 64'd600;
    load_request = 1'b1;
    wait_cycles(2);

    // Book A behind the long window and put one window in the run slot of B
    deadline = start[31:0] + 32'd1060;
    acquire(int'(deadline - now_value[31:0]), 48, 80, 0, s[2]);
    acquire(int'(deadline + 32'd2 - now_value[31:0]), 48, 120, 0, s[3]);
    while (model.held() < 4) @(negedge clk);
    check(model.booked_context[model.booked_context.size()-2] == 0 &&
          model.booked_context[model.booked_context.size()-1] == 1, "booked A, then B");
    while (now_value[31:0] != (after_deadline ? deadline + 32'd10 : deadline - 32'd4)) begin
      @(negedge clk);
    end
    load_value = {now_value[63:32], deadline - 32'(HalfRange) - 32'(span)};
    load_request = 1'b1;
    wait_cycles(1);
    load_cycle = cycle;
    wait_quiet();

    check(result_log.size() - first == 4, "one result per held acquire");
    check(error_log.size() == errors, "no retirement");
    if (result_log.size() - first == 4) begin
      $display("  held windows left %0d and %0d cycles after the load",
               result_log[first+2].cycle - load_cycle, result_log[first+3].cycle - load_cycle);
    end
    for (int r = 2; r < 4 && first + r < result_log.size(); r++) begin
      window_result_t window = result_log[first+r].window;
      check(window.tag[SERIAL_W-1:0] == s[r] && !window.flags.refused && window.flags.late &&
            window.flags.sync, $sformatf("held window %0d kept, opened late with flags %b", r,
                                         window.flags));
      check(result_log[first+r].cycle - load_cycle <= longint'(WINDOW_MAX), $sformatf(
            "held window %0d left %0d cycles after the load", r, result_log[first+r].cycle -
            load_cycle));
    end
  endtask

  function automatic window_model model_window(bit [SERIAL_W-1:0] serial);
    for (int c = 0; c < Contexts; c++) begin
      foreach (model.contexts[c][w]) begin
        if (model.contexts[c][w].serial == serial) return model.contexts[c][w];
      end
    end
    return null;
  endfunction

  // A backward load retires the window waiting in the run slot of A and keeps
  // its booking, whose deadline was reached before the load. The long window
  // of B, delayed by shift cycles, ends so that its result leaves ahead cycles
  // after the load, and the result that the booking waits for leaves right
  // behind it.
  task automatic scenario_retire_run_kept(int shift, int ahead);
    bit [SERIAL_W-1:0] s[5];
    bit [63:0] start = now_value;
    bit [31:0] run_deadline;
    bit [31:0] booked_deadline;
    longint long_result;
    longint load_cycle;
    int first = result_log.size();
    int errors = error_log.size();
    int picks = model.booked_context.size();
    int index;
    window_model long_window;
    window_model booked;
    $display("scenario: load retires a waiting run window and keeps its due booking, %0d cycles %s%0d",
             ahead, "before the result ahead of it leaves, shift ", shift);

    // Run a short window in A and the long one in B, then one in A whose
    // result waits behind the long one
    acquire(30, 48, 0, 0, s[0]);
    acquire(32 + shift, 1024, 0, 0, s[1]);
    acquire(85, 48, 20, 0, s[2]);
    wait_cycles(150);
    load_value = now_value + 64'd600;
    load_request = 1'b1;
    wait_cycles(2);

    // Place a window in the run slot of A and book A behind it
    run_deadline = start[31:0] + 32'd1063;
    booked_deadline = run_deadline + 32'd50;
    acquire(int'(run_deadline - now_value[31:0]), 48, 30, 0, s[3]);
    acquire(int'(booked_deadline - now_value[31:0]), 48, 40, 0, s[4]);
    while (model.booked_context.size() < picks + 5) @(negedge clk);
    check(model.booked_context[picks] == 0 && model.booked_context[picks+1] == 1 &&
          model.booked_context[picks+2] == 0 && model.booked_context[picks+3] == 0 &&
          model.booked_context[picks+4] == 0, $sformatf("booked %0d %0d %0d %0d %0d, expected A, B, A, A, A",
          model.booked_context[picks], model.booked_context[picks+1], model.booked_context[picks+2],
          model.booked_context[picks+3], model.booked_context[picks+4]));

    // Load while the booking is due and the long window is about to end
    long_window = model_window(s[1]);
    booked = model_window(s[4]);
    check(long_window != null && booked != null && long_window.open_cycle >= 0,
          "long window open before the load");
    if (long_window == null || booked == null) return;
    long_result = long_window.open_cycle + longint'(WINDOW_MAX) - 1 + longint'(INTEGRATOR_LATENCY);
    while (cycle < long_result - longint'(ahead) - 1) @(negedge clk);
    check(booked.due, "booking due before the load");
    load_value = {now_value[63:32], booked_deadline - 32'(HalfRange) - 32'd20};
    load_request = 1'b1;
    wait_cycles(1);
    load_cycle = cycle;
    check(load_cycle == long_result - longint'(ahead), $sformatf(
          "load in cycle %0d, expected %0d", load_cycle, long_result - longint'(ahead)));
    wait_quiet();

    check(result_log.size() - first == 5, "one result per held acquire");
    check(error_log.size() - errors == 1, "one retirement record");
    if (result_log.size() - first == 5) begin
      for (int r = 0; r < 5; r++) begin
        check(result_log[first+r].window.tag[SERIAL_W-1:0] == s[r], $sformatf(
              "result %0d in acquire order", r));
      end
      check(result_log[first+3].window.flags.refused && result_log[first+3].window.flags.sync,
            "run window retired");
      index = first + 4;
      check(!result_log[index].window.flags.refused && result_log[index].window.flags.late &&
            result_log[index].window.flags.sync, $sformatf("booking kept, opened late with flags %b",
                                                           result_log[index].window.flags));
      $display("  first word of the booking back %0d cycles and booking opened %0d cycles after the load",
               booked.word_ready - load_cycle, booked.open_cycle - load_cycle);
      if (booked.word_ready > result_log[first+2].cycle) word_waits++;
    end
  endtask

  // Three, four and five loads while a window integrates
  task automatic scenario_load_count();
    bit [SERIAL_W-1:0] serial;
    $display("scenario: load count of three, four and five loads in one window");
    for (int loads = 3; loads <= 5; loads++) begin
      int first = result_log.size();
      acquire(30, 200, 0, 0, serial);
      wait_cycles(50);
      for (int l = 0; l < loads; l++) begin
        load_value = now_value + 64'd3;
        load_request = 1'b1;
        wait_cycles(20);
      end
      wait_quiet();
      check(result_log.size() - first == 1, "one result");
      if (result_log.size() - first == 1) begin
        check(int'(result_log[first].window.loads) == (loads > LOAD_COUNT_MAX ? LOAD_COUNT_MAX :
              loads), $sformatf("%0d loads counted as %0d", loads,
              result_log[first].window.loads));
        check(result_log[first].window.flags.sync, "sync flag with loads");
      end
    end
  endtask

  // Staggered chains at the tightest spacing that the booking rule accepts
  task automatic booking_chain(int length, int gap, output int refused_count,
                               output int late_count);
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    int start = 30;
    int deadlines[5];
    deadlines[0] = start;
    deadlines[1] = start + length - gap;
    deadlines[2] = start + length;
    deadlines[3] = start + 2 * length - gap;
    deadlines[4] = start + 2 * length;
    foreach (deadlines[w]) begin
      acquire(deadlines[w], length, (w * 37) % ((WEIGHT_DEPTH - length) / 4 + 1), 0, serial);
    end
    wait_quiet();
    refused_count = 0;
    late_count = 0;
    check(result_log.size() - first == 5, "five chain results");
    for (int r = first; r < result_log.size(); r++) begin
      refused_count += int'(result_log[r].window.flags.refused);
      late_count += int'(result_log[r].window.flags.late);
    end
  endtask

  task automatic scenario_booking_sweep();
    int refused_count;
    int late_count;
    $display("scenario: staggered windows of every length from %0d to %0d", WINDOW_MIN,
             WINDOW_MAX);
    for (int length = WINDOW_MIN; length <= WINDOW_MAX; length++) begin
      booking_chain(length, BookGap, refused_count, late_count);
      check(refused_count == 0 && late_count == 0, $sformatf(
            "length %0d chain: %0d refused, %0d late", length, refused_count, late_count));
      if (length % 100 == 0) $display("  length %0d, cycle %0d", length, cycle);
    end
    foreach (EdgeLengths[k]) begin
      booking_chain(EdgeLengths[k], BookGap - 1, refused_count, late_count);
      check(refused_count == 1 && late_count == 0, $sformatf(
            "length %0d chain one cycle tighter: %0d refused, %0d late", EdgeLengths[k],
            refused_count, late_count));
    end
  endtask

  task automatic scenario_bad_samples();
    bit [SERIAL_W-1:0] serial;
    $display("scenario: invalid and tainted samples");
    invalid_per_mille = 20;
    taint_per_mille = 20;
    for (int w = 0; w < 8; w++) acquire(30 + 100 * w, 48 + w, w, 0, serial);
    wait_quiet();
    invalid_per_mille = 0;
    taint_per_mille = 0;
  endtask

  // Reset while windows are in every stage
  task automatic scenario_reset();
    bit [SERIAL_W-1:0] serial;
    $display("scenario: reset in mid-window");
    for (int round = 0; round < 12; round++) begin
      acquire(30, 300, 0, 0, serial);
      acquire(60, 48, 0, 0, serial);
      acquire(70, 100, 0, 0, serial);
      wait_cycles(round * 30 + 5);
      rst_ni = 1'b0;
      wait_cycles(1 + round % 3);
      acq_queue.delete();
      rst_ni = 1'b1;
      // Take an acquire in the first cycles after the reset
      acquire(ACQ_LEAD, 48, 0, 0, serial);
      wait_quiet();
    end
  endtask

  // Refusals and windows whose deadlines straddle a wrap of the 32-bit cycle
  task automatic scenario_wrap();
    bit [SERIAL_W-1:0] serial;
    int first = result_log.size();
    $display("scenario: deadlines across the 32-bit wrap");
    for (int round = 0; round < 4; round++) begin
      load_value = {now_value[63:32], 32'hffff_ffe0};
      load_request = 1'b1;
      wait_cycles(2);
      // Taken before the wrap with the deadline after it, and the reverse
      acquire(28 + round, 60, 0, 0, serial);
      acquire(30 + round, 1025, 0, 0, serial);
      acquire(20, 47, 0, 30 + round, serial);
      wait_quiet();
    end
    check(result_log.size() - first == 12, "twelve results across the wrap");
  endtask

  // Random traffic: acquires of every kind, host reads, loads and bad samples
  task automatic scenario_random(int windows);
    bit [SERIAL_W-1:0] serial;
    int lead = 30;
    $display("scenario: random traffic, %0d acquires with host reads and writes", windows);
    invalid_per_mille = 5;
    taint_per_mille = 5;
    for (int w = 0; w < windows; w++) begin
      int length = $urandom_range(0, 19) == 0 ? $urandom_range(1, 1100) : $urandom_range(48, 300);
      int base = $urandom_range(0, 255);
      int late_by = $urandom_range(0, 15) == 0 ? $urandom_range(1, 12) : 0;
      if ($urandom_range(0, 3) != 0 && base * 4 + length > WEIGHT_DEPTH) begin
        base = (WEIGHT_DEPTH - (length > WEIGHT_DEPTH ? 48 : length)) / 4;
      end
      acquire(lead, length, base, late_by, serial);
      lead = $urandom_range(10, 200);
      wait_cycles(lead - $urandom_range(0, 9));
      lead += $urandom_range(0, 9);
      if ($urandom_range(0, 7) == 0) host_read($urandom_range(0, WEIGHT_DEPTH - 1));
      if ($urandom_range(0, 15) == 0) host_write($urandom_range(0, WEIGHT_DEPTH - 1), $urandom);
      if ($urandom_range(0, 150) == 0) begin
        load_value = now_value + 64'($urandom_range(0, 40)) - 20;
        load_request = 1'b1;
      end else if ($urandom_range(0, 400) == 0 && acq_queue.size() == 0) begin
        // A queue keeps later acquires until the timestamp reaches them, so
        // the large load waits until none are left here
        load_value = now_value - 64'd1_000_000;
        load_request = 1'b1;
      end
      if ($urandom_range(0, 60) == 0) params = random_params();
      if (w % 500 == 499) begin
        $display("  %0d acquires, %0d windows, %0d refused, cycle %0d", w + 1, windows_seen,
                 model.refused_count, cycle);
      end
    end
    wait_quiet();
    invalid_per_mille = 0;
    taint_per_mille = 0;
  endtask

  initial begin
    string mode;
    int random_windows;
    if (!$value$plusargs("mode=%s", mode)) mode = "all";
    if (!$value$plusargs("windows=%d", random_windows)) random_windows = 1500;
    model = new(Channel);
    cycle = 0;
    now_value = 64'h0000_0012_ffff_e000 + 64'($urandom_range(0, 4095));
    epoch_value = 2'd1;
    sample_mode = SAMPLES_RANDOM;
    params = random_params();
    // Drop the reset after time zero, so that it is an edge in every simulator
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    time_in = '0;
    credit_in = '0;
    stage_period = 1;
    sample_in = '0;
    acq_in = '0;
    weight_req = '0;
    wait_cycles(8);
    rst_ni = 1'b1;
    wait_cycles(2);

    scenario_weights();
    scenario_fraction();
    if (mode == "booking") begin
      scenario_booking_sweep();
    end
    if (mode == "minimum") scenario_minimum_windows();
    if (mode == "all") begin
      scenario_booking();
      scenario_overlap();
      scenario_back_to_back(1'b1);
      scenario_back_to_back(1'b0);
      scenario_held_result();
      scenario_refusals();
      scenario_paced();
      scenario_stranded();
      scenario_host_traffic();
      scenario_late();
      scenario_jumps();
      scenario_backward_load();
      scenario_retire_edge();
      scenario_half_range_edge();
      scenario_half_range_kept(1'b0, 20);
      scenario_half_range_kept(1'b0, 1);
      scenario_half_range_kept(1'b1, 1);
      for (int shift = 0; shift < 4; shift++) begin
        for (int ahead = 0; ahead <= 4; ahead++) scenario_retire_run_kept(shift, ahead);
      end
      $display("  %0d of 20 bookings waited for their first word", word_waits);
      check(word_waits > 0, "a booking waited for its first word");
      scenario_load_count();
      scenario_bad_samples();
      scenario_reset();
      scenario_full_scale();
      scenario_wrap();
    end
    if (mode != "booking" && mode != "minimum") scenario_random(random_windows);

    check(model.failures == 0, "model consistency");
    check(windows_seen > 0, "windows integrated");
    check(busy_seen[3] > 0, "both contexts busy at once");
    if (mode != "booking" && mode != "minimum") begin
      for (int f = 0; f < 7; f++) check(flag_seen[f] > 0, $sformatf("result flag %0d seen", f));
      for (int s = 0; s < 3; s++) check(state_seen[s] > 0, $sformatf("state %0d seen", s));
    end
    $display("flags seen: erasure %0d taint %0d invalid %0d sync %0d late %0d refused %0d clip %0d",
             flag_seen[0], flag_seen[1], flag_seen[2], flag_seen[3], flag_seen[4], flag_seen[5],
             flag_seen[6]);
    $display("states seen: %0d %0d %0d", state_seen[0], state_seen[1], state_seen[2]);
    $display("%0d checks, %0d windows, %0d refused, %0d retired, %0d cycles", checks,
             windows_seen, model.refused_count, model.retired_count, cycle);
    if (failures == 0 && model.failures == 0) begin
      $display("PASS tb_krk_integrator mode %s", mode);
    end else begin
      $display("FAIL tb_krk_integrator: %0d failed checks", failures + model.failures);
      foreach (failed_checks[f]) $display("  %s", failed_checks[f]);
    end
    $finish;
  end

endmodule
