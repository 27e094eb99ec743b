// Reference model: sequencers, event queues, router and barrier

#include <algorithm>
#include <cstdio>

#include "../asm.h"
#include "../records.h"
#include "impl.h"

namespace krk::model {

namespace {

uint64_t bits(uint64_t word, unsigned msb, unsigned lsb) {
  unsigned width = msb - lsb + 1;
  return (word >> lsb) & ((uint64_t{1} << width) - 1);
}

std::string where(const Sequencer& s) {
  char text[64];
  std::snprintf(text, sizeof text, "sequencer %u pc %u", s.index, s.pc);
  return text;
}

}  // namespace

// Start

void Chip::Impl::start_sequencer(Sequencer& s) {
  if (!timebase.known) fail("sequencer " + std::to_string(s.index) + " started before the timestamp is aligned");
  s.state = SEQ_RUNNING;
  s.pc = s.start_pc;
  s.cursor = now_ts();
  s.cursor_phase = 0;
  s.cursor_slack = 0;
  s.frames.fill(0);
  s.stalled_push.reset();
  s.stalled_cancel.reset();
  s.issue_first = s.issue_last = cycle + kStartToExecute;
  note("sequencer " + std::to_string(s.index) + " starts at pc " + std::to_string(s.pc));
}

// START and STOP pulses act on the state at the start of the cycle. A start
// is taken only in IDLE or DONE with the software reset not in force, which
// leaves out the cycle in RESET after a release. STOP ends a running program
// at once, and its done status and cause follow two cycles later.
void Chip::Impl::start_and_stop(uint32_t starts, uint32_t stops) {
  while (!stop_done.empty() && stop_done.front().cycle <= cycle) {
    collector.done_status |= 1u << stop_done.front().sequencer;
    raise_irq(1);
    stop_done.pop_front();
  }

  for (Sequencer& s : sequencers) {
    uint32_t bit = 1u << s.index;
    bool startable = (s.state == SEQ_IDLE || s.state == SEQ_DONE) && !s.soft_reset;
    if ((stops & bit) && is_running(s)) {
      s.state = SEQ_DONE;
      stop_done.push_back(StopDone{cycle + 2, s.index});
      note("sequencer " + std::to_string(s.index) + " stopped");
    }
    if (!(starts & bit)) continue;
    if (startable) {
      start_sequencer(s);
    } else {
      note("sequencer " + std::to_string(s.index) + " misses a start pulse in state " + std::to_string(s.state));
    }
  }
}

// Clear a sequencer and flush its queues in every cycle of a held software
// reset, and bring a released one to IDLE
void Chip::Impl::step_soft_resets() {
  for (Sequencer& s : sequencers) {
    if (s.soft_reset && cycle >= s.flush_from) {
      reset_sequencer(s);
      s.state = SEQ_RESET;
    } else if (!s.soft_reset && s.state == SEQ_RESET && cycle >= s.idle_from) {
      s.state = SEQ_IDLE;
    }
  }
}

// Queues

void Chip::Impl::insert(Queue& queue, const Event& event) {
  uint32_t now = now32();
  auto before = [&](const Event& a, const Event& b) {
    int32_t da = serial_difference(a.deadline, now);
    int32_t db = serial_difference(b.deadline, now);
    if (da != db) return da < db;
    if (a.phase != b.phase) return a.phase < b.phase;
    return a.order < b.order;
  };
  auto position = std::upper_bound(queue.entries.begin(), queue.entries.end(), event, before);
  queue.entries.insert(position, event);
}

void Chip::Impl::report_late(Sequencer& s, Queue& queue, const Event& event, unsigned cause, uint32_t deadline) {
  queue.late_count = saturating_increment(queue.late_count);
  unsigned source = (queue.acquire ? SOURCE_ACQUIRE_QUEUE : SOURCE_TRIGGER_QUEUE) + s.index;
  raise_error(source, cause, (uint64_t{event.id & 0xff} << 32) | deadline);
  raise_irq(4);
  note(std::string(queue.acquire ? "acquire" : "trigger") + " event id " + std::to_string(event.id) + " of sequencer " +
       std::to_string(s.index) + (cause == CAUSE_CHAIN_END ? " ends its chain" : " is late"));
}

// Re-arms a periodic event that left, placed in the cycle after the pop and
// decided from ready on, or ends its chain when the next deadline is less
// than two cycles after the timestamp it is measured from. A trigger
// measures from its port cycle and a dropped or taken event from the cycle
// after it left, which the model may know only to a range. The queue keeps
// the placement cycle before it compares the deadline, so a chain end holds
// back a taken event as a re-arm does. Returns whether the chain ended.
bool Chip::Impl::rearm(Sequencer& s, Queue& queue, const Event& event, uint64_t ready, uint64_t ready_last,
                       uint32_t from_first, uint32_t from_last) {
  if (event.period == 0) return false;
  Event next = event;
  next.deadline = event.deadline + event.period;
  next.late = false;
  next.unreported = false;
  next.drop = false;
  next.order = ++order;
  next.ready = ready;
  next.ready_last = ready_last;
  bool ends = serial_difference(next.deadline, from_last) < 2;
  if (ends != (serial_difference(next.deadline, from_first) < 2)) {
    fail("sequencer " + std::to_string(s.index) + ": " + (queue.acquire ? "acquire" : "trigger") + " id " +
         std::to_string(event.id) + " is measured from timestamps " + std::to_string(from_first) + " to " +
         std::to_string(from_last) + ", so whether its chain ends is not fixed");
  }
  delay_pushes(queue, ready - 2, ready_last - 2);
  if (ends) {
    report_late(s, queue, event, CAUSE_CHAIN_END, event.deadline);
    return true;
  }

  // A load in the placement cycle that takes the timestamp past the next
  // key jumps over it, so the event is late even when a load in the next
  // cycle brings the timestamp back before the key
  uint32_t key = queue.acquire ? next.deadline - kAcqLead : next.deadline;
  uint64_t placed = ready - 1;
  bool jumped = ready == ready_last && timebase.loads_between(placed - 1, placed) > 0 &&
                serial_difference(key, static_cast<uint32_t>(timebase.at(placed))) < 0;
  if (jumped) {
    next.late = true;
    next.unreported = true;
    next.drop = !s.late_fire;
  }
  insert(queue, next);
  return false;
}

// A kept placement cycle goes before an event taken in the cycle before, so
// that event waits one cycle. The queue takes nothing while a taken event
// waits, so the next push stays in the push buffer for a cycle, and each
// push taken right behind it is taken and placed a cycle later. A placed
// event is decided at the head two cycles after its placement. Takes that
// the model hands over later meet the kept cycle in hand_over.
void Chip::Impl::delay_pushes(Queue& queue, uint64_t placed_first, uint64_t placed_last) {
  uint64_t blocked_first = placed_first;
  uint64_t blocked_last = placed_last;
  bool stage_waits = false;
  for (Take& take : queue.takes) {
    if (take.place_last < placed_first) continue;
    uint64_t first = take.place_first;
    uint64_t last = take.place_last;
    if (first > blocked_last || last < blocked_first) break;

    // Move the placement, and the take of an event refused in that cycle
    bool exact = first == last && blocked_first == blocked_last;
    if (exact) take.place_first += 1;
    take.place_last += 1;
    if (exact && take.take_first >= placed_first) take.take_first += 1;
    if (take.take_last >= placed_first) take.take_last += 1;
    queue.last_take = std::max(queue.last_take, take.take_first);
    queue.last_take_late = std::max(queue.last_take_late, take.take_last);
    stage_waits = true;

    // Decide the event at the head from its new placement
    for (Event& event : queue.entries) {
      if (event.order != take.order) continue;
      event.ready = take.place_first + 2;
      event.ready_last = take.place_last + 2;
    }
    blocked_first = std::max(blocked_first, first) + 1;
    blocked_last = last + 1;
  }

  // Take nothing in the kept cycle while an event waits
  if (stage_waits) {
    queue.take_from = std::max(queue.take_from, placed_first + 1);
    queue.take_from_late = std::max(queue.take_from_late, placed_last + 1);
  }

  // Keep the cycle for later takes, and forget cycles kept long ago
  queue.holds.push_back(Hold{placed_first, placed_last});
  while (!queue.holds.empty() && queue.holds.front().last + kTakeHistory < cycle) queue.holds.pop_front();
}

// Expect a trigger of the event at the port within a range of cycles
void Chip::Impl::expect_trigger(const Sequencer& s, const Event& event, bool late, uint64_t first,
                                uint64_t last) {
  ExpectedTrigger trigger;
  trigger.port = s.index;
  trigger.wave = event.wave;
  trigger.amplitude = event.amplitude;
  trigger.frame_phase = event.frame_phase;
  trigger.fine_delay = event.phase;
  trigger.id = event.id;
  trigger.late = late;
  trigger.first = first;
  trigger.last = last;
  triggers.push_back(trigger);
  note("expect trigger " + trigger.str());
}

// Latest port cycle of a late pop that the model makes in this cycle. It is
// later only when the push or the pop before it is known to a range.
uint64_t Chip::Impl::push_port_last(const Queue& queue, const Event& head) const {
  return std::max({cycle, head.ready_last, queue.last_leave_late + 1});
}

// The head is the first entry placed by now, counting a push known to a
// range from its earliest cycle. A late push that is not placed yet stands in
// no other entry's way.
std::vector<Event>::iterator Chip::Impl::head_of(Queue& queue) {
  return std::find_if(queue.entries.begin(), queue.entries.end(),
                      [&](const Event& event) { return event.ready <= cycle; });
}

// The late acquire that left its queue and waits at the port, if any
std::vector<Event>::iterator Chip::Impl::port_waiting(Queue& queue) {
  if (queue.port_order == 0) return queue.entries.end();
  return std::find_if(queue.entries.begin(), queue.entries.end(),
                      [&](const Event& event) { return event.order == queue.port_order; });
}

// Takes an event off its queue in this cycle, known to reach its port by
// port_last, and re-arms it from there if it is periodic
void Chip::Impl::leave_queue(Sequencer& s, Queue& queue, std::vector<Event>::iterator position, uint64_t port_last) {
  Event event = *position;
  queue.entries.erase(position);
  queue.last_leave = cycle;
  queue.last_leave_late = port_last;
  queue.head_leave = 0;
  queue.port_order = 0;
  queue.last_pop_ended = rearm(s, queue, event, cycle + 2, port_last + 2, now32(),
                               static_cast<uint32_t>(timebase.at(port_last)));
  if (queue.last_pop_ended) {
    queue.end_slot_first = cycle;
    queue.end_slot_last = port_last;
  }
}

// Pops the head of the trigger queue as late: dropped, or fired at the port
// in this cycle with LATE_FIRE set
void Chip::Impl::leave_late(Sequencer& s, Queue& queue, std::vector<Event>::iterator position) {
  Event head = *position;
  if (!head.late || head.unreported) report_late(s, queue, head, CAUSE_LATE, head.deadline);

  // A head found late at the head carries the uncertainty of its deadline
  uint64_t slack = head.late ? 0 : head.slack;
  uint64_t port_last = push_port_last(queue, head) + slack;
  if (!head.drop && (s.late_fire || head.late)) {
    uint64_t port_first = cycle - std::min<uint64_t>(slack, cycle);
    expect_trigger(s, head, true, port_first, port_last);
    note_fired(queue, head.id, port_first, port_last);
  }
  leave_queue(s, queue, position, port_last);
}

// Takes the head of the acquire queue at its port in this cycle, known to
// the range up to taken_last
void Chip::Impl::take_head(Sequencer& s, std::vector<Event>::iterator position, uint64_t taken_last, bool loose) {
  Event head = *position;
  AcquireEvent acquire;
  acquire.channel = s.index;
  acquire.serial = head.serial;
  acquire.length = head.length;
  acquire.base = head.base;
  acquire.id = head.id;
  acquire.deadline = head.deadline;
  acquire.late = head.late;
  acquire.taken_last = taken_last;
  acquire.take_loose = loose;
  take_acquire(s.index, acquire);
  note_fired(s.acquire, head.id, cycle, taken_last);

  // A take from the port keeps the model's own cycle for what follows it
  leave_queue(s, s.acquire, position, loose ? cycle : taken_last);
}

// A late trigger head that does not leave in this cycle leaves the port
// free, so an event behind it whose deadline cycle is this one fires there
// on time. The head keeps its place and its cycle to leave.
void Chip::Impl::fire_behind(Sequencer& s, std::vector<Event>::iterator head) {
  Queue& tq = s.trigger;
  uint32_t now = now32();
  auto due = std::find_if(std::next(head), tq.entries.end(), [&](const Event& event) {
    return event.ready <= cycle && !event.late && serial_difference(event.deadline, now) == 0;
  });
  if (due == tq.entries.end()) return;
  uint64_t head_leave = tq.head_leave;
  uint64_t port_first = cycle - std::min<uint64_t>(due->slack, cycle);
  expect_trigger(s, *due, false, port_first, cycle);
  note_fired(tq, due->id, port_first, cycle);
  leave_queue(s, tq, due, cycle);
  tq.head_leave = head_leave;
}

// The model steps at port cycles, so the queue decision of cycle c - 1 is
// made here against TS(c). One event leaves per cycle. A late head leaves in
// its first cycle at the head, or in the cycle after the one that found it
// late. In its first cycle it waits one more when the pop before it ended a
// chain, because that chain-end record takes the cycle its own record needs.
// The queue registers the compare that finds a head late, so a new head
// counts as late in its first cycle when its deadline was reached by
// TS(c - 1). That differs from a compare with TS(c) only when a load shows
// in cycle c.
void Chip::Impl::step_queues(Sequencer& s) {
  uint32_t now = now32();
  uint32_t before = static_cast<uint32_t>(timebase.at(cycle - 1));

  // Trigger queue
  Queue& tq = s.trigger;
  auto position = head_of(tq);
  if (position != tq.entries.end()) {
    const Event& head = *position;
    if (head.order != tq.head_order) {
      tq.head_order = head.order;
      tq.head_first = std::max(cycle, head.ready);
      tq.head_leave = 0;
    }
    int32_t ahead = serial_difference(head.deadline, now);
    bool first = cycle == tq.head_first;
    bool found_late = head.late || (first ? serial_difference(before, head.deadline) >= 0 : ahead < 0);
    if (tq.head_leave != 0) {
      if (cycle >= tq.head_leave) {
        leave_late(s, tq, position);
      } else {
        fire_behind(s, position);
      }
    } else if (cycle >= tq.head_first && !head.late && ahead == 0) {
      uint64_t port_first = cycle - std::min<uint64_t>(head.slack, cycle);
      expect_trigger(s, head, false, port_first, cycle);
      note_fired(tq, head.id, port_first, cycle);
      leave_queue(s, tq, position, cycle);
    } else if (cycle >= tq.head_first && (found_late || ahead < 0)) {
      bool record_in_way = tq.last_pop_ended && tq.last_leave + 1 == cycle;
      if (first && found_late && !record_in_way) {
        leave_late(s, tq, position);
      } else {
        tq.head_leave = cycle + 1;
        fire_behind(s, position);
      }
    }
  }

  // Acquire queue: an acquire is at its port in the cycle of its release
  // time, ACQ_LEAD cycles ahead of the window, and the integrator takes it
  // there unless its order store is full
  if (!full) return;
  Queue& aq = s.acquire;

  // A late acquire that waits at the port is taken once the store has room.
  // The model knows the cycle in which a result frees the store only to a
  // range.
  auto waiting = port_waiting(aq);
  if (waiting != aq.entries.end()) {
    if (!acquire_store_full(s.index)) take_head(s, waiting, cycle + kTakeSlack, true);
    return;
  }
  aq.port_order = 0;
  auto head_position = head_of(aq);
  if (head_position == aq.entries.end()) return;
  Event& head = *head_position;

  if (head.order != aq.head_order) {
    aq.head_order = head.order;
    aq.head_first = std::max(cycle, head.ready);
    aq.head_leave = 0;
  }
  int32_t ahead = serial_difference(head.deadline - kAcqLead, now);
  bool first = cycle == aq.head_first;
  bool found_late =
      head.late || (first ? ahead != 0 && serial_difference(before, head.deadline - kAcqLead) >= 0 : ahead < 0);
  bool late = head.late;
  if (aq.head_leave != 0) {
    if (cycle < aq.head_leave) {
      take_behind(s, head_position);
      return;
    }
    late = true;
  } else if (cycle < aq.head_first) {
    return;
  } else if (found_late || ahead < 0) {
    bool record_in_way = aq.last_pop_ended && aq.last_leave + 1 == cycle;
    if (!first || !found_late || record_in_way) {
      aq.head_leave = cycle + 1;
      take_behind(s, head_position);
      return;
    }
    late = true;
  } else if (ahead != 0) {
    return;
  }
  leave_acquire(s, head_position, late);
}

// The acquire leaves: on time, or late and then dropped, or fired late, or
// it waits at the port while the order store is full
void Chip::Impl::leave_acquire(Sequencer& s, std::vector<Event>::iterator position, bool late) {
  Queue& aq = s.acquire;
  Event& head = *position;
  bool store_full = acquire_store_full(s.index);
  if (head.unreported || (!head.late && (late || store_full))) {
    report_late(s, aq, head, CAUSE_LATE, head.deadline);
    head.late = true;
    head.unreported = false;
  }
  uint64_t port_last = push_port_last(aq, head);
  if (head.drop || (head.late && !s.late_fire)) {
    leave_queue(s, aq, position, port_last);
    return;
  }
  if (store_full) {
    aq.port_order = head.order;
    return;
  }
  take_head(s, position, port_last, false);
}

// A late acquire head that does not leave in this cycle leaves the port
// free, so an acquire behind it whose release time is this cycle's
// timestamp leaves on time in its place. The head keeps its cycle to leave.
void Chip::Impl::take_behind(Sequencer& s, std::vector<Event>::iterator head) {
  Queue& aq = s.acquire;
  uint32_t now = now32();
  auto due = std::find_if(std::next(head), aq.entries.end(), [&](const Event& event) {
    return event.ready <= cycle && !event.late && serial_difference(event.deadline - kAcqLead, now) == 0;
  });
  if (due == aq.entries.end()) return;
  uint64_t head_leave = aq.head_leave;
  leave_acquire(s, due, false);
  aq.head_leave = head_leave;
}

void Chip::Impl::note_fired(Queue& queue, unsigned id, uint64_t first, uint64_t last) {
  queue.fired = true;
  queue.fired_id = id;
  queue.fired_first = first;
  queue.fired_last = last;
}

// A program CANCEL removes what the model holds at its issue. A host
// QUEUE_CANCEL is stepped in the cycle after the one in which it reaches the
// queues, so it keeps the events taken in that cycle (placed two cycles on)
// and counts as found on an event that reached its port in that cycle.
void Chip::Impl::cancel(Sequencer& s, unsigned id, bool acquire, bool trigger, bool from_host) {
  uint64_t at_queue = cycle - 1;
  if (from_host && s.program_cancel && *s.program_cancel + kCancelSpread >= at_queue) {
    fail(where(s) + ": QUEUE_CANCEL meets a program CANCEL issued in cycle " + std::to_string(*s.program_cancel) +
         ", so its cycle at the queues is not fixed");
  }
  auto remove = [&](Queue& queue) {
    auto selected = [&](const Event& event) {
      if (event.id != id) return false;
      if (!from_host) return true;
      if (event.ready <= cycle + 1 && event.ready_last > cycle + 1) {
        fail(where(s) + ": QUEUE_CANCEL meets the push of id " + std::to_string(id) + ", which is known to a range");
      }
      return event.ready <= cycle + 1;
    };
    size_t before = queue.entries.size();
    queue.entries.erase(std::remove_if(queue.entries.begin(), queue.entries.end(), selected), queue.entries.end());
    bool found = queue.entries.size() != before;
    if (from_host && queue.fired && queue.fired_id == id && queue.fired_first <= at_queue &&
        queue.fired_last >= at_queue) {
      if (queue.fired_first != queue.fired_last) {
        fail(where(s) + ": QUEUE_CANCEL meets a fire of id " + std::to_string(id) + " known to a range");
      }
      found = true;
    }
    if (!found) queue.cancel_miss = saturating_increment(queue.cancel_miss);
  };
  if (trigger) remove(s.trigger);
  if (acquire && full) remove(s.acquire);
}

uint64_t Chip::Impl::push_event(Sequencer& s, Event event, bool acquire, uint64_t issue_first, uint64_t issue_last) {
  Queue& queue = acquire ? s.acquire : s.trigger;
  event.order = ++order;
  uint64_t pushed = event.order;

  // Compare the deadline with the insert time, which is known to a range
  uint64_t deadline_ts = now_ts() + serial_difference(event.deadline, now32());
  uint64_t deadline_cycle = cycle_of(deadline_ts);
  uint64_t due = acquire ? deadline_cycle - kAcqLead : deadline_cycle;
  uint64_t earliest_due = due - std::min<uint64_t>(event.slack, due);
  bool on_time = earliest_due >= issue_last + kInsertToPort;
  bool late = due < issue_first + kInsertToPort;
  if (!on_time && !late) {
    fail(where(s) + ": event id " + std::to_string(event.id) + " due in cycle " + std::to_string(due) +
         " is pushed in cycles " + std::to_string(issue_first) + " to " + std::to_string(issue_last) +
         ", so whether it is late is not fixed");
  }

  // An event is taken in the cycle after its issue and placed in the cycle
  // after that, and it is decided at the head from the next cycle on. A late
  // one leaves there, so a late trigger or acquire reaches its port, or
  // would have, four cycles after the issue. One that is to be dropped holds
  // its slot until then as well, which a full queue shows. Its record is
  // written as it leaves, so a cancel or a flush before that writes none.
  event.ready = issue_first + kInsertToPort;
  event.ready_last = issue_last + kInsertToPort;
  if (late) {
    event.late = true;
    event.unreported = true;
    event.drop = !s.late_fire;
  }
  insert(queue, event);
  return pushed;
}

// Events in the push buffer at the start of a cycle: those that wait for
// room in a full queue and those handed to the queue that it takes in that
// cycle or later. The buffer reads full in the cycle of a take, because it
// counts what it held at the start of the cycle.
unsigned Chip::Impl::buffered(const Queue& queue, uint64_t at, bool latest) const {
  unsigned count = static_cast<unsigned>(queue.buffer.size());
  for (const Take& take : queue.takes) {
    if ((latest ? take.take_last : take.take_first) >= at) ++count;
  }
  return count;
}

// First cycle from which the push buffer has room, with no event waiting
// for a full queue in front of the handed ones
uint64_t Chip::Impl::room_from(const Queue& queue, uint64_t from, bool latest) const {
  uint64_t at = from;
  while (buffered(queue, at, latest) >= kPushBufferDepth) ++at;
  return at;
}

// Records an event that the queue takes within a range of cycles and places
// in the cycle after the take, or one cycle later for each kept cycle it
// meets there. It is timed as if it had issued two cycles before its
// placement.
void Chip::Impl::hand_over(Sequencer& s, Queue& queue, const Event& event, uint64_t take_first, uint64_t take_last) {
  uint64_t place_first = take_first + 1;
  uint64_t place_last = take_last + 1;

  // Wait behind the kept cycles, earliest first
  std::vector<Hold> holds(queue.holds.begin(), queue.holds.end());
  std::sort(holds.begin(), holds.end(), [](const Hold& a, const Hold& b) { return a.first < b.first; });
  bool waits = false;
  for (const Hold& hold : holds) {
    if (hold.last < place_first || hold.first > place_last) continue;
    if (place_first == place_last && hold.first == hold.last) place_first += 1;
    place_last += 1;
    waits = true;
  }

  // Take nothing else until the waiting event is placed
  if (waits) {
    queue.take_from = std::max(queue.take_from, place_first);
    queue.take_from_late = std::max(queue.take_from_late, place_last);
  }

  uint64_t pushed = push_event(s, event, queue.acquire, place_first - 2, place_last - 2);
  queue.takes.push_back(Take{pushed, take_first, take_last, place_first, place_last});
  queue.last_take = std::max(queue.last_take, take_first);
  queue.last_take_late = std::max(queue.last_take_late, take_last);

  // Forget takes placed long ago
  while (!queue.takes.empty() && queue.takes.front().place_last + kTakeHistory < cycle) queue.takes.pop_front();
}

// Hands an event to its queue, which takes it in the cycle after its issue
// or right behind the events still in the push buffer. While the queue is
// full, or events wait for it, the event waits in the buffer. Returns false
// when the buffer is full at the start of the issue cycle, so the
// instruction has to wait.
bool Chip::Impl::offer_event(Sequencer& s, const Event& event, bool acquire, uint64_t issue_first,
                             uint64_t issue_last) {
  Queue& queue = acquire ? s.acquire : s.trigger;
  if (queue.buffer.size() >= kPushBufferDepth) return false;
  if (room_from(queue, issue_first, false) > issue_first || room_from(queue, issue_last, true) > issue_last) {
    return false;
  }
  if (queue.buffer.empty() && queue.entries.size() < kQueueDepth) {
    uint64_t take_first = std::max({issue_first + 1, queue.last_take + 1, queue.take_from});
    uint64_t take_last = std::max({issue_last + 1, queue.last_take_late + 1, queue.take_from_late});
    hand_over(s, queue, event, take_first, take_last);
    return true;
  }
  queue.buffer.push_back(Buffered{event, issue_first, issue_last});
  return true;
}

// The queue takes the oldest buffered event in the first cycle in which it
// holds fewer than 16, one per cycle and none while a re-arm keeps a taken
// event waiting. A slot is free from the port cycle of the event that left
// it, because the queue decided that pop a cycle before. A periodic event
// whose chain ends holds its slot through that cycle, because the queue
// keeps the cycle for its placement and decides the chain end in it.
bool Chip::Impl::drain_push_buffer(Sequencer& s, Queue& queue) {
  bool end_slot = queue.end_slot_last != 0 && queue.entries.size() + 1 >= kQueueDepth;
  size_t held = queue.entries.size() + (end_slot && cycle <= queue.end_slot_first ? 1 : 0);
  if (queue.buffer.empty() || held >= kQueueDepth) return false;
  Buffered head = queue.buffer.front();
  if (head.issue_first >= cycle || queue.last_take >= cycle || queue.take_from > cycle) return false;
  uint64_t take_last = std::max({cycle, head.issue_last + 1, queue.last_take_late + 1, queue.take_from_late});
  if (end_slot) take_last = std::max(take_last, queue.end_slot_last + 1);
  queue.buffer.pop_front();
  hand_over(s, queue, head.event, cycle, take_last);
  return true;
}

// Router

bool Chip::Impl::qualifies(const RequestSlot& slot, const BusResult& result) const {
  if (slot.kind != assembler::PARITY && slot.serial != result.serial) return false;

  // A load while the arm may issue leaves the slot's epoch open
  unsigned shift = timebase.loads_between(slot.arm_first, slot.arm_last);
  for (unsigned n = 1; n <= shift; ++n) {
    if ((((slot.epoch + n) & 3) == result.epoch) != (slot.epoch == result.epoch)) {
      fail("a request slot was armed next to a load, so its epoch is not fixed");
      break;
    }
  }
  if (slot.epoch != result.epoch) return false;
  if (!reached(result.open_cycle, slot.not_before)) return false;
  if (result.loads_uncertain && result.loads + 1 == kLoadLimit) {
    fail("a result reaches the wait units next to its fourth load, so whether it qualifies is not fixed");
  }
  return result.loads < kLoadLimit;
}

// Loads from the take (or the parity arm) to the cycle in which a request
// slot tests the result, one before the wait units, or a parity unit, two
// before, saturating at four
void Chip::Impl::count_loads(BusResult& result) const {
  uint64_t slot_seen = timebase.load_total - timebase.loads_between(cycle - 1, cycle) - result.loads_before;
  uint64_t parity_seen = timebase.load_total - timebase.loads_between(cycle - 2, cycle) - result.loads_before;
  result.loads = static_cast<unsigned>(std::min<uint64_t>(slot_seen, kLoadLimit));
  result.parity_loads = static_cast<unsigned>(std::min<uint64_t>(parity_seen, kLoadLimit));
  if (!timebase.pending.empty() && timebase.pending.front().cycle < result.cycle_last) result.loads_uncertain = true;
}

void Chip::Impl::arm_slot(Sequencer& s, unsigned index, unsigned kind, unsigned source, unsigned serial,
                          uint32_t not_before) {
  RequestSlot& slot = s.slots[index];
  slot = RequestSlot{};
  slot.armed = true;
  slot.kind = kind;
  slot.index = source;
  slot.serial = serial;
  slot.not_before = not_before;
  slot.epoch = timebase.epoch;
  slot.arm_first = s.issue_first;
  slot.arm_last = s.issue_last;

  // The kept result of the source is tested at arming
  const std::optional<BusResult>* kept_result = nullptr;
  if (kind == assembler::LOCAL && source < kChannels) kept_result = &kept[source];
  if (kind == assembler::PARITY) kept_result = &kept_parity[source & 3];
  if (kind == assembler::REMOTE && source < kChannels) kept_result = &kept_remote[source];
  if (kept_result && kept_result->has_value() && qualifies(slot, **kept_result)) {
    slot.filled = true;
    slot.result = **kept_result;
    slot.fill_cycle = std::max(s.issue_first, slot.result.cycle);
    slot.fill_cycle_last = std::max(s.issue_last, slot.result.cycle_last);
  }
}

void Chip::Impl::deliver(unsigned kind, unsigned index, const BusResult& result) {
  if (kind == assembler::LOCAL) {
    kept[index] = result;
  } else if (kind == assembler::PARITY) {
    kept_parity[index] = result;
  } else if (kind == assembler::REMOTE) {
    // The specification gives no remote slot to a channel the build lacks
    if (index >= kChannels) {
      fail("remote result of channel " + std::to_string(index) + ", which this size has no slot for");
      return;
    }
    kept_remote[index] = result;
  }

  // Request slots
  for (Sequencer& s : sequencers) {
    for (RequestSlot& slot : s.slots) {
      if (!slot.armed || slot.filled || slot.kind != kind || slot.index != index) continue;
      if (!qualifies(slot, result)) continue;
      slot.filled = true;
      slot.result = result;
      slot.fill_cycle = result.cycle;
      slot.fill_cycle_last = result.cycle_last;
    }
  }

  if (kind == assembler::PARITY) return;
  for (ParityUnit& unit : parity) join_parity(unit, kind, index, result);
}

// The first qualifying result of each masked channel, local or remote, is
// a member
void Chip::Impl::join_parity(ParityUnit& unit, unsigned kind, unsigned index, const BusResult& result) {
  bool remote = kind == assembler::REMOTE;
  uint32_t bit = 1u << index;
  uint32_t mask = remote ? unit.remote_mask : unit.local_mask;
  uint32_t& arrived = remote ? unit.arrived_remote : unit.arrived;
  if (!unit.armed || !(mask & bit) || (arrived & bit)) return;
  if (result.epoch != unit.epoch || !reached(result.open_cycle, unit.not_before)) return;
  if (result.loads_uncertain && result.parity_loads + 1 == kLoadLimit) {
    fail("parity member " + std::to_string(index) + " arrives next to its fourth load, so whether it joins is not fixed");
  }
  if (result.parity_loads >= kLoadLimit) return;
  arrived |= bit;
  if (result.state == 1) ++unit.ones;
  if (result.state == 2 || (result.flags & FLAG_ERASURE)) unit.erasure = true;
  unit.flags |= result.flags;
  unit.flags_uncertain |= result.flags_uncertain;
  unit.certain &= result.state_certain;
  unit.last_arrival = std::max(unit.last_arrival, result.cycle);
  unit.last_arrival_late = std::max(unit.last_arrival_late, result.cycle_last);
  note(std::string("parity ") + (remote ? "remote" : "local") + " member " + std::to_string(index) + " in state " +
       std::to_string(result.state));
}

void Chip::Impl::step_router() {
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    auto& bus = bus_local[channel];
    while (!bus.empty() && bus.front().cycle <= cycle) {
      BusResult result = bus.front();
      bus.pop_front();
      count_loads(result);
      Channel& c = channels[channel];
      c.result_count = saturating_increment(c.result_count);
      last_result[channel] = result.full;
      deliver(assembler::LOCAL, channel, result);
    }
  }

