// Event queue testbench

// Bench helpers take whole records and integers and use only some bits
/* verilator lint_off UNUSEDSIGNAL */

`include "krk_event_queue_model.svh"

module tb_krk_event_queue;
  import krk_pkg::*;
  import krk_event_queue_pkg::*;

  parameter bit ACQUIRE = 0;

  localparam int Seq = 5;
  localparam int Depth = QUEUE_DEPTH;
  localparam int CountWidth = $clog2(Depth + 1);
  localparam int RandomCycles = 150000;
  localparam int WatchdogCycles = 400000;
  localparam event_id_t WatchFirst = 8'ha1;
  localparam event_id_t WatchSecond = 8'hb2;
  localparam int Lead = ACQUIRE ? ACQ_LEAD : 0;

  typedef krk_event_queue_model::inputs_s inputs_s;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  deadline_t time_next;
  logic late_fire;
  logic flush;
  logic push_valid;
  logic push_ready;
  event_t push_event;
  cancel_t cancel;
  trigger_t trigger;
  acq_event_t acq_event;
  logic acq_ready;
  error_event_t error;
  logic [CountWidth-1:0] occupancy;
  logic head_valid;
  deadline_t head_deadline;
  phase_t head_phase;
  logic late_clear;
  logic [31:0] late_count;
  logic miss_clear;
  logic [31:0] miss_count;
  queue_status_t status;

  assign occupancy = CountWidth'(status.count);
  assign head_valid = status.head_valid;
  assign head_deadline = status.head_deadline;
  assign head_phase = status.head_phase;
  assign late_count = status.late_count;
  assign miss_count = status.cancel_miss;

  krk_event_queue #(
      .KIND(queue_kind_e'(ACQUIRE))
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .index_i            (SEQ_W'(Seq)),
      .time_next_i        (time_next),
      .late_fire_i        (late_fire),
      .flush_i            (flush),
      .push_valid_i       (push_valid),
      .push_ready_o       (push_ready),
      .push_event_i       (push_event),
      .cancel_i           (cancel),
      .trigger_o          (trigger),
      .acq_event_o        (acq_event),
      .acq_ready_i        (acq_ready),
      .error_o            (error),
      .status_o           (status),
      .control_i          ('{late_clear: late_clear, cancel_miss_clear: miss_clear})
  );

  // ---------------------------------------------------------------------------
  // State of the bench
  // ---------------------------------------------------------------------------

  krk_event_queue_model model;
  inputs_s in;
  longint unsigned ts_now;
  longint unsigned ts_next;
  longint unsigned cycle;
  int errors;
  int checks;
  int on_time_fires;
  int late_fires;
  int late_records;
  int chain_records;
  int pushes;
  int unsigned serial;
  bit pending_push;

  typedef struct {
    byte unsigned id;
    int unsigned deadline;
    int unsigned phase;
    int unsigned period;
    longint unsigned push_cycle;
    int fires;
    bit cancelled;
  } pushed_s;

  pushed_s pushed[int unsigned];
  longint unsigned cancel_cycle[byte unsigned];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) begin
      $display("FAIL too many errors");
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Serial numbers in the payload
  // ---------------------------------------------------------------------------

  function automatic int unsigned payload_serial(logic [EVENT_PAYLOAD_W-1:0] payload);
    trigger_payload_t trigger_payload;
    if (ACQUIRE) begin
      return int'(payload[$bits(acq_payload_t)-1:0]);
    end
    trigger_payload = payload;
    return {trigger_payload.amplitude, trigger_payload.frame_phase};
  endfunction

  function automatic event_t make_event(byte unsigned id, int unsigned deadline, int unsigned phase,
                                        int unsigned period);
    event_t event_value;
    trigger_payload_t trigger_payload;
    serial++;
    event_value.id = id;
    event_value.deadline = deadline;
    event_value.phase = phase_t'(phase);
    event_value.period = PERIOD_W'(period);
    if (ACQUIRE) begin
      event_value.payload = '0;
      event_value.payload[$bits(acq_payload_t)-1:0] = serial[$bits(acq_payload_t)-1:0];
    end else begin
      trigger_payload.wave = {2'($urandom_range(3)), id};
      trigger_payload.amplitude = serial[31:16];
      trigger_payload.frame_phase = serial[15:0];
      event_value.payload = trigger_payload;
    end
    return event_value;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: compare outputs, drive inputs, step the model
  // ---------------------------------------------------------------------------

  task automatic compare_outputs();
    checks++;
    if (trigger !== model.trigger) begin
      fail($sformatf("trigger %p, expected %p", trigger, model.trigger));
    end
    if (acq_event !== model.acq) begin
      fail($sformatf("acquire %p, expected %p", acq_event, model.acq));
    end
    if (error !== model.error) begin
      fail($sformatf("error %p, expected %p", error, model.error));
    end
    if (occupancy !== CountWidth'(model.occupancy())) begin
      fail($sformatf("occupancy %0d, expected %0d", occupancy, model.occupancy()));
    end
    if (head_valid !== model.head_valid() || head_deadline !== model.head_deadline() ||
        head_phase !== phase_t'(model.head_phase())) begin
      fail($sformatf("head %0b %0d %0d, expected %0b %0d %0d", head_valid, head_deadline,
                     head_phase, model.head_valid(), model.head_deadline(), model.head_phase()));
    end
    if (late_count !== model.late_count || miss_count !== model.miss_count) begin
      fail($sformatf("counts late %0d miss %0d, expected %0d %0d", late_count, miss_count,
                     model.late_count, model.miss_count));
    end
  endtask

  // Check fires against the pushed deadlines
  task automatic score_outputs();
    int unsigned fired_serial;
    int unsigned fired_deadline;
    bit fired;
    bit fired_late;
    fired = 1'b0;
    if (!ACQUIRE && trigger.valid) begin
      fired = 1'b1;
      fired_late = trigger.late;
      fired_serial = payload_serial(
          {trigger.wave, trigger.amplitude, trigger.frame_phase}
      );
      fired_deadline = 32'(ts_now);
    end
    if (ACQUIRE && acq_event.valid && acq_ready) begin
      fired = 1'b1;
      fired_late = acq_event.late;
      fired_serial = payload_serial(EVENT_PAYLOAD_W'(acq_event.payload));
      fired_deadline = acq_event.deadline;
      if (!fired_late && acq_event.deadline - Lead != 32'(ts_now)) begin
        fail($sformatf("acquire %0d left at %0d for deadline %0d", fired_serial, ts_now,
                       acq_event.deadline));
      end
    end
    if (error.valid) begin
      if (error.cause == ERR_LATE_EVENT) late_records++;
      if (error.cause == ERR_CHAIN_END) chain_records++;
    end
    if (!fired) return;
    if (fired_late) late_fires++;
    else on_time_fires++;
    if (!pushed.exists(fired_serial)) begin
      fail($sformatf("fire of unknown serial %0d", fired_serial));
      return;
    end
    if (pushed[fired_serial].cancelled) begin
      fail($sformatf("serial %0d (id %0d) fired after its cancel", fired_serial,
                     pushed[fired_serial].id));
    end
    if (pushed[fired_serial].period == 0 && pushed[fired_serial].fires != 0) begin
      fail($sformatf("one-shot serial %0d fired twice", fired_serial));
    end
    pushed[fired_serial].fires++;
    if (!fired_late) begin
      int unsigned offset = fired_deadline - pushed[fired_serial].deadline;
      bit on_grid = pushed[fired_serial].period == 0 ? offset == 0 :
          offset % pushed[fired_serial].period == 0 && !offset[31];
      if (!on_grid) begin
        fail($sformatf("serial %0d fired on time for %0d, pushed for %0d period %0d",
                       fired_serial, fired_deadline, pushed[fired_serial].deadline,
                       pushed[fired_serial].period));
      end
      if (!ACQUIRE && trigger.fine_delay != phase_t'(pushed[fired_serial].phase)) begin
        fail($sformatf("serial %0d fine delay %0d, pushed phase %0d", fired_serial,
                       trigger.fine_delay, pushed[fired_serial].phase));
      end
    end
  endtask

  // Score this cycle and step the model
  task automatic check_cycle();
    bit ready_expected;
    bit accepted;
    compare_outputs();
    score_outputs();
    ready_expected = model.push_ready(in.flush);
    if (push_ready !== ready_expected) begin
      fail($sformatf("push_ready %0b, expected %0b", push_ready, ready_expected));
    end
    accepted = in.push_valid && ready_expected;
    if (accepted) begin
      int unsigned push_serial = payload_serial(in.push.payload);
      pushed[push_serial] = '{
          id: in.push.id,
          deadline: in.push.deadline,
          phase: int'(in.push.phase),
          period: int'(in.push.period),
          push_cycle: cycle,
          fires: 0,
          cancelled: 1'b0
      };
      pushes++;
    end
    if (in.cancel_valid && !in.flush) begin
      foreach (pushed[key]) begin
        if (pushed[key].id == in.cancel_id && pushed[key].push_cycle < cycle) begin
          pushed[key].cancelled = 1'b1;
        end
      end
    end
    if (in.flush) begin
      foreach (pushed[key]) begin
        if (pushed[key].push_cycle < cycle) pushed[key].cancelled = 1'b1;
      end
    end
    model.step(in);
    if (accepted) pending_push = 1'b0;
  endtask

  // Run the checks in a process of their own, because Verilator copies the
  // body of a task into each caller and advance has about 30 callers
  event check_request;

  always @(check_request) check_cycle();

  // Drive the inputs chosen for this cycle and advance one clock
  task automatic advance();
    in.time_next = 32'(ts_next);
    time_next = in.time_next;
    late_fire = in.late_fire;
    flush = in.flush;
    push_valid = in.push_valid;
    push_event = in.push;
    cancel.valid = in.cancel_valid;
    cancel.id = in.cancel_id;
    acq_ready = in.acq_ready;
    late_clear = in.clear_late;
    miss_clear = in.clear_miss;
    #1;
    if (rst_n) ->check_request;
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > longint'(WatchdogCycles)) begin
      fail("watchdog expired");
      $finish;
    end
    ts_now = ts_next;
    ts_next = ts_now + 1;
    in.cancel_valid = 1'b0;
    in.flush = 1'b0;
    in.clear_late = 1'b0;
    in.clear_miss = 1'b0;
    if (!pending_push) in.push_valid = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) advance();
  endtask

  // Offer a push and hold it until the queue takes it
  task automatic push(byte unsigned id, int unsigned deadline, int unsigned phase,
                      int unsigned period);
    in.push = make_event(id, deadline, phase, period);
    in.push_valid = 1'b1;
    pending_push = 1'b1;
    while (pending_push) advance();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    pending_push = 1'b0;
    in.push_valid = 1'b0;
    model.reset();
    foreach (pushed[key]) pushed[key].cancelled = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      ts_now = ts_next;
      ts_next = ts_now + 1;
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  task automatic expect_value(string what, int actual, int expected);
    if (actual != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
    end
  endtask

  task automatic test_basic();
    int start_on_time = on_time_fires;
    int unsigned base = 32'(ts_now) + Lead;
    $display("test basic: one-shot events fire on their cycle");
    in.acq_ready = 1'b1;
    push(8'h10, base + 12, 0, 0);
    push(8'h11, base + 14, 3, 0);
    push(8'h12, base + 13, 5, 0);
    run(20);
    expect_value("on-time fires", on_time_fires - start_on_time, 3);
    // The shortest lead from acceptance to an on-time fire is three cycles
    in.push = make_event(8'h13, 32'(ts_now) + Lead + 3, 1, 0);
    in.push_valid = 1'b1;
    pending_push = 1'b1;
    advance();
    in.push = make_event(8'h14, 32'(ts_now) + Lead + 2, 1, 0);
    in.push_valid = 1'b1;
    pending_push = 1'b1;
    advance();
    run(10);
    expect_value("on-time fires with the shortest lead", on_time_fires - start_on_time, 4);
  endtask

  task automatic test_equal_deadlines(bit fire_late);
    int start_on_time = on_time_fires;
    int start_late = late_records;
    int unsigned deadline;
    string policy = fire_late ? "fired" : "dropped";
    $display("test equal deadlines, late events %s", policy);
    in.late_fire = fire_late;
    in.acq_ready = 1'b1;
    deadline = 32'(ts_now) + 30;
    push(8'h20, deadline, 2, 0);
    push(8'h21, deadline, 0, 0);
    push(8'h22, deadline, 0, 0);
    push(8'h23, deadline, 5, 0);
    run(40);
    expect_value("on-time fires at one deadline", on_time_fires - start_on_time, 1);
    expect_value("late records at one deadline", late_records - start_late, 3);
    in.late_fire = 1'b0;
  endtask

  task automatic test_full_queue();
    int start_on_time = on_time_fires;
    int refused = 0;
    int unsigned base;
    $display("test full queue back-pressure");
    in.acq_ready = 1'b1;
    base = 32'(ts_now) + 100;
    for (int i = 0; i < Depth + 4; i++) begin
      in.push = make_event(8'(8'h40 + i), base + 2 * i, 0, 0);
      in.push_valid = 1'b1;
      pending_push = 1'b1;
      while (pending_push) begin
        if (!push_ready) refused++;
        advance();
      end
    end
    if (refused == 0) fail("a full queue never refused a push");
    run(200);
    expect_value("on-time fires after back-pressure", on_time_fires - start_on_time, Depth + 4);
  endtask

  task automatic test_periodic_chain_end();
    int start_on_time = on_time_fires;
    int start_chain = chain_records;
    $display("test periodic events and a chain end after a forward jump");
    in.acq_ready = 1'b1;
    push(8'h30, 32'(ts_now) + Lead + 10, 1, ACQUIRE ? 48 : 7);
    run(ACQUIRE ? 48 * 5 : 7 * 10);
    if (on_time_fires - start_on_time < 5) fail("periodic event fired too rarely");
    // Jump the timestamp far ahead: the chain ends with a record
    ts_next = ts_now + 100000;
    run(20);
    expect_value("chain ends", chain_records - start_chain, 1);
    start_on_time = on_time_fires;
    run(200);
    expect_value("fires after the chain end", on_time_fires - start_on_time, 0);
  endtask

  // A cancel at each offset from two cycles before to two after a fire. The
  // fire in the cancel cycle itself still happens, and nothing fires later.
  task automatic test_cancel_at_fire();
    int unsigned period = ACQUIRE ? 48 : 10;
    $display("test cancel of a periodic identifier around its fire");
    in.acq_ready = 1'b1;
    in.late_fire = 1'b0;
    for (int offset = -2; offset <= 2; offset++) begin
      int unsigned deadline = 32'(ts_now) + 20;
      int start_miss = int'(model.miss_count);
      int start_on_time;
      push(8'h33, deadline, 4, period);
      while (32'(ts_now) != deadline + period - Lead + offset) advance();
      start_on_time = on_time_fires;
      in.cancel_valid = 1'b1;
      in.cancel_id = 8'h33;
      advance();
      run(3 * period);
      expect_value($sformatf("fires from a cancel at offset %0d", offset),
                   on_time_fires - start_on_time, offset == 0 ? 1 : 0);
      expect_value($sformatf("cancel misses at offset %0d", offset),
                   int'(model.miss_count) - start_miss, 0);
    end

    // A one-shot event on the port in the cancel cycle has fired and counts
    // as found. A cancel after that finds nothing.
    for (int offset = -2; offset <= 2; offset++) begin
      int unsigned deadline = 32'(ts_now) + 20;
      int start_miss = int'(model.miss_count);
      int start_on_time;
      push(8'h34, deadline, 4, 0);
      start_on_time = on_time_fires;
      while (32'(ts_now) != deadline - Lead + offset) advance();
      in.cancel_valid = 1'b1;
      in.cancel_id = 8'h34;
      advance();
      run(20);
      expect_value($sformatf("one-shot fires from a cancel at offset %0d", offset),
                   on_time_fires - start_on_time, offset < 0 ? 0 : 1);
      expect_value($sformatf("one-shot cancel misses at offset %0d", offset),
                   int'(model.miss_count) - start_miss, offset > 0 ? 1 : 0);
    end
  endtask

  task automatic test_flush_and_reset();
    int start_on_time;
    $display("test flush and reset in mid-traffic");
    in.acq_ready = 1'b1;
    for (int i = 0; i < 8; i++) push(8'(8'h50 + i), 32'(ts_now) + 40 + i, 0, (i % 2 != 0) ? 60 : 0);
    in.flush = 1'b1;
    advance();
    start_on_time = on_time_fires;
    run(200);
    expect_value("fires after a flush", on_time_fires - start_on_time, 0);
    for (int i = 0; i < 8; i++) push(8'(8'h58 + i), 32'(ts_now) + 30 + i, 0, (i % 2 != 0) ? 60 : 0);
    apply_reset(3);
    // Push in the first cycle after reset: the queue refuses it for one cycle
    push(8'h60, 32'(ts_now) + 20, 0, 0);
    start_on_time = on_time_fires;
    run(200);
    expect_value("fires after a reset", on_time_fires - start_on_time, 1);
  endtask

  task automatic test_acquire_ready();
    int start_late = late_records;
    int start_on_time = on_time_fires;
    int unsigned deadline;
    if (!ACQUIRE) return;
    $display("test acquire refused by the integrator");
    in.late_fire = 1'b0;
    deadline = 32'(ts_now) + 40;
    push(8'h70, deadline, 0, 0);
    while (32'(ts_now) != deadline - Lead) begin
      in.acq_ready = 1'b1;
      advance();
    end
    in.acq_ready = 1'b0;
    advance();
    in.acq_ready = 1'b1;
    run(10);
    expect_value("late records for a refused acquire", late_records - start_late, 1);
    expect_value("on-time acquires after a refusal", on_time_fires - start_on_time, 0);
    in.late_fire = 1'b1;
    start_late = late_records;
    deadline = 32'(ts_now) + 40;
    push(8'h71, deadline, 0, 0);
    while (32'(ts_now) != deadline - Lead) begin
      in.acq_ready = 1'b1;
      advance();
    end
    in.acq_ready = 1'b0;
    run(5);
    in.acq_ready = 1'b1;
    run(10);
    expect_value("late records for a held acquire", late_records - start_late, 1);
    expect_value("late acquires taken", int'(late_fires > 0), 1);
    in.late_fire = 1'b0;
  endtask

  // Push an event without waiting for later cycles
  task automatic push_now(byte unsigned id, int unsigned deadline, int unsigned phase,
                          int unsigned period);
    if (!push_ready) fail($sformatf("push of id %0h refused", id));
    in.push = make_event(id, deadline, phase, period);
    in.push_valid = 1'b1;
    pending_push = 1'b1;
    advance();
  endtask

  task automatic run_until(int unsigned at);
    while (32'(ts_now) != at) advance();
  endtask

  // A due event behind a late head that cannot leave fires on time. The
  // head here waits for the chain-end record of the periodic event before it.
  task automatic test_due_behind_chain_end();
    int unsigned periods[3] = '{2, 28, 41};
    $display("test due event behind a late head that waits for a chain end");
    in.late_fire = 1'b1;
    in.acq_ready = 1'b1;
    foreach (periods[k]) begin
      int unsigned due = 32'(ts_now) + 60;
      int start_on_time = on_time_fires;
      int start_late = late_records;
      int start_chain = chain_records;
      push(8'h80, due + Lead, 2, 0);
      run_until(due - 4);
      push_now(8'h81, due - 206 + Lead, 1, periods[k]);
      push_now(8'h82, due - 205 + Lead, 3, 0);
      run(40);
      expect_value($sformatf("on-time fires behind a chain end, period %0d", periods[k]),
                   on_time_fires - start_on_time, 1);
      expect_value($sformatf("late records behind a chain end, period %0d", periods[k]),
                   late_records - start_late, 2);
      expect_value($sformatf("chain ends, period %0d", periods[k]),
                   chain_records - start_chain, 1);
    end
    in.late_fire = 1'b0;
  endtask

  // The same behind a late head that waits for the record of a missed offer
  task automatic test_due_behind_missed_offer();
    int unsigned due;
    int start_on_time = on_time_fires;
    int start_late = late_records;
    if (!ACQUIRE) return;
    $display("test due acquire behind a late head that waits for a missed offer");
    in.late_fire = 1'b0;
    in.acq_ready = 1'b1;
    due = 32'(ts_now) + 60;
    push(8'h83, due + Lead, 0, 0);
    push(8'h84, due - 1 + Lead, 0, 0);
    run_until(due - 3);
    push_now(8'h85, due - 100 + Lead, 0, 0);
    run_until(due - 1);
    in.acq_ready = 1'b0;
    advance();
    in.acq_ready = 1'b1;
    run(20);
    expect_value("on-time acquires behind a missed offer", on_time_fires - start_on_time, 1);
    expect_value("late records behind a missed offer", late_records - start_late, 2);
  endtask

  // A head whose lateness is not known yet, after a cancel brought it
  // forward or after a forward load, does not hold back a due event
  task automatic test_due_behind_unknown_lateness();
    int unsigned due;
    int start_on_time;
    int start_late;
    $display("test due event behind a head brought forward by a cancel or a load");
    in.late_fire = 1'b1;
    in.acq_ready = 1'b1;

    // Cancel two heads in the cycle of a load that jumps over the third
    start_on_time = on_time_fires;
    start_late = late_records;
    due = 32'(ts_now) + 60;
    push(8'h86, due - 10 + Lead, 0, 0);
    push(8'h86, due - 9 + Lead, 0, 0);
    push(8'h87, due - 8 + Lead, 0, 0);
    push(8'h88, due + Lead, 4, 0);
    run_until(due - 30);
    ts_next = ts_now + 64'(32'(due - 1 - 32'(ts_now)));
    in.cancel_valid = 1'b1;
    in.cancel_id = 8'h86;
    advance();
    run(20);
    expect_value("on-time fires behind a cancel", on_time_fires - start_on_time, 1);
    expect_value("late records behind a cancel", late_records - start_late, 1);

    // Load straight into the cycle of the second event
    start_on_time = on_time_fires;
    start_late = late_records;
    due = 32'(ts_now) + 60;
    push(8'h89, due - 10 + Lead, 0, 0);
    push(8'h8a, due + Lead, 5, 0);
    run_until(due - 30);
    ts_next = ts_now + 64'(32'(due - 32'(ts_now)));
    advance();
    run(20);
    expect_value("on-time fires behind a load", on_time_fires - start_on_time, 1);
    expect_value("late records behind a load", late_records - start_late, 1);
    in.late_fire = 1'b0;
  endtask

  // A periodic acquire held at the port leaves at its take, and its chain
  // is decided there
  task automatic test_held_periodic_acquire();
    int unsigned due;
    int start_on_time;
    int start_late;
    int start_chain;
    int start_fires;
    if (!ACQUIRE) return;
    $display("test periodic acquire held at the port");
    in.late_fire = 1'b1;
    in.acq_ready = 1'b1;

    // Held past its next deadline: the chain ends at the take
    start_on_time = on_time_fires;
    start_late = late_records;
    start_chain = chain_records;
    start_fires = late_fires;
    due = 32'(ts_now) + 30;
    push(8'h64, due + Lead, 0, 60);
    run_until(due);
    in.acq_ready = 1'b0;
    run(100);
    in.acq_ready = 1'b1;
    run(150);
    expect_value("late records of a held acquire", late_records - start_late, 1);
    expect_value("chain ends of a held acquire", chain_records - start_chain, 1);
    expect_value("late takes of a held acquire", late_fires - start_fires, 1);
    expect_value("on-time takes after a held acquire", on_time_fires - start_on_time, 0);

    // Taken before its next deadline: the chain goes on
    start_on_time = on_time_fires;
    start_chain = chain_records;
    due = 32'(ts_now) + 30;
    push(8'h65, due + Lead, 0, 60);
    run_until(due);
    in.acq_ready = 1'b0;
    run(20);
    in.acq_ready = 1'b1;
    run(130);
    expect_value("on-time takes after a short hold", on_time_fires - start_on_time, 2);
    expect_value("chain ends after a short hold", chain_records - start_chain, 0);
    in.cancel_valid = 1'b1;
    in.cancel_id = 8'h65;
    advance();

    // Taken in the cycle in which another periodic acquire leaves on time
    start_on_time = on_time_fires;
    start_chain = chain_records;
    due = 32'(ts_now) + 30;
    push(8'h66, due + Lead, 0, 60);
    push(8'h67, due + 12 + Lead, 0, 60);
    run_until(due);
    in.acq_ready = 1'b0;
    run_until(due + 11);
    in.acq_ready = 1'b1;
    run(130);
    expect_value("chain ends after a take beside a fire", chain_records - start_chain, 0);
    if (on_time_fires - start_on_time < 3) fail("chains stopped after a take beside a fire");
    in.cancel_valid = 1'b1;
    in.cancel_id = 8'h66;
    advance();
    in.cancel_valid = 1'b1;
    in.cancel_id = 8'h67;
    advance();
    run(10);
    in.late_fire = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  task automatic test_random(int cycles);
    byte unsigned ids[$] = '{8'h00, 8'h01, 8'h02, 8'h03, 8'h04, 8'h05};
    $display("test random traffic for %0d cycles", cycles);
    for (int c = 0; c < cycles; c++) begin
      if (c % 25000 == 0) begin
        $display("  cycle %0d: %0d pushes, %0d on time, %0d late fires, %0d late records", c,
                 pushes, on_time_fires, late_fires, late_records);
      end
      if (!pending_push && $urandom_range(99) < 45) begin
        int choice = $urandom_range(99);
        byte unsigned id;
        int unsigned deadline;
        int unsigned period = 0;
        if (choice < 8 && !dut.checker_cancel0.outstanding_q[0]) id = WatchFirst;
        else if (choice < 16 && !dut.checker_cancel0.outstanding_q[1]) id = WatchSecond;
        else id = ids[$urandom_range(ids.size() - 1)];
        if (id != WatchFirst && id != WatchSecond && $urandom_range(99) < 20) begin
          period = ACQUIRE ? $urandom_range(400, 48) : $urandom_range(300, 20);
        end
        if ($urandom_range(99) < 10) deadline = 32'(ts_now) - $urandom_range(20);
        else deadline = 32'(ts_now) + $urandom_range(120, 1);
        in.push = make_event(id, deadline, $urandom_range(5), period);
        in.push_valid = 1'b1;
        pending_push = 1'b1;
      end
      if ($urandom_range(99) < 3) begin
        in.cancel_valid = 1'b1;
        in.cancel_id = $urandom_range(99) < 80 ? ids[$urandom_range(ids.size() - 1)] :
            ($urandom_range(1) != 0 ? WatchFirst : WatchSecond);
      end
      if ($urandom_range(999) < 2) in.flush = 1'b1;
      if ($urandom_range(999) < 5) in.late_fire = !in.late_fire;
      if ($urandom_range(99) < 10) in.acq_ready = !in.acq_ready;
      if ($urandom_range(999) < 3) in.clear_late = 1'b1;
      if ($urandom_range(999) < 3) in.clear_miss = 1'b1;
      if ($urandom_range(9999) < 5) ts_next = ts_now + 64'($urandom_range(200));
      if ($urandom_range(9999) < 5) ts_next = ts_now - 64'($urandom_range(200));
      if ($urandom_range(49999) < 2) apply_reset($urandom_range(3, 1));
      advance();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    model = new(ACQUIRE, Seq, Depth);
    errors = 0;
    cycle = 0;
    serial = 0;
    pending_push = 1'b0;
    in = '{default: '0};
    in.acq_ready = 1'b1;
    ts_now = 64'h0000_0001_ffff_ff00;
    ts_next = ts_now + 1;
    rst_n = 1'b0;
    time_next = '0;
    late_fire = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    push_event = '0;
    cancel = '0;
    acq_ready = 1'b1;
    late_clear = 1'b0;
    miss_clear = 1'b0;
    $display("event queue test, %s kind", ACQUIRE ? "acquire" : "trigger");
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    run(2);

    test_basic();
    test_equal_deadlines(1'b0);
    test_equal_deadlines(1'b1);
    test_full_queue();
    test_periodic_chain_end();
    test_cancel_at_fire();
    test_flush_and_reset();
    test_acquire_ready();
    test_due_behind_chain_end();
    test_due_behind_missed_offer();
    test_due_behind_unknown_lateness();
    test_held_periodic_acquire();
    test_random(RandomCycles);

    $display("%0d cycles, %0d checks, %0d pushes, %0d on time, %0d late fires, %0d late records, %0d chain ends",
             cycle, checks, pushes, on_time_fires, late_fires, late_records, chain_records);
    if (errors == 0) begin
      $display("PASS event queue %s", ACQUIRE ? "acquire" : "trigger");
    end else begin
      $display("FAIL event queue with %0d errors", errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Port properties on the queue
  // ---------------------------------------------------------------------------

  bind krk_event_queue krk_event_queue_checker #(
      .KIND      (KIND),
      .TIME_W    (TIME_W),
      .LOSS_BOUND(150)
  ) checker_cancel0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .watch_first_i (8'ha1),
      .watch_second_i(8'hb2),
      .watch_cancel_i(8'h00),
      .time_next_i   (time_next_i),
      .flush_i       (flush_i),
      .push_valid_i  (push_valid_i),
      .push_ready_i  (push_ready_o),
      .push_event_i  (push_event_i),
      .cancel_i      (cancel_i),
      .trigger_i     (trigger_o),
      .acq_event_i   (acq_event_o),
      .acq_ready_i   (acq_ready_i),
      .error_i       (error_o)
  );

endmodule
