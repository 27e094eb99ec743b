// Event queue reference model

// Cycle-level model of one queue, kept as a plain sorted list. Call outputs()
// for the registered outputs of the current cycle, then step() with the
// inputs of that cycle.
class krk_event_queue_model;

  typedef struct {
    int unsigned serial;
    byte unsigned id;
    int unsigned fire;
    int unsigned phase;
    int unsigned period;
    logic [krk_pkg::EVENT_PAYLOAD_W-1:0] payload;
    int unsigned next_fire;
    int unsigned deadline;
    bit go;
    bit to_port;
  } event_s;

  typedef struct {
    bit flush;
    bit late_fire;
    bit push_valid;
    krk_pkg::event_t push;
    bit cancel_valid;
    byte unsigned cancel_id;
    bit acq_ready;
    bit clear_late;
    bit clear_miss;
    int unsigned time_next;
  } inputs_s;

  bit acquire;
  int unsigned lead;
  int depth;

  event_s list[$];
  bit stage_valid;
  event_s stage;
  bit rearm_valid;
  event_s rearm;
  bit held_valid;
  bit held_taken;
  event_s held;
  bit head_late;
  bit out_of_reset;
  krk_pkg::trigger_t trigger;
  byte unsigned trigger_id;
  krk_pkg::acq_event_t acq;
  krk_pkg::error_event_t error;
  int unsigned late_count;
  int unsigned miss_count;
  krk_pkg::error_source_t source;

  function new(bit acquire_kind, int seq, int queue_depth);
    acquire = acquire_kind;
    lead = acquire_kind ? krk_pkg::ACQ_LEAD : 0;
    depth = queue_depth;
    source.unit = acquire_kind ? krk_pkg::SRC_ACQUIRE_QUEUE : krk_pkg::SRC_TRIGGER_QUEUE;
    source.index = krk_pkg::SEQ_W'(seq);
    reset();
  endfunction

  function void reset();
    list.delete();
    stage_valid = 0;
    rearm_valid = 0;
    held_valid = 0;
    held_taken = 0;
    head_late = 0;
    out_of_reset = 0;
    trigger = '0;
    trigger_id = '0;
    acq = '0;
    error = '0;
    late_count = 0;
    miss_count = 0;
  endfunction

  static function bit reached(int unsigned now, int unsigned at);
    int unsigned diff = now - at;
    return !diff[31];
  endfunction

  static function bit key_le(event_s a, event_s b);
    int unsigned diff = b.fire - a.fire;
    if (diff == 0) return a.phase <= b.phase;
    return !diff[31];
  endfunction

  function int occupancy();
    return list.size() + int'(rearm_valid) + int'(held_valid) + int'(stage_valid);
  endfunction

  function bit push_ready(bit flush);
    return out_of_reset && !flush && (!stage_valid || !rearm_valid) && occupancy() < depth;
  endfunction

  function bit head_valid();
    return list.size() != 0;
  endfunction

  function int unsigned head_deadline();
    return list.size() != 0 ? list[0].fire + lead : 0;
  endfunction

  function int unsigned head_phase();
    return list.size() != 0 ? list[0].phase : 0;
  endfunction

  function krk_pkg::error_event_t make_error(krk_pkg::error_cause_e cause, byte unsigned id,
                                            int unsigned deadline);
    krk_pkg::error_event_t record;
    record = '0;
    record.valid = 1'b1;
    record.source = source;
    record.cause = cause;
    record.detail = krk_pkg::ERROR_DETAIL_W'({id, deadline});
    return record;
  endfunction

  function void step(inputs_s in);
    int n = list.size();
    bit cancel = in.cancel_valid && !in.flush;
    bit hit[$];
    bit hit_stage;
    bit hit_rearm;
    bit hit_held;
    bit hit_out;
    bit hit_port;
    bit found;
    bit due;
    bit hold;
    bit missed;
    bit take;
    bit park;
    bit record_busy;
    bit on_time;
    bit late_pop;
    bit pop;
    bit popped;
    bit overtake;
    int overtaken;
    int due_behind;
    bit leave;
    bit leave_on_time;
    bit held_take;
    bit held_ready;
    bit held_go;
    bit transfer;
    bit insert;
    bit insert_at_head;
    bit chain_end;
    event_s head;
    event_s leaving;
    event_s insert_event;
    event_s kept[$];
    int origin[$];
    int place;
    krk_pkg::trigger_t trigger_next;
    krk_pkg::acq_event_t acq_next;
    krk_pkg::error_event_t error_next;
    bit new_rearm_valid;
    event_s new_rearm;
    bit accept;

    accept = in.push_valid && push_ready(in.flush);

    // Cancel matches
    found = 0;
    foreach (list[i]) begin
      hit.push_back(cancel && list[i].id == in.cancel_id);
      if (hit[i]) found = 1;
    end
    hit_stage = cancel && stage_valid && stage.id == in.cancel_id;
    hit_rearm = cancel && rearm_valid && rearm.id == in.cancel_id;
    hit_held = cancel && held_valid && held.id == in.cancel_id;
    hit_out = cancel && acq.valid && acq.id == in.cancel_id;
    hit_port = cancel && trigger.valid && trigger_id == in.cancel_id;
    found = found || hit_stage || hit_rearm || hit_held || hit_out || hit_port;

    // Acquire port: a late acquire waits there for the integrator, and so
    // does the re-arm of a periodic one, which is decided at the take
    hold = acquire && acq.valid && !in.acq_ready && (acq.late || in.late_fire) && !hit_out &&
        !in.flush;
    missed = acquire && acq.valid && !acq.late && !in.acq_ready && !hit_out && !in.flush;
    take = acquire && acq.valid && in.acq_ready;
    park = rearm_valid && rearm.to_port && hold;

    // The error port carries one record per cycle, so a late head waits
    // while a chain end or a missed offer writes its record, or while the
    // re-arm of a taken acquire waits for its placement
    record_busy = (rearm_valid && !rearm.go && !park) ||
        (acquire && acq.valid && !acq.late && !in.acq_ready) || (held_valid && held_taken);

    // First due event behind the head
    due_behind = 0;
    for (int i = n - 1; i >= 1; i--) begin
      if (!hit[i] && list[i].fire == in.time_next) due_behind = i;
    end

    // The head leaves on time, or late when it can
    if (n != 0) head = list[0];
    due = n != 0 && head.fire == in.time_next;
    on_time = due && !hold && !in.flush;
    late_pop = n != 0 && head_late && !due && !(in.late_fire && hold) && !in.flush && !record_busy;
    pop = on_time || late_pop;
    popped = pop && !hit[0];

    // Otherwise the first due event behind it leaves on time
    overtake = !popped && due_behind != 0 && !hold && !in.flush;
    overtaken = overtake ? due_behind : 0;
    leave = popped || overtake;
    leave_on_time = (popped && on_time) || overtake;
    if (leave) leaving = list[overtaken];

    trigger_next = '0;
    acq_next = '0;
    if (leave && (leave_on_time || in.late_fire)) begin
      if (acquire) begin
        acq_next.valid = 1;
        acq_next.late = !leave_on_time;
        acq_next.id = leaving.id;
        acq_next.deadline = leaving.fire + lead;
        acq_next.payload = leaving.payload[$bits(krk_pkg::acq_payload_t)-1:0];
      end else begin
        krk_pkg::trigger_payload_t payload = leaving.payload;
        trigger_next.valid = 1;
        trigger_next.wave = payload.wave;
        trigger_next.amplitude = payload.amplitude;
        trigger_next.frame_phase = payload.frame_phase;
        trigger_next.fine_delay = 3'(leaving.phase);
        trigger_next.late = !leave_on_time;
      end
    end else if (hold) begin
      acq_next = acq;
      acq_next.late = 1;
    end

    // Records
    chain_end = rearm_valid && !rearm.go && !park && !hit_rearm && !in.flush;
    error_next = '0;
    if (popped && late_pop) begin
      error_next = make_error(krk_pkg::ERR_LATE_EVENT, head.id, head.fire + lead);
    end else if (missed) begin
      error_next = make_error(krk_pkg::ERR_LATE_EVENT, acq.id, acq.deadline);
    end else if (chain_end) begin
      error_next = make_error(krk_pkg::ERR_CHAIN_END, rearm.id, rearm.deadline);
    end

    // Re-arm of the event that leaves. A held acquire leaves at its take,
    // and its re-arm is placed from the first cycle in which no event
    // leaves on time and no periodic event leaves.
    held_take = held_valid && !held_taken && take && !hit_held && !in.flush;
    held_ready = (held_valid && held_taken && !hit_held && !in.flush) || held_take;
    held_go = held_taken ? held.go : reached(held.fire + lead - 2, in.time_next);
    transfer = held_ready && !leave_on_time && !(leave && leaving.period != 0);
    new_rearm_valid = 0;
    if (leave && leaving.period != 0) begin
      new_rearm_valid = 1;
      new_rearm = leaving;
      new_rearm.fire = leaving.next_fire;
      new_rearm.next_fire = leaving.next_fire + leaving.period;
      new_rearm.deadline = leaving.fire + lead;
      new_rearm.go = reached(leaving.next_fire + lead - 2, in.time_next);
      new_rearm.to_port = leave_on_time || in.late_fire;
    end else if (transfer) begin
      new_rearm_valid = 1;
      new_rearm = held;
      new_rearm.go = held_go;
      new_rearm.to_port = 0;
    end

    // Insert source
    insert = 0;
    if (rearm_valid) begin
      if (rearm.go && !park && !hit_rearm && !in.flush) begin
        insert = 1;
        insert_event = rearm;
      end
    end else if (stage_valid && !hit_stage && !in.flush && n < depth) begin
      insert = 1;
      insert_event = stage;
    end

    // Remove cancelled entries and the one that leaves
    foreach (list[i]) begin
      if (!hit[i] && !(leave && i == overtaken)) begin
        kept.push_back(list[i]);
        origin.push_back(i);
      end
    end

    // Insert behind every entry with an equal or earlier key
    place = 0;
    while (place < kept.size() && key_le(kept[place], insert_event)) place++;
    insert_at_head = insert && place == 0;

    // Lateness known for the next head
    head_late = 0;
    if (insert_at_head) begin
      head_late = reached(in.time_next, insert_event.fire);
    end else if (kept.size() != 0 && origin[0] <= 1) begin
      head_late = reached(in.time_next, kept[0].fire);
    end
    if (insert) kept.insert(place, insert_event);

    // Counters
    if (in.clear_late) late_count = 0;
    else if (error_next.valid && late_count != '1) late_count++;
    if (in.clear_miss) miss_count = 0;
    else if (cancel && !found && miss_count != '1) miss_count++;

    // Stage and push
    if ((stage_valid && !rearm_valid && n < depth) || hit_stage || in.flush) stage_valid = 0;
    if (accept) begin
      stage_valid = 1;
      stage.serial = 0;
      stage.id = in.push.id;
      stage.fire = in.push.deadline - lead;
      stage.phase = int'(in.push.phase);
      stage.period = int'(in.push.period);
      stage.payload = in.push.payload;
      stage.next_fire = stage.fire + int'(in.push.period);
      stage.deadline = in.push.deadline;
      stage.go = 0;
      stage.to_port = 0;
    end

    // Held re-arm: parked while its acquire waits at the port, decided at
    // the take, cleared when it is placed
    if (park) begin
      held_valid = 1;
      held_taken = 0;
      held = rearm;
    end else if (transfer || hit_held || in.flush) begin
      held_valid = 0;
      held_taken = 0;
    end else if (held_take) begin
      held_taken = 1;
      held.go = held_go;
    end

    // Commit
    list = kept;
    rearm_valid = new_rearm_valid;
    rearm = new_rearm;
    if (trigger_next.valid) trigger_id = leaving.id;
    trigger = trigger_next;
    acq = acq_next;
    error = error_next;
    out_of_reset = 1;
    if (in.flush) begin
      list.delete();
      rearm_valid = 0;
      head_late = 0;
    end
  endfunction

endclass