  // Parity units complete when their last member arrives
  for (unsigned u = 0; u < kParityUnits; ++u) {
    ParityUnit& unit = parity[u];
    if (!unit.armed || unit.arrived != unit.local_mask || unit.arrived_remote != unit.remote_mask) continue;
    BusResult result;
    result.serial = 0;
    result.state = unit.ones & 1;
    result.state_certain = unit.certain;
    result.flags = unit.flags | (unit.erasure ? uint32_t{FLAG_ERASURE} : 0u);
    result.flags_uncertain = unit.flags_uncertain;
    result.epoch = unit.epoch;
    result.open_cycle = unit.not_before;
    // A unit completed by a member that arrives now puts its result on the
    // bus in the cycle after the member entered, so both reach the wait
    // units together and the result counts the loads up to its bus cycle.
    // A completion at the arm keeps the arm's issue slack.
    result.cycle = unit.last_arrival == cycle ? cycle : std::max(unit.last_arrival, cycle) + 1;
    result.cycle_last = std::max(unit.last_arrival_late, cycle) + 6;
    result.loads_before = unit.loads_before;
    result.loads_uncertain = unit.loads_uncertain;
    result.full.channel = u;
    result.full.state = result.state;
    result.full.flags = result.flags;
    bus_parity[u].push_back(result);
    unit.armed = false;
    note("parity unit " + std::to_string(u) + " completes with state " + std::to_string(result.state));
  }
  for (unsigned u = 0; u < kParityUnits; ++u) {
    auto& bus = bus_parity[u];
    while (!bus.empty() && bus.front().cycle <= cycle) {
      BusResult result = bus.front();
      bus.pop_front();
      count_loads(result);
      deliver(assembler::PARITY, u, result);
    }
  }
}

