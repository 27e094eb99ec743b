// Event queue proof harness

`include "krk_assert.svh"

// The queue at a small depth with a narrow time, driven by free inputs under
// the assumptions that the sequencer guarantees. The properties are the
// queue's own assertions and those of the port checker. With LOADS set the
// timestamp may also jump by up to eight cycles either way, as a load does.
// The timestamp stays below a horizon, so keys never wrap around, and the
// lemmas below make every property inductive except the resolution bound of
// the acquire kind, which gets a bounded run.
module krk_event_queue_formal
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter bit ACQUIRE = 0,
    parameter int DEPTH = 4,
    parameter int TIME_W = 12,
    parameter bit LOADS = 1,
    parameter int LOSS_BOUND = 24,
    parameter int READY_GAP = 3,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      push_valid_i,
    input event_t    push_event_i,
    input cancel_t   cancel_i,
    input logic      flush_i,
    input logic      late_fire_i,
    input logic      acq_ready_i,
    input logic      late_count_clear_i,
    input logic      cancel_miss_clear_i,
    input logic      jump_i,
    input logic [3:0] jump_size_i,
    input event_id_t watch_first_i,
    input event_id_t watch_second_i,
    input event_id_t watch_cancel_i,
    input event_id_t watch_period_i
);

  localparam queue_kind_e Kind = queue_kind_e'(ACQUIRE);
  localparam int Lead = ACQUIRE ? ACQ_LEAD : 0;
  localparam int PushBehind = 2;
  localparam int PushAhead = 8;
  localparam int PeriodMin = 2 * DEPTH;
  localparam int PeriodMax = 10;
  localparam int Identifiers = 4;
  localparam int KeyMin = 16;
  localparam int KeyAhead = PushAhead + PeriodMax + 2;
  localparam int Horizon = (1 << (TIME_W - 1)) - 4 * KeyAhead;

  typedef logic [TIME_W-1:0] time_t;

  // ---------------------------------------------------------------------------
  // Time and reset
  // ---------------------------------------------------------------------------

  logic started_q = 1'b0;
  time_t now_q;
  time_t time_next;
  event_id_t watch_first_q;
  event_id_t watch_second_q;
  event_id_t watch_cancel_q;
  event_id_t watch_period_q;
  logic [1:0] ready_low_q;

  // The next cycle counts up by one, or jumps when a load is allowed
  always_comb begin
    time_next = time_t'(now_q + 1'b1);
    if (LOADS && jump_i) begin
      time_next = time_t'(now_q + {{(TIME_W - 4) {jump_size_i[3]}}, jump_size_i});
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    now_q <= time_next;
    watch_first_q <= watch_first_i;
    watch_second_q <= watch_second_i;
    watch_cancel_q <= watch_cancel_i;
    watch_period_q <= watch_period_i;
    ready_low_q <= acq_ready_i ? 2'd0 : ready_low_q + 2'd1;
  end

  // ---------------------------------------------------------------------------
  // Queue and checker
  // ---------------------------------------------------------------------------

  logic push_ready;
  trigger_t trigger;
  acq_event_t acq_event;
  error_event_t error;
  logic [CountWidth-1:0] occupancy;
  logic head_valid;
  deadline_t head_deadline;
  phase_t head_phase;
  logic [31:0] late_count;
  logic [31:0] miss_count;
  queue_status_t status;
  deadline_t time_next_wide;

  assign occupancy = CountWidth'(status.count);
  assign head_valid = status.head_valid;
  assign head_deadline = status.head_deadline;
  assign head_phase = status.head_phase;
  assign late_count = status.late_count;
  assign miss_count = status.cancel_miss;

  assign time_next_wide = DEADLINE_W'(time_next);

  krk_event_queue #(
      .KIND  (Kind),
      .DEPTH (DEPTH),
      .TIME_W(TIME_W)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .index_i            (SEQ_W'(3)),
      .time_next_i        (time_next_wide),
      .late_fire_i        (late_fire_i),
      .flush_i            (flush_i),
      .push_valid_i       (push_valid_i),
      .push_ready_o       (push_ready),
      .push_event_i       (push_event_i),
      .cancel_i           (cancel_i),
      .trigger_o          (trigger),
      .acq_event_o        (acq_event),
      .acq_ready_i        (acq_ready_i),
      .error_o            (error),
      .status_o           (status),
      .control_i          ('{late_clear: late_count_clear_i, cancel_miss_clear: cancel_miss_clear_i})
  );

  krk_event_queue_checker #(
      .KIND      (Kind),
      .TIME_W    (TIME_W),
      .LOSS_BOUND(LOSS_BOUND)
  ) port_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .watch_first_i (watch_first_i),
      .watch_second_i(watch_second_i),
      .watch_cancel_i(watch_cancel_i),
      .time_next_i   (time_next_wide),
      .flush_i       (flush_i),
      .push_valid_i  (push_valid_i),
      .push_ready_i  (push_ready),
      .push_event_i  (push_event_i),
      .cancel_i      (cancel_i),
      .trigger_i     (trigger),
      .acq_event_i   (acq_event),
      .acq_ready_i   (acq_ready_i),
      .error_i       (error)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  time_t push_fire;
  time_t push_offset;
  logic push_watched;
  logic push_legal;
  logic period_live_q;

  assign push_fire = time_t'(push_event_i.deadline[TIME_W-1:0] - time_t'(Lead));
  assign push_offset = time_t'(push_fire - time_next + time_t'(PushBehind));
  assign push_watched = push_event_i.id == watch_first_i || push_event_i.id == watch_second_i;

  // Deadlines near the timestamp, a legal period, a few identifiers and a
  // payload that holds only the identifier, in the wave field of a trigger.
  // Watched events are one-shot and one at a time.
  always_comb begin
    push_legal = push_offset <= time_t'(PushBehind + PushAhead) && push_event_i.phase < 3'd6 &&
        (push_event_i.period == '0 ||
         (push_event_i.period >= PERIOD_W'(PeriodMin) && push_event_i.period <= PERIOD_W'(PeriodMax)));
    if (push_event_i.id >= EVENT_ID_W'(Identifiers)) begin
      push_legal = 1'b0;
    end
    if (ACQUIRE && push_event_i.payload != '0) begin
      push_legal = 1'b0;
    end
    if (!ACQUIRE && push_event_i.payload != EVENT_PAYLOAD_W'({push_event_i.id, 32'b0})) begin
      push_legal = 1'b0;
    end
    if (push_watched && push_event_i.period != '0) begin
      push_legal = 1'b0;
    end
    if (push_event_i.id == watch_first_i && port_checker.outstanding_q[0]) begin
      push_legal = 1'b0;
    end
    if (push_event_i.id == watch_second_i && port_checker.outstanding_q[1]) begin
      push_legal = 1'b0;
    end
    if (push_event_i.id == watch_period_i && period_live_q) begin
      push_legal = 1'b0;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_first_i == watch_first_q);
      assume (watch_second_i == watch_second_q);
      assume (watch_cancel_i == watch_cancel_q);
      assume (watch_period_i == watch_period_q);
    end
    assume (watch_first_i != watch_second_i);
    assume (watch_period_i != watch_first_i && watch_period_i != watch_second_i);
    assume (watch_period_i < EVENT_ID_W'(Identifiers));
    assume (watch_first_i < EVENT_ID_W'(Identifiers) && watch_second_i < EVENT_ID_W'(Identifiers));
    assume (watch_cancel_i < EVENT_ID_W'(Identifiers) && cancel_i.id < EVENT_ID_W'(Identifiers));
    assume (!push_valid_i || push_legal);
    assume (!(ACQUIRE && ready_low_q >= 2'(READY_GAP) && !acq_ready_i));
    assume (now_q >= time_t'(2 * KeyMin) && now_q < time_t'(Horizon));
  end

  // ---------------------------------------------------------------------------
  // Period watch
  // ---------------------------------------------------------------------------

  // One identifier is followed from its push through every re-arm. Each fire
  // or late record must carry the expected key, which moves on by exactly
  // one period, and a chain end names the key that fired last.
  logic period_live_d;
  time_t period_expect_q;
  time_t period_expect_d;
  phase_t period_phase_q;
  phase_t period_phase_d;
  time_t period_q;
  time_t period_d;
  time_t period_first_q;
  logic period_push;
  logic period_fire;
  logic period_record;
  logic period_chain;
  logic period_cancel;
  time_t period_record_key;

  assign period_push = push_valid_i && push_ready && push_event_i.id == watch_period_i;
  assign period_cancel = cancel_i.valid && !flush_i && cancel_i.id == watch_period_i;
  assign period_record = error.valid && error.cause == ERR_LATE_EVENT &&
      error.detail[39:32] == watch_period_i;
  assign period_chain = error.valid && error.cause == ERR_CHAIN_END &&
      error.detail[39:32] == watch_period_i;
  assign period_record_key = time_t'(error.detail[TIME_W-1:0] - time_t'(Lead));

  if (ACQUIRE) begin : gen_period_acquire
    assign period_fire = acq_event.valid && acq_ready_i && !acq_event.late &&
        acq_event.id == watch_period_i;
  end else begin : gen_period_trigger
    assign period_fire = trigger.valid && !trigger.late &&
        trigger.wave[EVENT_ID_W-1:0] == watch_period_i;
  end

  // Step the expected key on each fire or late record
  always_comb begin
    period_live_d = period_live_q;
    period_expect_d = period_expect_q;
    period_phase_d = period_phase_q;
    period_d = period_q;
    if (period_fire || period_record) begin
      if (period_q != '0) begin
        period_expect_d = time_t'(period_expect_q + period_q);
      end else begin
        period_live_d = 1'b0;
      end
    end
    if (period_chain || period_cancel || flush_i) begin
      period_live_d = 1'b0;
    end
    if (period_push) begin
      period_live_d = 1'b1;
      period_expect_d = push_fire;
      period_phase_d = push_event_i.phase;
      period_d = time_t'(push_event_i.period);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_live_q <= 1'b0;
      period_expect_q <= '0;
      period_phase_q <= '0;
      period_q <= '0;
      period_first_q <= '0;
    end else begin
      period_live_q <= period_live_d;
      period_expect_q <= period_expect_d;
      period_phase_q <= period_phase_d;
      period_q <= period_d;
      if (period_push) period_first_q <= push_fire;
    end
  end

  `KRK_ASSERT(period_fire_on_key,
              !period_fire || (period_live_q && now_q == period_expect_q &&
                               (ACQUIRE || trigger.fine_delay == period_phase_q)), clk_i, rst_ni)
  `KRK_ASSERT(period_record_on_key,
              !period_record || (period_live_q && period_record_key == period_expect_q), clk_i,
              rst_ni)
  `KRK_ASSERT(period_chain_names_last_fire,
              !period_chain || (period_live_q && period_q != '0 &&
                                time_t'(period_record_key + period_q) == period_expect_q), clk_i,
              rst_ni)
  `KRK_ASSERT(period_fire_or_record, !(period_fire && period_record), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------

  begin : gen_lemmas
    localparam int Watched = 2;

    typedef struct packed {
      logic      valid;
      time_t     fire;
      phase_t    phase;
      event_id_t id;
      logic [$clog2(DEPTH)-1:0] slot;
    } entry_view_t;

    entry_view_t entry[DEPTH];
    event_id_t watch_id[Watched];
    logic keys_in_range;
    logic slots_consistent;
    logic watched_one_shot;
    logic [Watched-1:0] counts_match;
    logic [Watched-1:0] fire_times_match;
    logic [Watched-1:0] order_kept;
    logic cancel_clean;
    logic [Watched-1:0] late_offer_held;
    logic offer_rearm_goes;
    logic head_late_due;

    assign watch_id[0] = watch_first_i;
    assign watch_id[1] = watch_second_i;

    for (genvar i = 0; i < DEPTH; i++) begin : gen_view
      assign entry[i].valid = dut.entry_q[i].valid;
      assign entry[i].fire = dut.key_q[dut.entry_q[i].slot].fire;
      assign entry[i].phase = dut.key_q[dut.entry_q[i].slot].phase;
      assign entry[i].id = dut.key_q[dut.entry_q[i].slot].id;
      assign entry[i].slot = dut.entry_q[i].slot;
    end

    function automatic logic key_in_range(time_t key);
      return key >= time_t'(KeyMin) && key <= time_t'(Horizon + KeyAhead);
    endfunction

    function automatic logic [EVENT_PAYLOAD_W-1:0] payload_of(event_id_t id);
      return ACQUIRE ? '0 : EVENT_PAYLOAD_W'({id, 32'b0});
    endfunction

    // Every key lies between the lower limit and a little past the horizon
    always_comb begin
      keys_in_range = 1'b1;
      for (int i = 0; i < DEPTH; i++) begin
        if (entry[i].valid && !key_in_range(entry[i].fire)) keys_in_range = 1'b0;
      end
      if (dut.stage_q.valid && !key_in_range(dut.stage_q.fire)) keys_in_range = 1'b0;
      if (dut.rearm_q.valid && !key_in_range(dut.rearm_q.fire)) keys_in_range = 1'b0;
      if (dut.held_q.valid && !key_in_range(dut.held_q.fire)) keys_in_range = 1'b0;
    end

    // Slots hold the payload of their identifier, a legal period and the
    // next key one period on
    always_comb begin
      slots_consistent = 1'b1;
      for (int i = 0; i < DEPTH; i++) begin
        if (entry[i].valid) begin
          if (dut.slot_q[entry[i].slot].payload != payload_of(entry[i].id) ||
              dut.slot_q[entry[i].slot].next_fire !=
              time_t'(entry[i].fire + time_t'(dut.slot_q[entry[i].slot].period)) ||
              (dut.slot_q[entry[i].slot].periodic &&
               (dut.slot_q[entry[i].slot].period < time_t'(PeriodMin) ||
                dut.slot_q[entry[i].slot].period > time_t'(PeriodMax))) ||
              (!dut.slot_q[entry[i].slot].periodic && dut.slot_q[entry[i].slot].period != '0)) begin
            slots_consistent = 1'b0;
          end
        end
      end
      if (dut.stage_q.valid && (dut.stage_q.data.payload != payload_of(dut.stage_q.id) ||
          dut.stage_q.data.next_fire != time_t'(dut.stage_q.fire + time_t'(dut.stage_q.data.period)) ||
          (dut.stage_q.data.periodic &&
           (dut.stage_q.data.period < time_t'(PeriodMin) || dut.stage_q.data.period > time_t'(PeriodMax))) ||
          (!dut.stage_q.data.periodic && dut.stage_q.data.period != '0))) begin
        slots_consistent = 1'b0;
      end
      if (dut.rearm_q.valid && (dut.slot_q[dut.rearm_q.slot].payload != payload_of(dut.rearm_q.id) ||
          dut.slot_q[dut.rearm_q.slot].next_fire != dut.rearm_q.fire ||
          dut.slot_q[dut.rearm_q.slot].period != dut.rearm_q.period ||
          !dut.slot_q[dut.rearm_q.slot].periodic ||
          dut.rearm_q.period < time_t'(PeriodMin) || dut.rearm_q.period > time_t'(PeriodMax))) begin
        slots_consistent = 1'b0;
      end
      if (dut.held_q.valid && (dut.slot_q[dut.held_q.slot].payload != payload_of(dut.held_q.id) ||
          dut.slot_q[dut.held_q.slot].next_fire != dut.held_q.fire ||
          dut.slot_q[dut.held_q.slot].period != dut.held_q.period ||
          !dut.slot_q[dut.held_q.slot].periodic ||
          dut.held_q.period < time_t'(PeriodMin) || dut.held_q.period > time_t'(PeriodMax))) begin
        slots_consistent = 1'b0;
      end
    end

    // Watched identifiers are one-shot wherever they are
    always_comb begin
      watched_one_shot = 1'b1;
      for (int w = 0; w < Watched; w++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (entry[i].valid && entry[i].id == watch_id[w] && dut.slot_q[entry[i].slot].periodic) begin
            watched_one_shot = 1'b0;
          end
        end
        if (dut.stage_q.valid && dut.stage_q.id == watch_id[w] && dut.stage_q.data.periodic) begin
          watched_one_shot = 1'b0;
        end
        if (dut.rearm_q.valid && dut.rearm_q.id == watch_id[w]) watched_one_shot = 1'b0;
        if (dut.held_q.valid && dut.held_q.id == watch_id[w]) watched_one_shot = 1'b0;
        if (dut.error_q.valid && dut.error_q.cause == ERR_CHAIN_END &&
            dut.error_q.detail[39:32] == watch_id[w]) begin
          watched_one_shot = 1'b0;
        end
      end
    end

    // An outstanding watched event is in exactly one place, and the checker
    // knows its key; one watched ahead of the other stays ahead
    always_comb begin
      for (int w = 0; w < Watched; w++) begin
        int count;
        int place;
        int other_place;
        logic out_now;
        logic other_out;
        logic other_on_time;
        count = 0;
        place = -1;
        other_place = -1;
        out_now = 1'b0;
        other_out = 1'b0;
        other_on_time = 1'b0;
        fire_times_match[w] = 1'b1;
        for (int i = 0; i < DEPTH; i++) begin
          if (entry[i].valid && entry[i].id == watch_id[w]) begin
            count++;
            place = i;
            if (entry[i].fire != port_checker.fire_at_q[w] || entry[i].phase != port_checker.phase_q[w]) begin
              fire_times_match[w] = 1'b0;
            end
          end
          if (entry[i].valid && entry[i].id == watch_id[1-w]) other_place = i;
        end
        if (dut.stage_q.valid && dut.stage_q.id == watch_id[w]) begin
          count++;
          place = DEPTH;
          if (dut.stage_q.fire != port_checker.fire_at_q[w] ||
              dut.stage_q.phase != port_checker.phase_q[w]) begin
            fire_times_match[w] = 1'b0;
          end
        end
        if (dut.stage_q.valid && dut.stage_q.id == watch_id[1-w]) other_place = DEPTH;
        if (!ACQUIRE && dut.trigger_q.valid && !dut.trigger_q.late &&
            dut.trigger_q.wave[EVENT_ID_W-1:0] == watch_id[w]) begin
          count++;
          out_now = 1'b1;
          if (port_checker.fire_at_q[w] != now_q || dut.trigger_q.fine_delay != port_checker.phase_q[w]) begin
            fire_times_match[w] = 1'b0;
          end
        end
        if (ACQUIRE && dut.acq_q.valid && !dut.acq_q.late && dut.acq_q.id == watch_id[w]) begin
          count++;
          out_now = 1'b1;
          if (port_checker.fire_at_q[w] != now_q) fire_times_match[w] = 1'b0;
        end
        if (dut.error_q.valid && dut.error_q.cause == ERR_LATE_EVENT &&
            dut.error_q.detail[39:32] == watch_id[w]) begin
          count++;
          out_now = 1'b1;
          if (time_t'(dut.error_q.detail[TIME_W-1:0] - time_t'(Lead)) != port_checker.fire_at_q[w]) begin
            fire_times_match[w] = 1'b0;
          end
        end
        if ((!ACQUIRE && dut.trigger_q.valid && !dut.trigger_q.late &&
             dut.trigger_q.wave[EVENT_ID_W-1:0] == watch_id[1-w]) ||
            (ACQUIRE && dut.acq_q.valid && !dut.acq_q.late && dut.acq_q.id == watch_id[1-w])) begin
          other_on_time = 1'b1;
        end
        if (other_on_time || (dut.error_q.valid && dut.error_q.cause == ERR_LATE_EVENT &&
                              dut.error_q.detail[39:32] == watch_id[1-w])) begin
          other_out = 1'b1;
        end
        counts_match[w] = count == int'(port_checker.outstanding_q[w]);
        order_kept[w] = !port_checker.ahead_q[w] ||
            (port_checker.outstanding_q[0] && port_checker.outstanding_q[1] &&
             !(other_out && !out_now && !(other_on_time && port_checker.fire_at_q[w] != now_q)) &&
             !(!out_now && !other_out && other_place < place) &&
             port_checker.fire_at_q[w] <= port_checker.fire_at_q[1-w] &&
             (port_checker.fire_at_q[w] != port_checker.fire_at_q[1-w] ||
              port_checker.phase_q[w] <= port_checker.phase_q[1-w]));
        late_offer_held[w] = !port_checker.late_offer_q[w] ||
            (dut.acq_q.valid && dut.acq_q.late && dut.acq_q.id == watch_id[w]);
      end
    end

    // Nothing of a cancelled identifier is left
    always_comb begin
      cancel_clean = 1'b1;
      if (port_checker.cancelled_q) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (entry[i].valid && entry[i].id == watch_cancel_i) cancel_clean = 1'b0;
        end
        if (dut.stage_q.valid && dut.stage_q.id == watch_cancel_i) cancel_clean = 1'b0;
        if (dut.rearm_q.valid && dut.rearm_q.id == watch_cancel_i) cancel_clean = 1'b0;
        if (dut.held_q.valid && dut.held_q.id == watch_cancel_i) cancel_clean = 1'b0;
        if (dut.trigger_q.valid && dut.trigger_q.wave[EVENT_ID_W-1:0] == watch_cancel_i) cancel_clean = 1'b0;
        if (dut.acq_q.valid && dut.acq_q.id == watch_cancel_i) cancel_clean = 1'b0;
        if (dut.error_q.valid && dut.error_q.detail[39:32] == watch_cancel_i) cancel_clean = 1'b0;
      end
    end

    assign offer_rearm_goes = !(dut.acq_q.valid && !dut.acq_q.late && dut.rearm_q.valid) ||
        dut.rearm_q.go;

    // A parked re-arm belongs to the late acquire on the port
    logic held_on_port;

    assign held_on_port = !dut.held_q.valid || dut.held_taken_q ||
        (dut.acq_q.valid && dut.acq_q.late && dut.acq_q.id == dut.held_q.id &&
         dut.acq_q.deadline == dut.held_q.deadline);

    // The period watch is held in one place at most, with the expected key,
    // or one period on while its fire or record is on the port
    logic period_out_now;
    logic period_chain_now;
    logic period_held_ok;
    int period_held;

    logic period_trigger_now;
    logic period_offer_now;
    logic period_record_now;
    logic period_port_ok;

    assign period_trigger_now = !ACQUIRE && dut.trigger_q.valid && !dut.trigger_q.late &&
        dut.trigger_q.wave[EVENT_ID_W-1:0] == watch_period_i;
    assign period_offer_now = ACQUIRE && dut.acq_q.valid && !dut.acq_q.late &&
        dut.acq_q.id == watch_period_i;
    assign period_record_now = dut.error_q.valid && dut.error_q.cause == ERR_LATE_EVENT &&
        dut.error_q.detail[39:32] == watch_period_i;
    assign period_out_now = period_trigger_now || period_offer_now || period_record_now;

    // One fire or record at a time, on the expected key
    assign period_port_ok = 32'(period_trigger_now) + 32'(period_offer_now) +
        32'(period_record_now) <= 1 &&
        (!period_trigger_now || (now_q == period_expect_q &&
                                 dut.trigger_q.fine_delay == period_phase_q)) &&
        (!period_offer_now ||
         time_t'(dut.acq_q.deadline[TIME_W-1:0] - time_t'(Lead)) == period_expect_q) &&
        (!period_record_now ||
         time_t'(dut.error_q.detail[TIME_W-1:0] - time_t'(Lead)) == period_expect_q);
    assign period_chain_now = dut.error_q.valid && dut.error_q.cause == ERR_CHAIN_END &&
        dut.error_q.detail[39:32] == watch_period_i;

    always_comb begin
      time_t want;
      want = period_out_now ? time_t'(period_expect_q + period_q) : period_expect_q;
      period_held = 0;
      period_held_ok = 1'b1;
      for (int i = 0; i < DEPTH; i++) begin
        if (entry[i].valid && entry[i].id == watch_period_i) begin
          period_held++;
          if (entry[i].fire != want || entry[i].phase != period_phase_q ||
              dut.slot_q[entry[i].slot].period != period_q ||
              dut.slot_q[entry[i].slot].periodic != (period_q != '0)) begin
            period_held_ok = 1'b0;
          end
        end
      end
      if (dut.stage_q.valid && dut.stage_q.id == watch_period_i) begin
        period_held++;
        if (dut.stage_q.fire != want || dut.stage_q.phase != period_phase_q ||
            dut.stage_q.data.period != period_q ||
            dut.stage_q.data.periodic != (period_q != '0)) begin
          period_held_ok = 1'b0;
        end
      end
      if (dut.rearm_q.valid && dut.rearm_q.id == watch_period_i) begin
        period_held++;
        if (dut.rearm_q.fire != want || dut.rearm_q.phase != period_phase_q ||
            dut.rearm_q.period != period_q ||
            time_t'(dut.rearm_q.deadline[TIME_W-1:0] - time_t'(Lead) + period_q) != want ||
            (!period_out_now && dut.rearm_q.to_port)) begin
          period_held_ok = 1'b0;
        end
      end
      if (dut.held_q.valid && dut.held_q.id == watch_period_i) begin
        period_held++;
        if (dut.held_q.fire != want || dut.held_q.phase != period_phase_q ||
            dut.held_q.period != period_q ||
            time_t'(dut.held_q.deadline[TIME_W-1:0] - time_t'(Lead) + period_q) != want) begin
          period_held_ok = 1'b0;
        end
      end
      if (period_held > 1) period_held_ok = 1'b0;
      if (!period_live_q && (period_held != 0 || period_out_now || period_chain_now)) begin
        period_held_ok = 1'b0;
      end
      if (period_live_q && period_held == 0 && !period_chain_now &&
          !(period_out_now && period_q == '0)) begin
        period_held_ok = 1'b0;
      end
      if (period_out_now && period_q == '0 && period_held != 0) begin
        period_held_ok = 1'b0;
      end
      if (period_chain_now && (period_held != 0 || period_out_now || period_q == '0)) begin
        period_held_ok = 1'b0;
      end
    end

    `KRK_ASSERT(lemma_period_held, period_held_ok, clk_i, rst_ni)
    `KRK_ASSERT(lemma_period_port, !period_live_q || period_port_ok, clk_i, rst_ni)

    // A head marked late is due
    assign head_late_due = !dut.head_late_q || (entry[0].valid && entry[0].fire <= now_q);

    `KRK_ASSERT(lemma_keys_in_range, keys_in_range, clk_i, rst_ni)
    `KRK_ASSERT(lemma_slots_consistent, slots_consistent, clk_i, rst_ni)
    `KRK_ASSERT(lemma_watched_one_shot, watched_one_shot, clk_i, rst_ni)
    `KRK_ASSERT(lemma_counts_match, &counts_match, clk_i, rst_ni)
    `KRK_ASSERT(lemma_fire_times_match, &fire_times_match, clk_i, rst_ni)
    `KRK_ASSERT(lemma_order_kept, &order_kept, clk_i, rst_ni)
    `KRK_ASSERT(lemma_cancel_clean, cancel_clean, clk_i, rst_ni)
    `KRK_ASSERT(lemma_late_offer_held, &late_offer_held, clk_i, rst_ni)
    `KRK_ASSERT(lemma_offer_rearm_goes, offer_rearm_goes, clk_i, rst_ni)
    `KRK_ASSERT(lemma_held_on_port, held_on_port, clk_i, rst_ni)
    `KRK_ASSERT(lemma_head_late_due, head_late_due, clk_i, rst_ni)
    `KRK_ASSERT(lemma_checker_time, !port_checker.time_known_q || port_checker.now_q == now_q, clk_i,
                rst_ni)
  end

  // ---------------------------------------------------------------------------
  // Lemmas for the resolution bound
  // ---------------------------------------------------------------------------

  // Every held event carries a wait budget: its lateness plus the cycles that
  // can still pass before it leaves the array must stay below the bound. They
  // are written for the setting of the bound, without loads and with a ready
  // integrator, and close the induction for the trigger kind only.
  if (!LOADS && (!ACQUIRE || READY_GAP == 0)) begin : gen_wait
    localparam int Watched = 2;
    localparam int Budget = LOSS_BOUND - 1;
    localparam int Items = DEPTH + 2;
    localparam int StageItem = DEPTH;
    localparam int RearmItem = DEPTH + 1;
    localparam int SimItems = DEPTH + 1;
    localparam int RunSteps = ACQUIRE ? 12 : 8;
    localparam int KeyLead = PeriodMax;
    localparam int KeyLag = 16;

    // Offsets from the timestamp, exact while the keys stay near it
    typedef logic signed [7:0] span_t;

    logic [Items-1:0] item_valid;
    time_t item_fire[Items];
    phase_t item_phase[Items];
    logic item_periodic[Items];
    span_t item_lateness[Items];
    span_t item_cost[Items];
    logic [Items-1:0] item_kept;
    logic [Items-1:0] item_near;
    logic [Watched-1:0] overdue_kept;
    logic head_stalled;
    logic rearm_go_kept;
    span_t free_slots;
    span_t stage_cost;

    function automatic logic key_lt(time_t fire_a, phase_t phase_a, time_t fire_b, phase_t phase_b);
      return fire_a < fire_b || (fire_a == fire_b && phase_a < phase_b);
    endfunction

    // Collect the array, the push stage and a re-arm that goes on
    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        item_valid[i] = dut.entry_q[i].valid;
        item_fire[i] = dut.key_q[dut.entry_q[i].slot].fire;
        item_phase[i] = dut.key_q[dut.entry_q[i].slot].phase;
        item_periodic[i] = dut.slot_q[dut.entry_q[i].slot].periodic;
      end
      item_valid[StageItem] = dut.stage_q.valid;
      item_fire[StageItem] = dut.stage_q.fire;
      item_phase[StageItem] = dut.stage_q.phase;
      item_periodic[StageItem] = dut.stage_q.data.periodic;
      item_valid[RearmItem] = dut.rearm_q.valid && dut.rearm_q.go;
      item_fire[RearmItem] = dut.rearm_q.fire;
      item_phase[RearmItem] = dut.rearm_q.phase;
      item_periodic[RearmItem] = 1'b1;
    end

    assign head_stalled = dut.entry_q[0].valid && item_fire[0] <= now_q &&
        (dut.record_busy || !dut.head_late_q);
    assign free_slots = span_t'(DEPTH) - span_t'(occupancy);

    // Follow the periodic events that hold the staged push back. Each of
    // them leaves as soon as it is due, which makes the wait no shorter. A
    // one-shot event is left out, because a cancel can take it away.
    always_comb begin
      span_t fire[SimItems];
      phase_t phase[SimItems];
      span_t period[SimItems];
      logic [4:0] order[SimItems];
      logic [3:0] ready_at[SimItems];
      logic live[SimItems];
      logic blocked;
      logic busy;
      logic done;
      span_t run;
      span_t stage_fire;
      span_t rest;
      span_t tail_stall;

      stage_fire = span_t'(item_fire[StageItem] - now_q);
      for (int i = 0; i < DEPTH; i++) begin
        live[i] = item_valid[i] && item_periodic[i];
        fire[i] = span_t'(item_fire[i] - now_q);
        phase[i] = item_phase[i];
        period[i] = span_t'(dut.slot_q[dut.entry_q[i].slot].period);
        order[i] = 5'(i);
        ready_at[i] = '0;
      end
      live[DEPTH] = item_valid[RearmItem];
      fire[DEPTH] = span_t'(item_fire[RearmItem] - now_q);
      phase[DEPTH] = item_phase[RearmItem];
      period[DEPTH] = span_t'(dut.rearm_q.period);
      order[DEPTH] = 5'(DEPTH);
      ready_at[DEPTH] = 4'd1;
      blocked = dut.rearm_q.valid;
      busy = dut.record_busy || !dut.head_late_q;
      done = 1'b0;
      run = '0;
      tail_stall = '0;

      for (int t = 0; t < RunSteps; t++) begin
        logic found;
        logic [2:0] head;
        span_t head_fire;
        phase_t head_phase;
        logic [4:0] head_order;
        span_t head_period;
        logic due;
        logic goes;
        logic behind;

        // Find the head among the events in the array
        found = 1'b0;
        head = '0;
        head_fire = '0;
        head_phase = '0;
        head_order = '0;
        head_period = '0;
        for (int i = 0; i < SimItems; i++) begin
          if (live[i] && ready_at[i] <= 4'(t) &&
              (!found || fire[i] < head_fire || (fire[i] == head_fire && phase[i] < head_phase) ||
               (fire[i] == head_fire && phase[i] == head_phase && order[i] < head_order))) begin
            found = 1'b1;
            head = 3'(i);
            head_fire = fire[i];
            head_phase = phase[i];
            head_order = order[i];
            head_period = period[i];
          end
        end
        due = found && head_fire <= span_t'(t + 1) && !(head_fire <= span_t'(t) && busy);

        // A due event behind a late head that waits leaves in its place
        if (found && !due) begin
          logic passing;
          passing = 1'b0;
          for (int i = 0; i < SimItems; i++) begin
            if (live[i] && ready_at[i] <= 4'(t) && fire[i] == span_t'(t + 1) &&
                (!passing || phase[i] < head_phase ||
                 (phase[i] == head_phase && order[i] < head_order))) begin
              passing = 1'b1;
              due = 1'b1;
              head = 3'(i);
              head_fire = fire[i];
              head_phase = phase[i];
              head_order = order[i];
              head_period = period[i];
            end
          end
        end
        goes = head_fire + head_period + span_t'(Lead - 2) >= span_t'(t + 1);
        behind = head_fire > stage_fire ||
            (head_fire == stage_fire && head_phase > item_phase[StageItem]);

        // A chain end in the cycle the push goes in stalls it once
        if (!blocked && !done) begin
          done = 1'b1;
          if (due && !goes && behind) tail_stall = span_t'(1);
        end

        // Pop the head while the stage waits, and place its re-arm
        if (!done) begin
          run = run + span_t'(1);
          blocked = due;
          busy = due && !goes;
          for (int i = 0; i < SimItems; i++) begin
            if (due && head == 3'(i)) begin
              if (goes) begin
                fire[i] = head_fire + head_period;
                order[i] = 5'(SimItems + t);
                ready_at[i] = 4'(t + 2);
              end else begin
                live[i] = 1'b0;
              end
            end
          end
        end
      end

      // Count the events still ahead when the push goes in
      rest = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (item_valid[i] && !item_periodic[i] &&
            !key_lt(item_fire[StageItem], item_phase[StageItem], item_fire[i], item_phase[i])) begin
          rest = rest + span_t'(1);
        end
      end
      for (int i = 0; i < SimItems; i++) begin
        if (live[i] && (fire[i] < stage_fire ||
                        (fire[i] == stage_fire && phase[i] <= item_phase[StageItem]))) begin
          rest = rest + span_t'(2);
        end
      end

      // A run past the last step fails the lemma
      stage_cost = run + span_t'(1) + rest + tail_stall + (done ? span_t'(0) : span_t'(RunSteps));
    end

    // Bound the cycles until each held event leaves the array. An event
    // ahead costs one cycle, and a periodic one a second for its chain end or
    // its re-arm.
    always_comb begin
      for (int x = 0; x < Items; x++) begin
        span_t cost;
        cost = x == StageItem ? stage_cost : span_t'(head_stalled);
        item_lateness[x] = span_t'(now_q - item_fire[x]);

        // Add the array entries ahead
        if (x != StageItem) begin
          for (int i = 0; i < DEPTH; i++) begin
            if (item_valid[i] && (x < DEPTH ? i < x :
                                  !key_lt(item_fire[x], item_phase[x], item_fire[i], item_phase[i]))) begin
              cost = cost + span_t'(1) + span_t'(item_periodic[i]);
            end
          end
        end

        // Add the staged push and the re-arm when they sort ahead
        if (x != StageItem && item_valid[StageItem] &&
            key_lt(item_fire[StageItem], item_phase[StageItem], item_fire[x], item_phase[x])) begin
          cost = cost + span_t'(1) + span_t'(item_periodic[StageItem]);
        end
        if (x < DEPTH && item_valid[RearmItem] &&
            key_lt(item_fire[RearmItem], item_phase[RearmItem], item_fire[x], item_phase[x])) begin
          cost = cost + span_t'(2);
        end
        if (x == RearmItem) cost = cost + span_t'(1);

        // Add pushes that can still sort ahead
        if (item_lateness[x] <= span_t'(1)) cost = cost + span_t'(2) * free_slots;

        item_cost[x] = cost;
        item_kept[x] = !item_valid[x] || item_lateness[x] + cost <= span_t'(Budget);
        item_near[x] = !item_valid[x] || (item_fire[x] <= time_t'(now_q + time_t'(KeyLead)) &&
                                          time_t'(item_fire[x] + time_t'(KeyLag)) >= now_q);
      end
    end

    // Count the overdue cycles of a watched event from its key
    always_comb begin
      for (int w = 0; w < Watched; w++) begin
        int lateness;
        lateness = int'(now_q) - int'(port_checker.fire_at_q[w]);
        overdue_kept[w] = !port_checker.outstanding_q[w] ||
            int'(port_checker.overdue_q[w]) <= (lateness > 0 ? lateness : 0);
      end
    end

    assign rearm_go_kept = !dut.rearm_q.valid ||
        dut.rearm_q.go == (time_t'(dut.rearm_q.fire + time_t'(Lead - 2)) >= now_q);

    `KRK_ASSERT(lemma_wait_within_budget, &item_kept, clk_i, rst_ni)
    `KRK_ASSERT(lemma_wait_keys_near, &item_near, clk_i, rst_ni)
    `KRK_ASSERT(lemma_wait_overdue_from_key, &overdue_kept, clk_i, rst_ni)
    `KRK_ASSERT(lemma_wait_rearm_go, rearm_go_kept, clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  `KRK_COVER(cover_full, occupancy == CountWidth'(DEPTH), clk_i, rst_ni)
  `KRK_COVER(cover_late_record, error.valid && error.cause == ERR_LATE_EVENT, clk_i, rst_ni)
  `KRK_COVER(cover_chain_end, error.valid && error.cause == ERR_CHAIN_END, clk_i, rst_ni)
  `KRK_COVER(cover_period_refire,
             period_fire && period_q != '0 && period_expect_q != period_first_q, clk_i, rst_ni)
  `KRK_COVER(cover_overtake, dut.overtake, clk_i, rst_ni)

  if (ACQUIRE) begin : gen_acquire_cover
    `KRK_COVER(cover_held_rearm_decided, dut.held_take, clk_i, rst_ni)
  end

endmodule
