// Timed event queue

`include "krk_assert.svh"

module krk_event_queue
  import krk_pkg::*;
  import krk_event_queue_pkg::*;
#(
    parameter queue_kind_e KIND = QUEUE_TRIGGER,
    parameter int DEPTH = QUEUE_DEPTH,
    parameter int TIME_W = DEADLINE_W,
    localparam int CountWidth = $clog2(DEPTH + 1),
    localparam int CounterWidth = REG_DATA_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic           [SEQ_W-1:0] index_i,
    input  deadline_t                  time_next_i,
    input  logic                       late_fire_i,
    input  logic                       flush_i,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  event_t                     push_event_i,
    input  cancel_t                    cancel_i,
    output trigger_t                   trigger_o,
    output acq_event_t                 acq_event_o,
    input  logic                       acq_ready_i,
    output error_event_t               error_o,
    output queue_status_t              status_o,
    input  queue_control_t             control_i
);

  localparam int SlotWidth = $clog2(DEPTH);
  localparam int Stages = $clog2(DEPTH);
  localparam int PeriodWidth = (TIME_W < PERIOD_W) ? TIME_W : PERIOD_W;
  localparam int Lead = (KIND == QUEUE_ACQUIRE) ? ACQ_LEAD : 0;
  localparam int RearmMargin = 2;
  localparam int AcqPayloadWidth = $bits(acq_payload_t);
  localparam error_unit_e SourceUnit = (KIND == QUEUE_ACQUIRE) ? SRC_ACQUIRE_QUEUE : SRC_TRIGGER_QUEUE;

  `KRK_ASSERT_INIT(depth_range, DEPTH >= 2 && DEPTH <= 64)
  `KRK_ASSERT_INIT(time_width_range, TIME_W >= 6 && TIME_W <= DEADLINE_W)
  `KRK_ASSERT_INIT(acquire_payload_fits, AcqPayloadWidth <= EVENT_PAYLOAD_W)
  `KRK_ASSERT_INIT(count_fits_status, CountWidth <= QUEUE_COUNT_W)
  `KRK_ASSERT_INIT(event_fits_detail, EVENT_ID_W + DEADLINE_W <= ERROR_DETAIL_W)

  error_source_t source;

  assign source = '{unit: SourceUnit, index: index_i};

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [DEPTH-1:0] mask_t;
  typedef logic [PeriodWidth-1:0] period_t;
  typedef logic [EVENT_PAYLOAD_W-1:0] payload_t;

  // Sorted position. Only the slot number moves through the array, to keep
  // the compaction and insert multiplexers narrow.
  typedef struct packed {
    logic  valid;
    slot_t slot;
  } entry_t;

  // Key {fire, phase} and identifier of a slot. An acquire keys on its release
  // time, the deadline minus the lead.
  typedef struct packed {
    time_t     fire;
    phase_t    phase;
    event_id_t id;
  } slot_key_t;

  // A period only ever adds to a time, so it is kept modulo the time width
  typedef struct packed {
    logic     periodic;
    period_t  period;
    payload_t payload;
    time_t    next_fire;
  } slot_data_t;

  typedef struct packed {
    logic       valid;
    event_id_t  id;
    time_t      fire;
    phase_t     phase;
    slot_data_t data;
  } stage_t;

  typedef struct packed {
    logic      valid;
    logic      go;
    logic      to_port;
    slot_t     slot;
    event_id_t id;
    phase_t    phase;
    time_t     fire;
    period_t   period;
    deadline_t deadline;
  } rearm_t;

  // Serial-number compare: now is at or after the given time
  function automatic logic reached(time_t now, time_t at);
    time_t diff;
    diff = now - at;
    return !diff[TIME_W-1];
  endfunction

  // Key order: entry a sorts at or before key b
  function automatic logic key_le(time_t fire_a, phase_t phase_a, time_t fire_b, phase_t phase_b);
    time_t diff;
    diff = fire_b - fire_a;
    if (diff == '0) begin
      return phase_a <= phase_b;
    end
    return !diff[TIME_W-1];
  endfunction

  function automatic deadline_t to_deadline(time_t fire);
    return DEADLINE_W'(time_t'(fire + time_t'(Lead)));
  endfunction

  entry_t entry_q[DEPTH];
  entry_t entry_d[DEPTH];
  slot_key_t key_q[DEPTH];
  slot_data_t slot_q[DEPTH];
  mask_t used_q;
  mask_t used_d;
  stage_t stage_q;
  stage_t stage_d;
  rearm_t rearm_q;
  rearm_t rearm_d;
  rearm_t held_q;
  rearm_t held_d;
  logic held_taken_q;
  logic held_taken_d;
  logic head_late_q;
  logic head_late_d;
  logic out_of_reset_q;
  trigger_t trigger_q;
  trigger_t trigger_d;
  event_id_t trigger_id_q;
  acq_event_t acq_q;
  acq_event_t acq_d;
  error_event_t error_q;
  error_event_t error_d;
  logic [CounterWidth-1:0] late_count_q;
  logic [CounterWidth-1:0] late_count_d;
  logic [CounterWidth-1:0] miss_count_q;
  logic [CounterWidth-1:0] miss_count_d;

  time_t now_next;
  logic head_valid;
  slot_key_t head;
  slot_data_t head_data;
  time_t second_fire;
  logic [CountWidth-1:0] used_count;
  slot_t free_slot;
  logic slots_full;

  // ---------------------------------------------------------------------------
  // Cancel
  // ---------------------------------------------------------------------------

  logic cancel_valid;
  mask_t slot_cancel;
  mask_t cancel_hit;
  logic cancel_hit_stage;
  logic cancel_hit_rearm;
  logic cancel_hit_held;
  logic cancel_hit_out;
  logic cancel_hit_port;
  logic cancel_found;

  assign now_next   = time_next_i[TIME_W-1:0];
  assign head_valid = entry_q[0].valid;

  // Read the head and the entry behind it with decoded slot numbers and an
  // AND-OR tree, which maps to fewer cells than an indexed select.
  mask_t head_select;
  mask_t second_select;

  always_comb begin
    head_select = '0;
    second_select = '0;
    head_select[entry_q[0].slot] = 1'b1;
    second_select[entry_q[1].slot] = 1'b1;
  end

  always_comb begin
    head = '0;
    head_data = '0;
    second_fire = '0;
    for (int j = 0; j < DEPTH; j++) begin
      head = head | (key_q[j] & {$bits(slot_key_t) {head_select[j]}});
      head_data = head_data | (slot_q[j] & {$bits(slot_data_t) {head_select[j]}});
      second_fire = second_fire | (key_q[j].fire & {TIME_W{second_select[j]}});
    end
  end

  assign cancel_valid = cancel_i.valid && !flush_i;

  // Compare the identifier in every slot, then look up each position
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      slot_cancel[j] = key_q[j].id == cancel_i.id;
    end
    for (int i = 0; i < DEPTH; i++) begin
      cancel_hit[i] = cancel_valid && entry_q[i].valid && slot_cancel[entry_q[i].slot];
    end
  end

  assign cancel_hit_stage = cancel_valid && stage_q.valid && stage_q.id == cancel_i.id;
  assign cancel_hit_rearm = cancel_valid && rearm_q.valid && rearm_q.id == cancel_i.id;
  assign cancel_hit_held = cancel_valid && held_q.valid && held_q.id == cancel_i.id;
  assign cancel_hit_out = cancel_valid && acq_q.valid && acq_q.id == cancel_i.id;
  assign cancel_hit_port = cancel_valid && trigger_q.valid && trigger_id_q == cancel_i.id;
  assign cancel_found = |cancel_hit || cancel_hit_stage || cancel_hit_rearm || cancel_hit_held ||
      cancel_hit_out || cancel_hit_port;

  // ---------------------------------------------------------------------------
  // Fire decision for the port cycle that follows
  // ---------------------------------------------------------------------------

  logic head_due;
  logic head_on_time;
  logic late_pop;
  logic record_busy;
  logic pop;
  logic popped;
  logic out_hold;
  logic out_load;
  logic offer_missed;
  logic late_record;
  logic chain_end;
  logic rearm_go;
  logic take;
  logic park;

  // Only equality compares with the next timestamp sit in front of the
  // array update. The serial compare for lateness is registered in
  // head_late_q, so a late head leaves one cycle after it became late.
  assign head_due = head_valid && head.fire == now_next;

  if (KIND == QUEUE_ACQUIRE) begin : gen_acquire_port
    // Keep a late acquire on the port until the integrator takes it
    assign out_hold = acq_q.valid && !acq_ready_i && (acq_q.late || late_fire_i) &&
        !cancel_hit_out && !flush_i;
    assign offer_missed = acq_q.valid && !acq_q.late && !acq_ready_i && !cancel_hit_out && !flush_i;
    assign take = acq_q.valid && acq_ready_i;
  end else begin : gen_trigger_port
    logic unused_ready;
    assign unused_ready = acq_ready_i;
    assign out_hold = 1'b0;
    assign offer_missed = 1'b0;
    assign take = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Overtake: a due event passes a head that does not leave
  // ---------------------------------------------------------------------------

  mask_t slot_due;
  mask_t due_at;
  mask_t due_from;
  mask_t overtake_at;
  mask_t overtake_select;
  slot_t overtake_slot;
  slot_key_t overtaker;
  slot_data_t overtaker_data;
  logic overtake;

  // Compare every slot with the next timestamp, then look up each position
  // behind the head
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      slot_due[j] = key_q[j].fire == now_next;
    end
    due_at[0] = 1'b0;
    for (int i = 1; i < DEPTH; i++) begin
      due_at[i] = entry_q[i].valid && slot_due[entry_q[i].slot] && !cancel_hit[i];
    end
  end

  // Mark the first due position, and it and every position above it
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      overtake_at[i] = due_at[i] && !seen;
      seen = seen || due_at[i];
      due_from[i] = seen;
    end
  end

  // ---------------------------------------------------------------------------
  // Pop of the head
  // ---------------------------------------------------------------------------

  // An acquire that stays on the port has not left its queue, so its re-arm
  // is parked and decided at the take
  assign park = rearm_q.valid && rearm_q.to_port && out_hold;

  // A late pop waits while the previous pop may still write its own record,
  // so that the error port carries one record per cycle. It also waits while
  // the re-arm of a taken acquire waits to be handed over, so that held_q is
  // free again before another acquire can be parked.
  assign record_busy = (rearm_q.valid && !rearm_q.go && !park) ||
      (acq_q.valid && !acq_q.late && !acq_ready_i) || (held_q.valid && held_taken_q);
  assign head_on_time = head_due && !out_hold && !flush_i;
  assign late_pop = head_valid && head_late_q && !head_due && !(late_fire_i && out_hold) &&
      !record_busy && !flush_i;
  assign pop = head_on_time || late_pop;
  assign popped = pop && !cancel_hit[0];

  // ---------------------------------------------------------------------------
  // Event that leaves
  // ---------------------------------------------------------------------------

  // Without a pop of the head the first due event behind it leaves on time
  assign overtake = !popped && |due_at && !out_hold && !flush_i;

  always_comb begin
    overtake_slot = '0;
    for (int i = 0; i < DEPTH; i++) begin
      overtake_slot = overtake_slot | (entry_q[i].slot & {SlotWidth{overtake_at[i]}});
    end
    overtake_select = '0;
    overtake_select[overtake_slot] = 1'b1;
  end

  always_comb begin
    overtaker = '0;
    overtaker_data = '0;
    for (int j = 0; j < DEPTH; j++) begin
      overtaker = overtaker | (key_q[j] & {$bits(slot_key_t) {overtake_select[j]}});
      overtaker_data = overtaker_data | (slot_q[j] & {$bits(slot_data_t) {overtake_select[j]}});
    end
  end

  logic leave;
  logic leave_on_time;
  slot_t leave_slot;
  slot_key_t leave_key;
  slot_data_t leave_data;

  assign leave = popped || overtake;
  assign leave_on_time = (popped && head_on_time) || overtake;
  assign leave_slot = popped ? entry_q[0].slot : overtake_slot;
  assign leave_key = popped ? head : overtaker;
  assign leave_data = popped ? head_data : overtaker_data;
  assign out_load = leave && (leave_on_time || late_fire_i);
  assign late_record = popped && late_pop;

  // ---------------------------------------------------------------------------
  // Periodic re-arm, one cycle after the event leaves
  // ---------------------------------------------------------------------------

  logic held_take;
  logic held_ready;
  logic held_go;
  logic transfer;

  assign rearm_go = rearm_q.valid && rearm_q.go && !park && !cancel_hit_rearm && !flush_i;
  assign chain_end = rearm_q.valid && !rearm_q.go && !park && !cancel_hit_rearm && !flush_i;

  // Decide a parked re-arm when the integrator takes its acquire
  assign held_take = held_q.valid && !held_taken_q && take && !cancel_hit_held && !flush_i;
  assign held_ready = (held_q.valid && held_taken_q && !cancel_hit_held && !flush_i) || held_take;
  assign held_go = held_taken_q ? held_q.go : reached(
      time_t'(held_q.fire + time_t'(Lead - RearmMargin)), now_next
  );

  // Hand the decided re-arm over in a cycle in which nothing leaves on time
  // and no periodic event leaves. Its chain end then cannot meet the record
  // of a missed offer.
  assign transfer = held_ready && !leave_on_time && !(leave && leave_data.periodic);

  // The chain goes on while the next deadline is at least two cycles after
  // the timestamp that follows the leave
  always_comb begin
    rearm_d = '0;
    if (leave && leave_data.periodic) begin
      rearm_d.valid = 1'b1;
      rearm_d.go = reached(time_t'(leave_data.next_fire + time_t'(Lead - RearmMargin)), now_next);
      rearm_d.to_port = out_load;
      rearm_d.slot = leave_slot;
      rearm_d.id = leave_key.id;
      rearm_d.phase = leave_key.phase;
      rearm_d.fire = leave_data.next_fire;
      rearm_d.period = leave_data.period;
      rearm_d.deadline = to_deadline(leave_key.fire);
    end else if (transfer) begin
      rearm_d = held_q;
      rearm_d.go = held_go;
      rearm_d.to_port = 1'b0;
    end
  end

  // Park, decide and release the re-arm of a held acquire
  always_comb begin
    held_d = held_q;
    held_taken_d = held_taken_q;
    if (park) begin
      held_d = rearm_q;
      held_taken_d = 1'b0;
    end else if (transfer || cancel_hit_held || flush_i) begin
      held_d.valid = 1'b0;
      held_taken_d = 1'b0;
    end else if (held_take) begin
      held_d.go = held_go;
      held_taken_d = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Insert source: the re-arm goes first, then the staged push
  // ---------------------------------------------------------------------------

  logic      stage_go;
  logic      insert_valid;
  entry_t    insert_entry;
  slot_key_t insert_key;

  assign stage_go = stage_q.valid && !rearm_q.valid && !slots_full && !cancel_hit_stage && !flush_i;
  assign insert_valid = rearm_q.valid ? rearm_go : stage_go;

  always_comb begin
    insert_entry.valid = 1'b1;
    if (rearm_q.valid) begin
      insert_key.fire = rearm_q.fire;
      insert_key.phase = rearm_q.phase;
      insert_key.id = rearm_q.id;
      insert_entry.slot = rearm_q.slot;
    end else begin
      insert_key.fire = stage_q.fire;
      insert_key.phase = stage_q.phase;
      insert_key.id = stage_q.id;
      insert_entry.slot = free_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Sorted array: compact out cancelled entries, drop the event that leaves,
  // insert
  // ---------------------------------------------------------------------------

  mask_t slot_after;
  mask_t insert_after;
  slot_t shift_amount[DEPTH];
  entry_t level_entry[Stages+1][DEPTH];
  logic level_after[Stages+1][DEPTH];
  logic level_drop[Stages+1][DEPTH];
  slot_t level_shift[Stages+1][DEPTH];
  entry_t shifted_entry[DEPTH];
  logic shifted_after[DEPTH];
  mask_t keep_place;
  logic insert_at_head;

  // Compare every slot with the new key in parallel, then look up each position
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      slot_after[j] = key_le(key_q[j].fire, key_q[j].phase, insert_key.fire, insert_key.phase);
    end
    for (int i = 0; i < DEPTH; i++) begin
      insert_after[i] = slot_after[entry_q[i].slot];
    end
  end

  // Count the cancelled entries below each position
  always_comb begin
    slot_t removed_below;
    removed_below = '0;
    for (int i = 0; i < DEPTH; i++) begin
      shift_amount[i] = removed_below;
      removed_below   = removed_below + slot_t'(cancel_hit[i]);
    end
  end

  // Move each survivor down by its count, one binary digit per level. The
  // counts never decrease along the array, so no two survivors collide.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      level_entry[0][i] = entry_q[i];
      level_entry[0][i].valid = entry_q[i].valid && !cancel_hit[i];
      level_after[0][i] = insert_after[i];
      level_drop[0][i] = due_from[i];
      level_shift[0][i] = shift_amount[i];
    end
    for (int s = 0; s < Stages; s++) begin
      for (int i = 0; i < DEPTH; i++) begin
        slot_t upper;
        logic  from_upper;
        upper = (i + (1 << s) < DEPTH) ? slot_t'(i + (1 << s)) : slot_t'(i);
        from_upper = i + (1 << s) < DEPTH && level_entry[s][upper].valid &&
            level_shift[s][upper][s];
        if (from_upper) begin
          level_entry[s+1][i] = level_entry[s][upper];
          level_after[s+1][i] = level_after[s][upper];
          level_drop[s+1][i]  = level_drop[s][upper];
          level_shift[s+1][i] = level_shift[s][upper];
        end else begin
          level_entry[s+1][i] = level_entry[s][i];
          level_entry[s+1][i].valid = level_entry[s][i].valid && !level_shift[s][i][s];
          level_after[s+1][i] = level_after[s][i];
          level_drop[s+1][i] = level_drop[s][i];
          level_shift[s+1][i] = level_shift[s][i];
        end
      end
    end
  end

  // Drop the popped head, or the overtaker. The due positions were marked
  // before the compaction and moved with their entries.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_t above;
      above = (i + 1 < DEPTH) ? slot_t'(i + 1) : slot_t'(i);
      if (!popped && !(level_drop[Stages][i] && !out_hold)) begin
        shifted_entry[i] = level_entry[Stages][i];
        shifted_after[i] = level_after[Stages][i];
      end else if (i + 1 < DEPTH) begin
        shifted_entry[i] = level_entry[Stages][above];
        shifted_after[i] = level_after[Stages][above];
      end else begin
        shifted_entry[i] = level_entry[Stages][i];
        shifted_entry[i].valid = 1'b0;
        shifted_after[i] = 1'b0;
      end
    end
  end

  // Insert behind every entry with an equal or earlier key. The prefix AND
  // keeps the insert point a single place even for keys out of serial range.
  always_comb begin
    logic run;
    run = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      run = run && shifted_entry[i].valid && shifted_after[i];
      keep_place[i] = run;
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_t below;
      below = (i == 0) ? slot_t'(i) : slot_t'(i - 1);
      if (!insert_valid || keep_place[i]) begin
        entry_d[i] = shifted_entry[i];
      end else if (i == 0 || keep_place[below]) begin
        entry_d[i] = insert_entry;
      end else begin
        entry_d[i] = shifted_entry[below];
      end
      if (flush_i) begin
        entry_d[i].valid = 1'b0;
      end
    end
  end

  assign insert_at_head = insert_valid && !keep_place[0];

  // Lateness of the next head: known for the old head, the entry behind it
  // and the inserted entry. A head brought forward by a cancel from further
  // back is checked in its first cycle at the head.
  always_comb begin
    head_late_d = 1'b0;
    if (flush_i) begin
      head_late_d = 1'b0;
    end else if (insert_at_head) begin
      head_late_d = reached(now_next, insert_key.fire);
    end else if (!cancel_hit[0] && !popped) begin
      head_late_d = head_valid && reached(now_next, head.fire);
    end else if (!cancel_hit[1] && !(overtake && overtake_at[1])) begin
      head_late_d = entry_q[1].valid && reached(now_next, second_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  mask_t slot_free;
  mask_t slot_alloc;

  always_comb begin
    free_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!used_q[i]) begin
        free_slot = slot_t'(i);
      end
    end
  end

  assign slots_full = &used_q;
  assign used_count = CountWidth'($countones(used_q));

  always_comb begin
    slot_free = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (cancel_hit[i]) begin
        slot_free[entry_q[i].slot] = 1'b1;
      end
    end
    if (leave && !leave_data.periodic) begin
      slot_free[leave_slot] = 1'b1;
    end
    if (rearm_q.valid && !rearm_go && !park) begin
      slot_free[rearm_q.slot] = 1'b1;
    end
    if (cancel_hit_held) begin
      slot_free[held_q.slot] = 1'b1;
    end
  end

  always_comb begin
    slot_alloc = '0;
    if (stage_go) begin
      slot_alloc[free_slot] = 1'b1;
    end
  end

  assign used_d = flush_i ? '0 : (used_q & ~slot_free) | slot_alloc;

  // Write the key of an inserted entry into its slot
  always_ff @(posedge clk_i) begin
    if (insert_valid) begin
      key_q[insert_entry.slot] <= insert_key;
    end
  end

  // Write a new event's slot, or advance a re-armed slot by its period
  always_ff @(posedge clk_i) begin
    if (stage_go) begin
      slot_q[free_slot] <= stage_q.data;
    end else if (rearm_go) begin
      slot_q[rearm_q.slot].next_fire <= time_t'(rearm_q.fire + time_t'(rearm_q.period));
    end
  end

  // ---------------------------------------------------------------------------
  // Push stage
  // ---------------------------------------------------------------------------

  logic  push;
  time_t push_fire;

  assign push_ready_o = out_of_reset_q && !flush_i && (!stage_q.valid || !rearm_q.valid) &&
      ({1'b0, used_count} + (CountWidth + 1)'(stage_q.valid) < (CountWidth + 1)'(DEPTH));
  assign push = push_valid_i && push_ready_o;
  assign push_fire = time_t'(push_event_i.deadline[TIME_W-1:0] - time_t'(Lead));

  // Compute the release time and the next one when the push is taken
  always_comb begin
    stage_d = stage_q;
    if (stage_go || cancel_hit_stage || flush_i) begin
      stage_d.valid = 1'b0;
    end
    if (push) begin
      stage_d.valid = 1'b1;
      stage_d.id = push_event_i.id;
      stage_d.fire = push_fire;
      stage_d.phase = push_event_i.phase;
      stage_d.data.periodic = push_event_i.period != '0;
      stage_d.data.period = period_t'(push_event_i.period);
      stage_d.data.payload = push_event_i.payload;
      stage_d.data.next_fire = time_t'(push_fire + time_t'(push_event_i.period));
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  always_comb begin
    trigger_payload_t payload;
    payload   = trigger_payload_t'(leave_data.payload);
    trigger_d = '0;
    if (KIND == QUEUE_TRIGGER && out_load) begin
      trigger_d.valid = 1'b1;
      trigger_d.wave = payload.wave;
      trigger_d.amplitude = payload.amplitude;
      trigger_d.frame_phase = payload.frame_phase;
      trigger_d.fine_delay = leave_key.phase;
      trigger_d.late = !leave_on_time;
    end
  end

  always_comb begin
    acq_d = '0;
    if (KIND == QUEUE_ACQUIRE && out_load) begin
      acq_d.valid = 1'b1;
      acq_d.late = !leave_on_time;
      acq_d.id = leave_key.id;
      acq_d.deadline = to_deadline(leave_key.fire);
      acq_d.payload = acq_payload_t'(leave_data.payload[AcqPayloadWidth-1:0]);
    end else if (out_hold) begin
      acq_d = acq_q;
      acq_d.late = 1'b1;
    end
  end

  // One record per cycle at most: a late pop waits out a missed offer or a
  // chain end, an acquire offered on time never ends its chain, and a held
  // re-arm is handed over only in a cycle that offers nothing on time.
  always_comb begin
    error_d = '0;
    if (late_record) begin
      error_d.valid  = 1'b1;
      error_d.source = source;
      error_d.cause  = ERR_LATE_EVENT;
      error_d.detail = ERROR_DETAIL_W'({head.id, to_deadline(head.fire)});
    end else if (offer_missed) begin
      error_d.valid  = 1'b1;
      error_d.source = source;
      error_d.cause  = ERR_LATE_EVENT;
      error_d.detail = ERROR_DETAIL_W'({acq_q.id, acq_q.deadline});
    end else if (chain_end) begin
      error_d.valid  = 1'b1;
      error_d.source = source;
      error_d.cause  = ERR_CHAIN_END;
      error_d.detail = ERROR_DETAIL_W'({rearm_q.id, rearm_q.deadline});
    end
  end

  // Saturating counters, a clear wins over a same-cycle increment
  always_comb begin
    late_count_d = late_count_q;
    if (control_i.late_clear) begin
      late_count_d = '0;
    end else if (error_d.valid && late_count_q != '1) begin
      late_count_d = late_count_q + 1'b1;
    end
    miss_count_d = miss_count_q;
    if (control_i.cancel_miss_clear) begin
      miss_count_d = '0;
    end else if (cancel_valid && !cancel_found && miss_count_q != '1) begin
      miss_count_d = miss_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // Control state, ports and positions are reset. Slot keys and contents are
  // not, because a slot is used only after it has been written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DEPTH; i++) begin
        entry_q[i] <= '0;
      end
      used_q <= '0;
      stage_q <= '0;
      rearm_q <= '0;
      head_late_q <= 1'b0;
      out_of_reset_q <= 1'b0;
      trigger_q <= '0;
      trigger_id_q <= '0;
      acq_q <= '0;
      error_q <= '0;
      late_count_q <= '0;
      miss_count_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        entry_q[i] <= entry_d[i];
      end
      used_q <= used_d;
      stage_q <= stage_d;
      rearm_q <= rearm_d;
      head_late_q <= head_late_d;
      out_of_reset_q <= 1'b1;
      trigger_q <= trigger_d;
      if (trigger_d.valid) begin
        trigger_id_q <= leave_key.id;
      end
      acq_q <= acq_d;
      error_q <= error_d;
      late_count_q <= late_count_d;
      miss_count_q <= miss_count_d;
    end
  end

  // Only an acquire waits at its port
  if (KIND == QUEUE_ACQUIRE) begin : gen_held
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
        held_taken_q <= 1'b0;
      end else begin
        held_q <= held_d;
        held_taken_q <= held_taken_d;
      end
    end
  end else begin : gen_no_held
    logic unused_held;
    assign unused_held = ^{held_d, held_taken_d};
    assign held_q = '0;
    assign held_taken_q = 1'b0;
  end

  assign trigger_o = trigger_q;
  assign acq_event_o = acq_q;
  assign error_o = error_q;
  logic [CountWidth-1:0] occupancy;

  assign occupancy = used_count + CountWidth'(stage_q.valid);

  always_comb begin
    status_o = '0;
    status_o.count = QUEUE_COUNT_W'(occupancy);
    status_o.head_valid = head_valid;
    status_o.head_deadline = head_valid ? to_deadline(head.fire) : '0;
    status_o.head_phase = head_valid ? head.phase : '0;
    status_o.late_count = late_count_q;
    status_o.cancel_miss = miss_count_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic  entries_sorted;
  logic  slots_match;
  mask_t slot_owned;

  // Valid entries sit at the bottom in key order
  always_comb begin
    entries_sorted = 1'b1;
    for (int i = 0; i + 1 < DEPTH; i++) begin
      if (entry_q[i+1].valid && !(entry_q[i].valid && key_le(
              key_q[entry_q[i].slot].fire,
              key_q[entry_q[i].slot].phase,
              key_q[entry_q[i+1].slot].fire,
              key_q[entry_q[i+1].slot].phase
          ))) begin
        entries_sorted = 1'b0;
      end
    end
  end

  // Each used slot belongs to exactly one entry or to a pending re-arm
  always_comb begin
    slots_match = 1'b1;
    slot_owned  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_q[i].valid) begin
        if (slot_owned[entry_q[i].slot]) begin
          slots_match = 1'b0;
        end
        slot_owned[entry_q[i].slot] = 1'b1;
      end
    end
    if (rearm_q.valid) begin
      if (slot_owned[rearm_q.slot]) begin
        slots_match = 1'b0;
      end
      slot_owned[rearm_q.slot] = 1'b1;
    end
    if (held_q.valid) begin
      if (slot_owned[held_q.slot]) begin
        slots_match = 1'b0;
      end
      slot_owned[held_q.slot] = 1'b1;
    end
    if (slot_owned != used_q) begin
      slots_match = 1'b0;
    end
  end
`endif

  `KRK_ASSERT(entries_in_key_order, entries_sorted, clk_i, rst_ni)
  `KRK_ASSERT(slots_owned_once, slots_match, clk_i, rst_ni)
  `KRK_ASSERT(occupancy_in_range, occupancy <= CountWidth'(DEPTH), clk_i, rst_ni)
  `KRK_ASSERT(insert_has_room, !(insert_valid && shifted_entry[DEPTH-1].valid), clk_i, rst_ni)
  `KRK_ASSERT(
      one_record_per_cycle,
      !(late_record && offer_missed) && !(late_record && chain_end) && !(offer_missed && chain_end),
      clk_i, rst_ni)
  `KRK_ASSERT(pop_only_from_valid_head, !pop || head_valid, clk_i, rst_ni)
  `KRK_ASSERT(overtake_only_past_staying_head, !overtake || (head_valid && !popped), clk_i, rst_ni)
  `KRK_ASSERT(
      due_event_takes_port,
      !((head_due && !cancel_hit[0]) || |due_at) || out_hold || flush_i || out_load || late_record,
      clk_i, rst_ni)
  `KRK_ASSERT(park_finds_held_free, !park || !held_q.valid || transfer || cancel_hit_held, clk_i,
              rst_ni)
  `KRK_ASSERT(held_acquire_on_port,
              !held_q.valid || held_taken_q || (acq_q.valid && acq_q.id == held_q.id), clk_i,
              rst_ni)
  `KRK_ASSERT(stage_waits_for_rearm, !(stage_go && rearm_q.valid), clk_i, rst_ni)
  `KRK_ASSERT(no_push_while_flushing, !(push && flush_i), clk_i, rst_ni)
  `KRK_ASSERT(trigger_quiet_in_acquire_queue, KIND == QUEUE_TRIGGER || !trigger_q.valid, clk_i,
              rst_ni)
  `KRK_ASSERT(acquire_quiet_in_trigger_queue, KIND == QUEUE_ACQUIRE || !acq_q.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(push_ready_known, push_ready_o, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(trigger_valid_known, trigger_o.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(acquire_valid_known, acq_event_o.valid, clk_i, rst_ni)
  `KRK_ASSERT_KNOWN(error_valid_known, error_o.valid, clk_i, rst_ni)

  // Periodic re-arm
`ifndef SYNTHESIS
  logic  periods_kept;
  time_t rearm_fired;
  time_t held_fired;

  // Every held periodic slot keeps its next key one period on
  always_comb begin
    periods_kept = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_q[i].valid && slot_q[entry_q[i].slot].periodic &&
          slot_q[entry_q[i].slot].next_fire != time_t'(key_q[entry_q[i].slot].fire +
          time_t'(slot_q[entry_q[i].slot].period))) begin
        periods_kept = 1'b0;
      end
    end
  end

  assign rearm_fired = time_t'(rearm_q.deadline[TIME_W-1:0] - time_t'(Lead));
  assign held_fired  = time_t'(held_q.deadline[TIME_W-1:0] - time_t'(Lead));
`endif

  `KRK_ASSERT(periodic_slots_one_period_on, periods_kept, clk_i, rst_ni)
  `KRK_ASSERT(rearm_one_period_on,
              !rearm_q.valid || rearm_q.fire == time_t'(rearm_fired + time_t'(rearm_q.period)),
              clk_i, rst_ni)
  `KRK_ASSERT(held_one_period_on,
              !held_q.valid || held_q.fire == time_t'(held_fired + time_t'(held_q.period)), clk_i,
              rst_ni)

endmodule