// Waits

void Chip::Impl::release_wait(Sequencer& s, uint64_t first, uint64_t last, uint32_t value, uint32_t unknown) {
  set_reg(s, s.wait_rd, value, unknown);
  RequestSlot& slot = s.slots[s.wait_slot];
  slot.armed = false;
  slot.filled = false;
  s.state = SEQ_RUNNING;
  s.issue_first = first + 1;
  s.issue_last = last + 1;
  char text[32];
  std::snprintf(text, sizeof text, ": wait releases with 0x%x", value);
  note(where(s) + text);
}

void Chip::Impl::check_wait(Sequencer& s) {
  RequestSlot& slot = s.slots[s.wait_slot];
  uint32_t now = now32();
  bool deadline_now = reached(now, s.wait_deadline);
  if (slot.armed && slot.filled) {
    uint64_t deadline_cycle = cycle_of(now_ts() + serial_difference(s.wait_deadline, now));
    if (slot.fill_cycle <= deadline_cycle && slot.fill_cycle_last > deadline_cycle) {
      fail(where(s) + ": result may reach the wait unit after the wait deadline");
    }
    if (slot.fill_cycle_last > deadline_cycle && s.wait_issue_first <= deadline_cycle) {
      fail(where(s) + ": result and timeout order not fixed");
    }
    // A state or flag that the model cannot fix leaves its bits unknown, and
    // a later instruction that depends on them is reported
    uint32_t value = slot.result.state | (slot.result.flags << 2);
    uint32_t unknown = (slot.result.state_certain ? 0u : 3u) | (slot.result.flags_uncertain << 2);
    release_wait(s, std::max(slot.fill_cycle, s.wait_issue_first), std::max(slot.fill_cycle_last, s.wait_issue_last),
                 value, unknown);
    return;
  }
  if (deadline_now) {
    uint32_t flags = FLAG_TIMEOUT | (slot.armed && slot.link_gap ? uint32_t{FLAG_LINK_GAP} : 0u);
    uint32_t value = s.wait_default | (flags << 2);
    release_wait(s, std::max(cycle, s.wait_issue_first), std::max(cycle, s.wait_issue_last), value, 0);
  }
}

// Barrier

void Chip::Impl::leave_barrier(Sequencer& s, bool broken, uint64_t cursor, unsigned cursor_phase, uint64_t first,
                               uint64_t last) {
  set_reg(s, s.barrier_rd, broken ? 1 : 0);
  if (!broken) {
    s.cursor = cursor;
    s.cursor_phase = cursor_phase;
  }
  s.state = SEQ_RUNNING;
  s.issue_first = first;
  s.issue_last = last;
  note(where(s) + (broken ? ": barrier broken" : ": barrier released"));
}

void Chip::Impl::step_barriers() {
  // Decide every barrier on the states at the start of the cycle, because a
  // member that leaves one barrier may have found its own broken in the same
  // cycle and writes its own record
  struct Verdict {
    bool waiting = false;
    bool broken = false;
    bool timeout = false;
    bool all_here = true;
  };
  Verdict verdicts[kSequencers];
  for (Sequencer& s : sequencers) {
    if (s.state != SEQ_BARRIER) continue;
    Verdict& v = verdicts[s.index];
    v.waiting = true;
    uint32_t members = s.barrier_mask | (1u << s.index);
    for (unsigned m = 0; m < kSequencers; ++m) {
      if (!((members >> m) & 1) || m == s.index) continue;
      const Sequencer& other = sequencers[m];
      switch (other.state) {
        case SEQ_BARRIER:
          if ((other.barrier_mask | (1u << m)) != members) v.broken = true;
          break;
        case SEQ_RUNNING:
        case SEQ_WAITING:
          v.all_here = false;
          break;
        default:
          v.broken = true;
          break;
      }
    }
    v.timeout = reached(now32(), s.barrier_timeout_ts);
  }

  for (Sequencer& s : sequencers) {
    const Verdict& v = verdicts[s.index];
    if (!v.waiting) continue;
    uint32_t members = s.barrier_mask | (1u << s.index);
    bool broken = v.broken;
    bool timeout = v.timeout;

    if (broken || (timeout && !v.all_here)) {
      raise_error(SOURCE_BARRIER + s.index, broken ? CAUSE_BARRIER_BROKEN : CAUSE_BARRIER_TIMEOUT,
                  members & kFormatMask, 0);
      raise_irq(6);
      for (unsigned m = 0; m < kSequencers; ++m) {
        Sequencer& other = sequencers[m];
        if (((members >> m) & 1) && other.state == SEQ_BARRIER) {
          uint64_t first = std::max(other.barrier_arrival, cycle) + 1;
          uint64_t last = std::max(other.barrier_arrival_last, cycle) + 8;
          if (timeout && !broken) last = std::max(last, cycle + (other.barrier_arrival_last - other.barrier_arrival) + 8);
          leave_barrier(other, true, 0, 0, first, last);
        }
      }
      continue;
    }
    if (!v.all_here || s.state != SEQ_BARRIER) continue;

    // Release every member with the latest cursor
    uint64_t cursor = 0;
    unsigned phase = 0;
    uint64_t first = 0;
    uint64_t last = 0;
    bool any = false;
    for (unsigned m = 0; m < kSequencers; ++m) {
      if (!((members >> m) & 1)) continue;
      const Sequencer& other = sequencers[m];
      if (!any || other.cursor > cursor || (other.cursor == cursor && other.cursor_phase > phase)) {
        cursor = other.cursor;
        phase = other.cursor_phase;
      }
      first = std::max(first, other.barrier_arrival);
      last = std::max(last, other.barrier_arrival_last);
      any = true;
    }
    for (unsigned m = 0; m < kSequencers; ++m) {
      if ((members >> m) & 1) leave_barrier(sequencers[m], false, cursor, phase, first + 1, last + 8);
    }
  }
}

// Execution

void Chip::Impl::halt(Sequencer& s, unsigned cause, unsigned opcode) {
  s.state = SEQ_HALTED;
  s.cause = cause;
  uint64_t mask = cause == CAUSE_PC_RANGE ? 0 : ~uint64_t{0};
  raise_error(SOURCE_SEQUENCER + s.index, cause, (uint64_t{opcode & 0x3f} << 12) | (s.pc & 0xfff), mask);
  raise_irq(2);
  collector.halt_status |= 1u << s.index;
  note(where(s) + ": halts with cause " + std::to_string(cause));
}

void Chip::Impl::execute(Sequencer& s) {
  using namespace assembler;

  if (s.pc >= kImemWords) {
    halt(s, CAUSE_PC_RANGE, 0);
    return;
  }
  uint64_t word = s.imem[s.pc];
  unsigned op = static_cast<unsigned>(bits(word, 63, 58));
  if (s.imem_bad[s.pc]) {
    halt(s, CAUSE_PARITY, op);
    return;
  }

  unsigned next_pc = s.pc + 1;
  bool taken = false;
  uint64_t issue_first = s.issue_first;
  uint64_t issue_last = s.issue_last;

  switch (op) {
    case OP_NOP:
      break;
    case OP_HALT:
      s.state = SEQ_DONE;
      collector.done_status |= 1u << s.index;
      raise_irq(1);
      note(where(s) + ": HALT");
      return;
    case OP_JUMP:
      next_pc = static_cast<unsigned>(bits(word, 11, 0));
      taken = true;
      break;
    case OP_BRANCH: {
      unsigned cond = static_cast<unsigned>(bits(word, 57, 54));
      uint32_t a = reg(s, static_cast<unsigned>(bits(word, 53, 50)));
      uint32_t b = reg(s, static_cast<unsigned>(bits(word, 49, 46)));
      uint32_t mask = static_cast<uint32_t>(bits(word, 45, 30));
      uint32_t value = static_cast<uint32_t>(bits(word, 29, 14));
      uint32_t unknown = unknown_bits(s, static_cast<unsigned>(bits(word, 53, 50)));
      if (cond == MASK_EQ || cond == MASK_NE) {
        // Known bits that already differ decide the branch
        bool decided = ((a ^ value) & mask & ~unknown) != 0;
        if ((unknown & mask) != 0 && !decided) fail(where(s) + ": BRANCH on a result bit the model cannot fix");
      } else if (unknown != 0 || unknown_bits(s, static_cast<unsigned>(bits(word, 49, 46))) != 0) {
        fail(where(s) + ": BRANCH on a register the model cannot fix");
      }
      bool condition = false;
      switch (cond) {
        case EQ: condition = a == b; break;
        case NE: condition = a != b; break;
        case LT: condition = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case GE: condition = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
        case LTU: condition = a < b; break;
        case GEU: condition = a >= b; break;
        case MASK_EQ: condition = (a & mask) == value; break;
        case MASK_NE: condition = (a & mask) != value; break;
        default:
          halt(s, CAUSE_ILLEGAL, op);
          return;
      }
      if (condition) {
        next_pc = static_cast<unsigned>(bits(word, 11, 0));
        taken = true;
      }
      break;
    }
    case OP_DBNZ: {
      unsigned rs = static_cast<unsigned>(bits(word, 53, 50));
      if (unknown_bits(s, rs) != 0) fail(where(s) + ": DBNZ on a register the model cannot fix");
      uint32_t value = reg(s, rs) - 1;
      set_reg(s, rs, value);
      if (value != 0) {
        next_pc = static_cast<unsigned>(bits(word, 11, 0));
        taken = true;
      }
      break;
    }
    case OP_ALU:
    case OP_ALUI: {
      unsigned func = static_cast<unsigned>(bits(word, 57, 54));
      unsigned rd = static_cast<unsigned>(bits(word, 53, 50));
      uint32_t a = reg(s, static_cast<unsigned>(bits(word, 49, 46)));
      uint32_t b = op == OP_ALU ? reg(s, static_cast<unsigned>(bits(word, 45, 42))) : static_cast<uint32_t>(bits(word, 31, 0));
      uint32_t unknown = unknown_bits(s, static_cast<unsigned>(bits(word, 49, 46)));
      if (op == OP_ALU) unknown |= unknown_bits(s, static_cast<unsigned>(bits(word, 45, 42)));
      uint32_t result = 0;
      switch (func) {
        case ADD: result = a + b; break;
        case SUB: result = a - b; break;
        case AND: result = a & b; break;
        case OR: result = a | b; break;
        case XOR: result = a ^ b; break;
        case SHL: result = a << (b & 31); break;
        case SHR: result = a >> (b & 31); break;
        case SRA: result = static_cast<uint32_t>(static_cast<int32_t>(a) >> (b & 31)); break;
        default:
          halt(s, CAUSE_ILLEGAL, op);
          return;
      }
      // Bitwise functions keep unknown bits in place, the others spread them
      if (unknown != 0) {
        if (func == AND && op == OP_ALUI) {
          unknown &= b;
        } else if (func == SHR && op == OP_ALUI) {
          unknown >>= (b & 31);
        } else if (func == SHL && op == OP_ALUI) {
          unknown <<= (b & 31);
        } else if (func != AND && func != OR && func != XOR) {
          unknown = ~0u;
        }
      }
      set_reg(s, rd, result, unknown);
      break;
    }
    case OP_ADVANCE:
    case OP_ADVANCE_R: {
      uint64_t cycles;
      unsigned phase;
      if (op == OP_ADVANCE) {
        phase = static_cast<unsigned>(bits(word, 34, 32));
        cycles = bits(word, 31, 0);
        if (phase >= 6) {
          halt(s, CAUSE_ILLEGAL, op);
          return;
        }
      } else {
        if (unknown_bits(s, static_cast<unsigned>(bits(word, 53, 50))) != 0) {
          fail(where(s) + ": ADVANCE_R by a register the model cannot fix");
        }
        uint32_t value = reg(s, static_cast<unsigned>(bits(word, 53, 50)));
        phase = value & 7;
        cycles = value >> 3;
        if (phase >= 6) {
          halt(s, CAUSE_TIMELINE, op);
          return;
        }
      }
      s.cursor += cycles;
      s.cursor_phase += phase;
      if (s.cursor_phase >= 6) {
        s.cursor_phase -= 6;
        s.cursor += 1;
      }
      break;
    }
    case OP_CURSOR_SYNC: {
      uint64_t margin = bits(word, 31, 0);
      uint64_t early = timebase.at(issue_first) + margin;
      uint64_t late = timebase.at(issue_last) + margin;
      if (s.cursor >= late) break;
      if (s.cursor > early) fail(where(s) + ": CURSOR_SYNC result depends on issue timing");
      s.cursor = early;
      s.cursor_phase = 0;
      s.cursor_slack += issue_last - issue_first;
      break;
    }
    case OP_PLAY: {
      bool pred_enable = bits(word, 17, 17);
      if (pred_enable) {
        bool negate = bits(word, 16, 16);
        uint32_t value = reg(s, static_cast<unsigned>(bits(word, 15, 12)));
        if ((unknown_bits(s, static_cast<unsigned>(bits(word, 15, 12))) & 3) != 0) {
          fail(where(s) + ": PLAY predicated on a state the model cannot fix");
        }
        bool match = (value & 3) == bits(word, 11, 10);
        if (match == negate) break;
      }
      uint32_t period = reg(s, static_cast<unsigned>(bits(word, 21, 18)));
      if (period != 0 && (period < 2 || period >= (1u << 24))) {
        halt(s, CAUSE_TIMELINE, op);
        return;
      }
      Event event;
      event.wave = static_cast<unsigned>(bits(word, 57, 48));
      event.amplitude = static_cast<unsigned>(bits(word, 47, 32));
      event.frame_phase = s.frames[bits(word, 31, 30)];
      event.id = static_cast<unsigned>(bits(word, 29, 22));
      event.period = period;
      event.deadline = static_cast<uint32_t>(s.cursor + bits(word, 9, 0));
      event.phase = s.cursor_phase;
      if (serial_difference(event.deadline, now32()) >= (1 << 30)) {
        halt(s, CAUSE_TIMELINE, op);
        return;
      }
      event.slack = s.cursor_slack;
      if (!offer_event(s, event, false, issue_first, issue_last)) {
        s.stalled_push = event;
        s.stalled_on_acquire = false;
        s.pc = next_pc;
        return;
      }
      break;
    }
    case OP_ACQUIRE: {
      if (!full) {
        halt(s, CAUSE_ACQUIRE_ILLEGAL, op);
        return;
      }
      uint32_t period = reg(s, static_cast<unsigned>(bits(word, 26, 23)));
      if (period != 0 && (period < kAcquirePeriodMin || period >= (1u << 24))) {
        halt(s, CAUSE_TIMELINE, op);
        return;
      }
      Event event;
      event.serial = static_cast<unsigned>(bits(word, 57, 54));
      event.length = static_cast<unsigned>(bits(word, 53, 43));
      event.base = static_cast<unsigned>(bits(word, 42, 35)) * 4;
      event.id = static_cast<unsigned>(bits(word, 34, 27));
      event.period = period;
      event.deadline = static_cast<uint32_t>(s.cursor + bits(word, 19, 8) + (s.cursor_phase != 0 ? 1 : 0));
      event.phase = 0;
      if (serial_difference(event.deadline, now32()) >= (1 << 30)) {
        halt(s, CAUSE_TIMELINE, op);
        return;
      }
      if (bits(word, 22, 22)) {
        arm_slot(s, static_cast<unsigned>(bits(word, 21, 20)), LOCAL, s.index, event.serial, event.deadline);
      }
      event.slack = s.cursor_slack;
      if (!offer_event(s, event, true, issue_first, issue_last)) {
        s.stalled_push = event;
        s.stalled_on_acquire = true;
        s.pc = next_pc;
        return;
      }
      break;
    }
    case OP_CANCEL: {
      unsigned id = static_cast<unsigned>(bits(word, 57, 50));
      bool acquire_waits = bits(word, 49, 49) && full && !s.acquire.buffer.empty();
      bool trigger_waits = bits(word, 48, 48) && !s.trigger.buffer.empty();
      if (acquire_waits || trigger_waits) {
        s.stalled_cancel = Sequencer::StalledCancel{id, bits(word, 49, 49) != 0, bits(word, 48, 48) != 0};
        s.pc = next_pc;
        return;
      }
      s.program_cancel = issue_last;
      cancel(s, id, bits(word, 49, 49), bits(word, 48, 48), false);
      break;
    }
    case OP_FRAME_ADD:
      s.frames[bits(word, 57, 56)] += static_cast<uint16_t>(bits(word, 15, 0));
      break;
    case OP_FRAME_ADD_R:
      if ((unknown_bits(s, static_cast<unsigned>(bits(word, 53, 50))) & 0xffff) != 0) {
        fail(where(s) + ": FRAME_ADD_R by a register the model cannot fix");
      }
      s.frames[bits(word, 57, 56)] += static_cast<uint16_t>(reg(s, static_cast<unsigned>(bits(word, 53, 50))));
      break;
    case OP_ARM: {
      unsigned kind = static_cast<unsigned>(bits(word, 55, 54));
      // A source channel that the size lacks is illegal as well
      unsigned source = static_cast<unsigned>(bits(word, 53, 49));
      bool absent = (kind == LOCAL || kind == REMOTE) && source >= kChannels;
      if (kind == 3 || absent) {
        halt(s, CAUSE_ILLEGAL, op);
        return;
      }
      uint32_t not_before = static_cast<uint32_t>(s.cursor) + static_cast<uint32_t>(bits(word, 31, 0));
      arm_slot(s, static_cast<unsigned>(bits(word, 57, 56)), kind, source, static_cast<unsigned>(bits(word, 48, 45)),
               not_before);
      break;
    }
    case OP_ARM_PARITY: {
      unsigned u = static_cast<unsigned>(bits(word, 57, 56));
      ParityUnit& unit = parity[u];
      unsigned rs = static_cast<unsigned>(bits(word, 53, 50));
      unsigned rt = static_cast<unsigned>(bits(word, 49, 46));
      if ((unknown_bits(s, rs) | unknown_bits(s, rt)) != 0) {
        fail(where(s) + ": ARM_PARITY with a mask register the model cannot fix");
      }
      uint32_t local_mask = reg(s, rs);
      uint32_t remote_mask = reg(s, rt);
      uint32_t absent_bits = (local_mask | remote_mask) & ~kChannelMask;
      bool owner = unit.bound && unit.owner == s.index;
      if (!owner && absent_bits != 0) fail(where(s) + ": ARM_PARITY both not owned and naming an absent channel");
      if (!owner) {
        halt(s, CAUSE_NOT_OWNER, op);
        return;
      }
      if (absent_bits != 0) {
        halt(s, CAUSE_ILLEGAL, op);
        return;
      }
      int16_t offset = static_cast<int16_t>(bits(word, 15, 0));
      uint32_t not_before = static_cast<uint32_t>(s.cursor) + static_cast<uint32_t>(static_cast<int32_t>(offset));
      unit.armed = true;
      unit.local_mask = local_mask;
      unit.remote_mask = remote_mask;
      unit.not_before = not_before;
      unit.epoch = timebase.epoch;
      unit.arrived = 0;
      unit.arrived_remote = 0;
      unit.ones = 0;
      unit.erasure = false;
      unit.flags = 0;
      unit.flags_uncertain = 0;
      unit.certain = true;
      unit.last_arrival = issue_first;
      unit.last_arrival_late = issue_last;
      unit.loads_before = timebase.load_total - (timebase.loaded_this_cycle ? 1 : 0);
      unit.loads_uncertain = (timebase.load_total > 0 && timebase.last_load_cycle >= issue_first) ||
                             (!timebase.pending.empty() && timebase.pending.front().cycle <= issue_last);
      kept_parity[u].reset();

      // Members kept before the arm count
      for (unsigned channel = 0; channel < kChannels; ++channel) {
        if (kept[channel]) join_parity(unit, LOCAL, channel, *kept[channel]);
        if (kept_remote[channel]) join_parity(unit, REMOTE, channel, *kept_remote[channel]);
      }
      arm_slot(s, static_cast<unsigned>(bits(word, 55, 54)), PARITY, u, 0, not_before);
      break;
    }
    case OP_WAIT:
      s.state = SEQ_WAITING;
      s.wait_slot = static_cast<unsigned>(bits(word, 57, 56));
      s.wait_rd = static_cast<unsigned>(bits(word, 55, 52));
      s.wait_default = static_cast<unsigned>(bits(word, 51, 50));
      s.wait_deadline = static_cast<uint32_t>(s.cursor + bits(word, 31, 0));
      s.wait_issue_first = issue_first;
      s.wait_issue_last = issue_last;
      if (!s.slots[s.wait_slot].armed) note(where(s) + ": WAIT on a slot that is not armed");
      s.pc = next_pc;
      check_wait(s);
      return;
    case OP_BARRIER: {
      unsigned rs = static_cast<unsigned>(bits(word, 53, 50));
      if (unknown_bits(s, rs) != 0) fail(where(s) + ": BARRIER with a mask register the model cannot fix");
      uint32_t mask = reg(s, rs);
      if (mask & ~kSequencerMask) {
        halt(s, CAUSE_ILLEGAL, op);
        return;
      }
      s.state = SEQ_BARRIER;
      s.barrier_mask = mask;
      s.barrier_rd = static_cast<unsigned>(bits(word, 41, 38));
      s.barrier_arrival = issue_first;
      s.barrier_arrival_last = issue_last;
      s.barrier_timeout_ts = static_cast<uint32_t>(timebase.at(issue_first)) + static_cast<uint32_t>(bits(word, 31, 0));
      s.pc = next_pc;
      return;
    }
    default:
      halt(s, CAUSE_ILLEGAL, op);
      return;
  }

  s.pc = next_pc;
  unsigned cost = taken ? 1 + kBranchRedirect : 1;
  s.issue_first = issue_first + cost;
  s.issue_last = issue_last + cost;
}

void Chip::Impl::step_sequencer(Sequencer& s) {
  // Complete nothing once a software reset is in force
  if (s.soft_reset) return;

  if (s.state == SEQ_WAITING) check_wait(s);

  // Feed buffered events to the queues, also after a halt or a stop
  drain_push_buffer(s, s.trigger);
  if (full) drain_push_buffer(s, s.acquire);

  // Issue a held PLAY or ACQUIRE in the cycle after its buffer gave an event
  // to the queue, because the buffer reads full until then
  if (s.state == SEQ_RUNNING && s.stalled_push) {
    Queue& queue = s.stalled_on_acquire ? s.acquire : s.trigger;
    if (queue.buffer.size() >= kPushBufferDepth) return;
    uint64_t room_first = room_from(queue, s.issue_first, false);
    if (room_first > cycle) return;
    s.issue_first = room_first;
    s.issue_last = std::max(room_first, room_from(queue, s.issue_last, true));
    Event event = *s.stalled_push;
    s.stalled_push.reset();
    offer_event(s, event, s.stalled_on_acquire, s.issue_first, s.issue_last);
    s.issue_first += 1;
    s.issue_last += 1;
  }

  // Issue a held CANCEL in the cycle after its buffers became empty
  if (s.state == SEQ_RUNNING && s.stalled_cancel) {
    Sequencer::StalledCancel held = *s.stalled_cancel;
    bool acquire = held.acquire && full;
    if ((acquire && !s.acquire.buffer.empty()) || (held.trigger && !s.trigger.buffer.empty())) return;
    uint64_t take_first = std::max(acquire ? s.acquire.last_take : 0, held.trigger ? s.trigger.last_take : 0);
    uint64_t take_last =
        std::max(acquire ? s.acquire.last_take_late : 0, held.trigger ? s.trigger.last_take_late : 0);
    s.issue_first = std::max(s.issue_first, take_first + 1);
    s.issue_last = std::max(s.issue_last, take_last + 1);
    if (s.issue_first > cycle) return;
    s.stalled_cancel.reset();
    s.program_cancel = s.issue_last;
    cancel(s, held.id, held.acquire, held.trigger, false);
    s.issue_first += 1;
    s.issue_last += 1;
  }

  while (s.state == SEQ_RUNNING && !s.stalled_push && !s.stalled_cancel && s.issue_first <= cycle) execute(s);
}

void Chip::Impl::step_control() {
  for (Sequencer& s : sequencers) step_queues(s);
  step_router();
  step_barriers();
  for (Sequencer& s : sequencers) step_sequencer(s);
}

}  // namespace krk::model
