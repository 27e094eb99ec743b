// Events due at sync loads

#include <algorithm>
#include <array>
#include <string>
#include <vector>

#include "two_chip.h"

namespace krk::tests {
namespace {

// Cycles from the start to the cycle of the load, at least
constexpr unsigned kLead = 60;
constexpr unsigned kStartLead = 120;
constexpr uint32_t kPeriod = 200;
constexpr unsigned kRun = 60;
constexpr uint64_t kTimelineGap = 5000;
// The harness master's stall, held off for writes timed to a cycle
constexpr double kMasterStall = 0.3;

constexpr unsigned kChainBefore = 7;
constexpr unsigned kChainCancel = 40;
constexpr std::array<unsigned, 2> kChainPeriods = {3, 5};

constexpr unsigned kHeldLength = 200;
constexpr unsigned kHeldRefused = 6;
constexpr unsigned kHeldOffset = 46;
constexpr unsigned kHeldSerial = 11;
constexpr unsigned kHeldRun = 260;
constexpr unsigned kSingleSerial = 1;

// Sequencers of the layout, counted from the first one
constexpr unsigned kSingles = 10;
constexpr unsigned kPairs = 3;
constexpr unsigned kChains = 2;
constexpr unsigned kPairFirst = kSingles;
constexpr unsigned kChainFirst = kPairFirst + kPairs;
constexpr unsigned kHeld = kChainFirst + kChains;
constexpr unsigned kLayout = kHeld + 1;

constexpr unsigned kWaveSingle = 0x181;
constexpr unsigned kWaveHead = 0x182;
constexpr unsigned kWaveBehind = 0x183;
constexpr unsigned kWaveChain = 0x184;

constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;

// The layout takes the last sequencers, so the 24-qubit chip runs it on its
// upper ones
unsigned sequencer_of(unsigned slot) { return kSequencers - kLayout + slot; }
unsigned amplitude_of(unsigned sequencer) { return 0x1000 + sequencer; }

int64_t difference(uint64_t a, uint64_t b) { return static_cast<int64_t>(a - b); }

std::string offset_str(int64_t offset) {
  if (offset == 0) return "";
  return offset > 0 ? " + " + std::to_string(offset) : " - " + std::to_string(-offset);
}

// Programs, each loaded once and steered by its registers

// r1 moves the cursor to {D, 0} for the acquire, released at D when r5 is
// not zero, and r2 adds the trigger's phase
as::Program single_program(unsigned sequencer, bool acquire) {
  as::Program program;
  program << as::advance_r(1);
  if (acquire) {
    as::Acquire window;
    window.serial = kSingleSerial;
    window.length = kWindowMin;
    window.id = 2;
    window.offset = model::kAcqLead;
    program.emit(as::branch(as::EQ, 5, 0, 0), "play");
    program << as::acquire(window);
  }
  program.label("play");
  program << as::advance_r(2) << as::play(kWaveSingle, amplitude_of(sequencer), 0, 0, 1) << as::halt();
  return program;
}

// Head A at r1 and B behind it at A + r2, both at one phase
as::Program pair_program(unsigned sequencer) {
  as::Program program;
  program << as::advance_r(1) << as::play(kWaveHead, amplitude_of(sequencer), 0, 0, 1) << as::advance_r(2)
          << as::play(kWaveBehind, amplitude_of(sequencer), 0, 0, 2) << as::halt();
  return program;
}

// Chain of period r3 from r1, cancelled once the timestamp reaches the
// cursor moved on by r4. The slot of the WAIT is never armed.
as::Program chain_program(unsigned sequencer) {
  as::Play chain;
  chain.wave = kWaveChain;
  chain.amplitude = amplitude_of(sequencer);
  chain.id = 3;
  chain.period_reg = 3;
  as::Program program;
  program << as::advance_r(1) << as::play(chain) << as::advance_r(4) << as::wait(3, 6, 0, 0)
          << as::cancel(3, false, true) << as::halt();
  return program;
}

// Two long windows take both contexts and six short ones are refused behind
// them, so the order store is full when the last acquire is released at
// start + 38. With LATE_FIRE set that acquire waits on its port until the
// first long result leaves, near start + 225.
as::Program held_program() {
  auto window = [](unsigned serial, unsigned length, unsigned offset) {
    as::Acquire acquire;
    acquire.serial = serial;
    acquire.length = length;
    acquire.offset = offset;
    return acquire;
  };
  as::Program program;
  program << as::acquire(window(3, kHeldLength, 20)) << as::acquire(window(4, kHeldLength, 24));
  for (unsigned n = 0; n < kHeldRefused; ++n) program << as::acquire(window(5 + n, kWindowMin, 28 + 2 * n));
  as::Acquire held = window(kHeldSerial, kWindowMin, kHeldOffset);
  held.id = 4;
  program << as::acquire(held) << as::halt();
  return program;
}

// Rounds

enum class Source { Alignment, HostLoad, Realignment };

struct Round {
  std::string name;
  Source source = Source::Alignment;
  unsigned width = 4;
  // Alignment and LOAD_NOW: LOAD_VALUE + SYNC_WIDTH + 1 - Vo. Realignment:
  // TS(e) - E.
  int offset = 0;
  unsigned pulse = 4;  // cycles high, a glitch when below the width
  int host = 0;        // cycle of the LOAD_NOW load from L
  bool held = false;
};

struct Load {
  uint64_t cycle = 0;
  uint64_t value = 0;
};

// Vo is the timestamp that the load cycle L reads without a load
struct Plan {
  uint64_t start_ts = 0;
  uint64_t vo = 0;
  uint64_t load_cycle = 0;
  uint64_t edge = 0;
  uint64_t first_cycle = 0;  // every event is in its queue from here
  uint64_t last_cycle = 0;
  uint64_t load_value = 0;
  std::vector<Load> loads;
  std::vector<uint64_t> candidates;
  bool accepted = false;
  bool alarm = false;
  bool missing = false;
};

uint64_t plan_ts(const Plan& plan, uint64_t cycle) {
  uint64_t ts = plan.vo + (cycle - plan.load_cycle);
  for (const Load& load : plan.loads) {
    if (cycle >= load.cycle) ts = load.value + (cycle - load.cycle);
  }
  return ts;
}

bool moves_back(const Plan& plan) {
  for (const Load& load : plan.loads) {
    if (difference(load.value, plan_ts(plan, load.cycle - 1)) <= 0) return true;
  }
  return false;
}

// A deadline is reached in the first cycle whose timestamp is at or past it.
// It is due there when that timestamp equals it and late otherwise. A late
// deadline that the timestamp comes back to within three cycles is left
// out, because the specification does not fix whether it fires then.
enum class Due { OnTime, Late, Unfixed };

struct Reach {
  Due due = Due::Late;
  uint64_t cycle = 0;
};

Reach reach(const Plan& plan, uint64_t deadline) {
  for (uint64_t cycle = plan.first_cycle; cycle <= plan.last_cycle; ++cycle) {
    uint64_t ts = plan_ts(plan, cycle);
    if (difference(ts, deadline) < 0) continue;
    if (ts == deadline) return {Due::OnTime, cycle};
    for (uint64_t later = cycle + 1; later <= cycle + 3; ++later) {
      if (plan_ts(plan, later) == deadline) return {Due::Unfixed, cycle};
    }
    return {Due::Late, cycle};
  }
  return {Due::Unfixed, 0};
}

enum class Kind { Single, Head, Behind, Chain };

struct Event {
  Kind kind = Kind::Single;
  unsigned sequencer = 0;
  unsigned wave = 0;
  uint64_t deadline = 0;
  unsigned phase = 0;
  bool late_fire = false;
  bool fixed = true;  // the plan fixes whether it is on time
  bool acquire = false;
  Reach reached;
};

// An acquire whose result is checked once the ring is closed
struct Window {
  std::string name;
  unsigned channel = 0;
  uint64_t deadline = 0;
  bool dropped = false;
  bool late = false;
};

// An alarm record, raised in the cycle that accepts the pulse, e + W - 1
// or, read the other way, e + W
struct Alarm {
  std::string name;
  uint64_t edge_ts = 0;
  uint64_t accept_ts = 0;
};

struct Counts {
  uint32_t glitches = 0;
  uint32_t alarms = 0;
  uint32_t missing = 0;
  uint32_t syncs = 0;
  unsigned epoch = 0;
};

Counts model_counts(Harness& tb) {
  Counts counts;
  counts.glitches = tb.model.timebase_counter(KRK_TB_GLITCH_COUNT);
  counts.alarms = tb.model.timebase_counter(KRK_TB_ALARM_COUNT);
  counts.missing = tb.model.timebase_counter(KRK_TB_MISSING_COUNT);
  counts.syncs = tb.model.timebase_counter(KRK_TB_SYNC_COUNT);
  counts.epoch = tb.model.epoch();
  return counts;
}

void write_timebase64(Harness& tb, uint32_t low_offset, uint64_t value) {
  tb.write(KRK_WIN_TIMEBASE + low_offset, static_cast<uint32_t>(value));
  tb.write(KRK_WIN_TIMEBASE + low_offset + 4, static_cast<uint32_t>(value >> 32));
}

class SyncDue {
 public:
  SyncDue(Harness& tb, uint64_t latency) : tb_(tb), latency_(latency), acquires_(tb.full()) {
    tq_seen_.assign(kSequencers, 0);
    aq_seen_.assign(kSequencers, 0);
    late_fire_.assign(kSequencers, false);
  }

  void load_programs();
  void run(unsigned index, const Round& round);
  void check_windows(const std::vector<ResultRecord>& results);
  void check_alarms(const std::vector<ErrorRecord>& errors);
  unsigned events() const { return events_; }
  unsigned left_out() const { return left_out_; }

 private:
  void prepare_realignment(const Round& round);
  Plan plan_round(const Round& round, bool draft);
  std::vector<Event> place_events(const Round& round, const Plan& plan);
  void write_registers(const Plan& plan, const std::vector<Event>& events, bool held);
  void check_plan(const Round& round, const Plan& plan, const Counts& before);
  void check_events(const Round& round, const Plan& plan, const std::vector<Event>& events, size_t first_trigger);
  void check_counts(const Round& round, const Plan& plan, const std::vector<Event>& events, uint32_t mask);

  Harness& tb_;
  uint64_t latency_;
  bool acquires_;
  std::vector<uint32_t> tq_seen_;
  std::vector<uint32_t> aq_seen_;
  std::vector<bool> late_fire_;
  std::vector<Window> windows_;
  std::vector<Alarm> alarms_;
  unsigned held_rounds_ = 0;
  unsigned events_ = 0;
  unsigned left_out_ = 0;
};

void SyncDue::load_programs() {
  for (unsigned n = 0; n < kSingles; ++n) {
    tb_.load_program(sequencer_of(n), single_program(sequencer_of(n), acquires_).words());
  }
  for (unsigned n = 0; n < kPairs; ++n) {
    tb_.load_program(sequencer_of(kPairFirst + n), pair_program(sequencer_of(kPairFirst + n)).words());
  }
  for (unsigned n = 0; n < kChains; ++n) {
    tb_.load_program(sequencer_of(kChainFirst + n), chain_program(sequencer_of(kChainFirst + n)).words());
  }
  if (acquires_) tb_.load_program(sequencer_of(kHeld), held_program().words());
  tb_.progress("programs loaded on sequencers %u to %u", sequencer_of(0), sequencer_of(kLayout - 1));
}

// Bring the timestamp below E, so that the period written next reports no
// missing sync, then align with the period and REALIGN set
void SyncDue::prepare_realignment(const Round& round) {
  uint64_t aligned = tb_.ts() + kTimelineGap;
  uint64_t below = tb_.model.expected_edge() - 2000;
  write_timebase64(tb_, KRK_TB_LOAD_VALUE_LO, below);
  tb_.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW);
  tb_.tick(6);
  tb_.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, kPeriod);
  tb_.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_REALIGN);
  tb_.align(aligned, round.width);
}

// Cycles by which a load moves the timestamp, and the lead that keeps every
// deadline ahead of the pushes
int jump_of(const Round& round) {
  if (round.source != Source::Realignment) return round.offset;
  bool missing = round.offset + static_cast<int>(round.width) - 1 > static_cast<int>(kPeriod / 2) + 1;
  return missing ? static_cast<int>(kPeriod) - round.offset : -round.offset;
}

uint64_t lead_of(const Round& round) { return kLead + std::max(0, -jump_of(round)); }

// The plan of a round, from the present timestamp or E. A draft made before
// the timebase is set up differs from the final plan only by a shift, and it
// takes E a little ahead, because the real one may lie anywhere.
Plan SyncDue::plan_round(const Round& round, bool draft) {
  Plan plan;
  unsigned width = round.width;
  plan.accepted = round.pulse >= width;
  if (round.source == Source::Realignment) {
    uint64_t expected = draft ? tb_.ts() + 1000 : tb_.model.expected_edge();
    plan.vo = expected + round.offset + width + 1;
    plan.start_ts = plan.vo - lead_of(round);
    plan.load_cycle = tb_.cycle_of_ts(plan.vo);
    plan.edge = plan.load_cycle - width - 1;
    plan.first_cycle = tb_.cycle_of_ts(plan.start_ts) + 20;
    plan.last_cycle = plan.load_cycle + 400;

    // A pulse accepted after the missing-sync cycle E + P/2 + 1 meets the
    // next E, one accepted in that cycle the present one
    int accept = round.offset + static_cast<int>(width) - 1;
    plan.missing = plan.accepted && accept > static_cast<int>(kPeriod / 2) + 1;
    uint64_t against = plan.missing ? expected + kPeriod : expected;
    plan.alarm = plan.accepted && expected + round.offset != against;
    plan.candidates = {plan.vo, against + width + 1};
    if (plan.alarm) plan.loads.push_back({plan.load_cycle, against + width + 1});
    return plan;
  }

  plan.start_ts = tb_.ts() + std::max<uint64_t>(kStartLead, width + kLead + 30);
  plan.vo = plan.start_ts + lead_of(round);
  plan.load_cycle = tb_.cycle_of_ts(plan.vo);
  plan.edge = plan.load_cycle - width - 1;
  plan.first_cycle = tb_.cycle_of_ts(plan.start_ts) + 20;
  plan.last_cycle = plan.load_cycle + 400;
  plan.load_value = plan.vo + round.offset - width - 1;
  uint64_t aligned = plan.load_value + width + 1;
  plan.candidates = {plan.vo, aligned};
  if (plan.accepted) plan.loads.push_back({plan.load_cycle, aligned});
  if (round.source != Source::HostLoad) return plan;

  // LOAD_NOW wins over the alignment in its own cycle
  plan.candidates.push_back(plan.load_value);
  Load host{plan.load_cycle + round.host, plan.load_value};
  if (round.host == 0) plan.loads.clear();
  plan.loads.push_back(host);
  std::sort(plan.loads.begin(), plan.loads.end(), [](const Load& a, const Load& b) { return a.cycle < b.cycle; });
  return plan;
}

// A load that moves the timestamp back retires the acquires whose window
// deadline lies far ahead of it, from ACQ_LEAD + 1 cycles on. Whether that
// bound counts from the loaded value or the one after it is not fixed, so no
// acquire is pushed on it.
bool acquire_fixed(const Plan& plan, uint64_t deadline) {
  for (const Load& load : plan.loads) {
    bool back = difference(load.value, plan_ts(plan, load.cycle - 1)) <= 0;
    if (back && deadline + model::kAcqLead == load.value + model::kAcqLead + 1) return false;
  }
  return true;
}

// Each deadline next to a candidate on a sequencer of its own, with
// LATE_FIRE set on every other one and late ones again with the other
// setting. A late head with a due event behind it wherever the timestamp
// jumps forward, and two chains across the load.
std::vector<Event> SyncDue::place_events(const Round& round, const Plan& plan) {
  std::vector<Event> events;
  std::vector<uint64_t> deadlines;
  for (uint64_t candidate : plan.candidates) {
    for (int delta : {-1, 0, 1}) deadlines.push_back(candidate + delta);
  }
  std::sort(deadlines.begin(), deadlines.end());
  deadlines.erase(std::unique(deadlines.begin(), deadlines.end()), deadlines.end());

  // One-shot events
  std::vector<Event> late;
  unsigned slot = 0;
  for (uint64_t deadline : deadlines) {
    Reach reached = reach(plan, deadline);
    if (reached.due == Due::Unfixed) {
      tb_.info("%s: deadline Vo%s left out", round.name.c_str(), offset_str(difference(deadline, plan.vo)).c_str());
      ++left_out_;
      continue;
    }
    if (slot == kSingles) break;
    Event event;
    event.sequencer = sequencer_of(slot);
    event.wave = kWaveSingle;
    event.deadline = deadline;
    event.phase = slot % 6;
    event.late_fire = slot % 2 == 1;
    event.acquire = acquires_ && acquire_fixed(plan, deadline);
    event.reached = reached;
    events.push_back(event);
    if (reached.due == Due::Late) late.push_back(event);
    ++slot;
  }
  for (const Event& again : late) {
    if (slot == kSingles) break;
    Event event = again;
    event.sequencer = sequencer_of(slot);
    event.phase = slot % 6;
    event.late_fire = !again.late_fire;
    events.push_back(event);
    ++slot;
  }

  // Late head and due event behind it, at the last forward jump
  const Load* forward = nullptr;
  for (const Load& load : plan.loads) {
    if (difference(load.value, plan_ts(plan, load.cycle - 1)) > 1) forward = &load;
  }
  if (forward != nullptr) {
    uint64_t head = plan_ts(plan, forward->cycle - 1) + 1;
    Reach head_reach = reach(plan, head);
    for (unsigned n = 0; n < kPairs && head_reach.due == Due::Late; ++n) {
      uint64_t behind = forward->value + (n == 2 ? 1 : 0);
      Reach behind_reach = reach(plan, behind);
      if (behind_reach.due != Due::OnTime) continue;
      Event a;
      a.kind = Kind::Head;
      a.sequencer = sequencer_of(kPairFirst + n);
      a.wave = kWaveHead;
      a.deadline = head;
      a.phase = (n + 2) % 6;
      a.late_fire = n != 0;
      a.reached = head_reach;
      Event b = a;
      b.kind = Kind::Behind;
      b.wave = kWaveBehind;
      b.deadline = behind;
      b.reached = behind_reach;
      b.fixed = n != 2;
      events.push_back(a);
      events.push_back(b);
    }
  }

  // Chains
  for (unsigned n = 0; n < kChains; ++n) {
    Event chain;
    chain.kind = Kind::Chain;
    chain.sequencer = sequencer_of(kChainFirst + n);
    chain.wave = kWaveChain;
    chain.deadline = plan.vo - kChainBefore;
    chain.phase = (n + 4) % 6;
    chain.late_fire = n == 0;
    chain.fixed = false;
    events.push_back(chain);
  }
  return events;
}

void SyncDue::write_registers(const Plan& plan, const std::vector<Event>& events, bool held) {
  auto reg = [&](unsigned sequencer, unsigned r, uint32_t value) {
    tb_.write(krk_seq_reg(sequencer, KRK_SQ_REG(r)), value);
  };
  auto late_fire = [&](unsigned sequencer, bool on) {
    if (late_fire_[sequencer] == on) return;
    set_late_fire(tb_, sequencer, on);
    late_fire_[sequencer] = on;
  };
  auto cursor = [&](uint64_t deadline, unsigned phase) {
    return static_cast<uint32_t>(((deadline - plan.start_ts) << 3) | phase);
  };
  uint64_t head = 0;
  for (const Event& event : events) {
    switch (event.kind) {
      case Kind::Single:
        reg(event.sequencer, 1, cursor(event.deadline, 0));
        reg(event.sequencer, 2, event.phase);
        if (acquires_) reg(event.sequencer, 5, event.acquire ? 1 : 0);
        break;
      case Kind::Head:
        reg(event.sequencer, 1, cursor(event.deadline, event.phase));
        head = event.deadline;
        break;
      case Kind::Behind:
        reg(event.sequencer, 2, static_cast<uint32_t>(event.deadline - head) << 3);
        break;
      case Kind::Chain:
        reg(event.sequencer, 1, cursor(event.deadline, event.phase));
        reg(event.sequencer, 3, kChainPeriods[event.sequencer - sequencer_of(kChainFirst)]);
        reg(event.sequencer, 4, (kChainBefore + kChainCancel) << 3);
        break;
    }
    late_fire(event.sequencer, event.late_fire);
  }
  if (held) late_fire(sequencer_of(kHeld), true);
}

void SyncDue::run(unsigned index, const Round& round) {
  tb_.progress("round %u: %s", index, round.name.c_str());
  uint64_t now_cycle = tb_.cycle();
  bool held = round.held && acquires_;

  // Place the events on a draft and write their registers, which hold
  // cycles from the start only
  Plan draft = plan_round(round, true);
  std::vector<Event> events = place_events(round, draft);
  write_registers(draft, events, held);

  // Set up the timebase and fix the timeline
  if (round.source == Source::Realignment) prepare_realignment(round);
  Plan plan = plan_round(round, false);
  if (difference(plan.start_ts, tb_.ts()) < 60) tb_.fail("%s: start set up too late", round.name.c_str());
  for (Event& event : events) {
    event.deadline += plan.start_ts - draft.start_ts;
    event.reached.cycle += plan.load_cycle - draft.load_cycle;
  }

  // Load value, width and arm, then the pulse and the start
  if (round.source != Source::Realignment) {
    write_timebase64(tb_, KRK_TB_LOAD_VALUE_LO, plan.load_value);
    tb_.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, round.width);
    tb_.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  }
  if (tb_.last_write_accept() + 4 >= plan.edge) tb_.fail("%s: pulse set up too late", round.name.c_str());
  tb_.sync.pulse(plan.edge, round.pulse);
  uint32_t mask = 0;
  for (const Event& event : events) mask |= 1u << event.sequencer;
  if (held) mask |= 1u << sequencer_of(kHeld);
  size_t first_trigger = tb_.wavegen.triggers().size();
  tb_.start_at(mask, plan.start_ts);
  Counts before = model_counts(tb_);

  // LOAD_NOW in its cycle. The write keeps the arm, as a write of CTRL must.
  if (round.source == Source::HostLoad) {
    uint64_t handshake = plan.load_cycle + round.host - 4;
    tb_.axil.set_stall(0.0);
    write_accepted_in(tb_, KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW | KRK_TB_CTRL_SYNC_ARM, handshake,
                      latency_, round.name);
    tb_.axil.set_stall(kMasterStall);
  }

  // Run past the load, then disarm and stop the period
  while (tb_.cycle() <= plan.load_cycle + 3) tb_.tick();
  if (round.source == Source::Realignment) tb_.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  tb_.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, 0);
  int64_t back = 0;
  for (const Load& load : plan.loads) back = std::max(back, -difference(load.value, plan_ts(plan, load.cycle - 1)));
  uint64_t end = plan.load_cycle + kRun + back;
  if (held) end = std::max<uint64_t>(end, plan.load_cycle + kHeldRun);
  while (tb_.cycle() < end) tb_.tick();
  wait_stopped(tb_, mask, 3000);
  settle(tb_, 20);

  check_plan(round, plan, before);
  check_events(round, plan, events, first_trigger);
  check_counts(round, plan, events, mask);
  check_errors(tb_, round.name);

  // Windows of the one-shot acquires, where no load moves the timestamp back
  if (acquires_ && !moves_back(plan)) {
    for (const Event& event : events) {
      if (event.kind != Kind::Single || !event.acquire) continue;
      Window window;
      window.name = round.name + ", sequencer " + std::to_string(event.sequencer);
      window.channel = event.sequencer;
      window.deadline = event.deadline + model::kAcqLead;
      Due opening = reach(plan, window.deadline).due;
      if (opening == Due::Unfixed) continue;
      bool late = event.reached.due == Due::Late;
      window.dropped = late && !event.late_fire;
      window.late = late || opening == Due::Late;
      windows_.push_back(window);
    }
  }
  if (plan.alarm) {
    uint64_t edge_ts = plan_ts(plan, plan.edge);
    alarms_.push_back({round.name, edge_ts, edge_ts + round.width - 1});
  }
  held_rounds_ += held;
  events_ += static_cast<unsigned>(events.size());
  tb_.progress("round %u: %zu events around L = cycle %llu, %llu cycles", index, events.size(),
               static_cast<unsigned long long>(plan.load_cycle),
               static_cast<unsigned long long>(tb_.cycle() - now_cycle));
}

// The model's timebase follows the plan, and its counters moved as the
// specification says
void SyncDue::check_plan(const Round& round, const Plan& plan, const Counts& before) {
  const char* name = round.name.c_str();
  for (uint64_t cycle = plan.load_cycle - 3; cycle <= plan.load_cycle + 3; ++cycle) {
    uint64_t ts = tb_.model.ts_at(cycle);
    tb_.check(ts == plan_ts(plan, cycle), "%s: model reads %llu in cycle L%s, the plan %llu", name,
              static_cast<unsigned long long>(ts), offset_str(difference(cycle, plan.load_cycle)).c_str(),
              static_cast<unsigned long long>(plan_ts(plan, cycle)));
  }
  Counts after = model_counts(tb_);
  unsigned loads = static_cast<unsigned>(plan.loads.size());
  tb_.check(after.syncs - before.syncs == (plan.accepted ? 1u : 0u), "%s: model counted %u syncs", name,
            after.syncs - before.syncs);
  tb_.check(after.glitches - before.glitches == (plan.accepted ? 0u : 1u), "%s: model counted %u glitches", name,
            after.glitches - before.glitches);
  tb_.check(after.alarms - before.alarms == (plan.alarm ? 1u : 0u), "%s: model counted %u alarms", name,
            after.alarms - before.alarms);
  tb_.check(after.missing - before.missing == (plan.missing ? 1u : 0u), "%s: model counted %u missing syncs", name,
            after.missing - before.missing);
  tb_.check(((after.epoch - before.epoch) & 3) == (loads & 3), "%s: model epoch moved from %u to %u over %u loads",
            name, before.epoch, after.epoch, loads);
  check_timebase(tb_, round.name);
}

// Every one-shot event fires once in the cycle its deadline is reached, at
// its phase, or it is late: fired flagged with LATE_FIRE set and dropped
// without. A due event behind a late head at a forward jump fires on time.
// A chain fires unflagged only in cycles that read one of its deadlines.
void SyncDue::check_events(const Round& round, const Plan& plan, const std::vector<Event>& events,
                           size_t first_trigger) {
  const std::vector<Trigger>& all = tb_.wavegen.triggers();
  for (const Event& event : events) {
    std::vector<Trigger> seen;
    for (size_t n = first_trigger; n < all.size(); ++n) {
      if (all[n].port == event.sequencer && all[n].wave == event.wave) seen.push_back(all[n]);
    }
    std::string name = round.name + ", sequencer " + std::to_string(event.sequencer) + ", deadline Vo" +
                       offset_str(difference(event.deadline, plan.vo));
    for (const Trigger& trigger : seen) {
      tb_.check(trigger.fine_delay == event.phase && trigger.amplitude == amplitude_of(event.sequencer),
                "%s: trigger %s, expected phase %u", name.c_str(), trigger.str().c_str(), event.phase);
    }

    if (event.kind == Kind::Chain) {
      unsigned period = kChainPeriods[event.sequencer - sequencer_of(kChainFirst)];
      for (const Trigger& trigger : seen) {
        if (trigger.late) continue;
        int64_t from_first = difference(tb_.model.ts_at(trigger.cycle), event.deadline);
        tb_.check(from_first >= 0 && from_first % period == 0,
                  "%s: chain of period %u fires unflagged in cycle %llu, which reads D%s", name.c_str(), period,
                  static_cast<unsigned long long>(trigger.cycle), offset_str(from_first).c_str());
      }
      tb_.info("%s: chain of period %u fired %zu times", name.c_str(), period, seen.size());
      continue;
    }

    if (!event.fixed) {
      bool ok = seen.size() <= 1 && (seen.empty() || seen[0].late || seen[0].cycle == event.reached.cycle);
      tb_.check(ok, "%s: %zu triggers%s, expected at most one, unflagged only in cycle L%s", name.c_str(),
                seen.size(), seen.empty() ? "" : (", first " + seen[0].str()).c_str(),
                offset_str(difference(event.reached.cycle, plan.load_cycle)).c_str());
    } else if (event.reached.due == Due::OnTime) {
      bool ok = seen.size() == 1 && !seen[0].late && seen[0].cycle == event.reached.cycle;
      tb_.check(ok, "%s: %zu triggers%s, expected one on time in cycle L%s", name.c_str(), seen.size(),
                seen.empty() ? "" : (", first " + seen[0].str()).c_str(),
                offset_str(difference(event.reached.cycle, plan.load_cycle)).c_str());
    } else if (event.late_fire) {
      bool ok = seen.size() == 1 && seen[0].late && seen[0].cycle >= event.reached.cycle;
      tb_.check(ok, "%s: %zu triggers%s, expected one fired late", name.c_str(), seen.size(),
                seen.empty() ? "" : (", first " + seen[0].str()).c_str());
    } else {
      tb_.check(seen.empty(), "%s: %zu triggers, first %s, expected it dropped", name.c_str(), seen.size(),
                seen.empty() ? "" : seen[0].str().c_str());
    }
  }
}

// Late counts against the model, and against the plan for the one-shot
// events and the heads with an event due behind them
void SyncDue::check_counts(const Round& round, const Plan& plan, const std::vector<Event>& events, uint32_t mask) {
  std::vector<int> owed(kSequencers, -1);
  std::vector<bool> acquired(kSequencers, false);
  for (const Event& event : events) {
    unsigned s = event.sequencer;
    bool counted = event.kind == Kind::Single || (event.kind == Kind::Head && s != sequencer_of(kPairFirst + 2));
    if (counted) owed[s] = std::max(owed[s], 0) + (event.reached.due == Due::Late ? 1 : 0);
    if (event.kind == Kind::Single) acquired[s] = event.acquire;
  }
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((mask >> s) & 1)) continue;
    std::string name = round.name + ", sequencer " + std::to_string(s);
    model::SequencerView view = tb_.model.sequencer(s);
    uint32_t tq = tb_.read(krk_seq_reg(s, KRK_SQ_TQ_LATE_COUNT));
    tb_.check(tq == view.tq_late, "%s: TQ_LATE_COUNT %u, expected %u", name.c_str(), tq, view.tq_late);
    if (owed[s] >= 0) {
      tb_.check(tq - tq_seen_[s] == static_cast<uint32_t>(owed[s]), "%s: %u late trigger events, the plan has %d",
                name.c_str(), tq - tq_seen_[s], owed[s]);
    }
    tq_seen_[s] = tq;
    if (!acquires_) continue;
    uint32_t aq = tb_.read(krk_seq_reg(s, KRK_SQ_AQ_LATE_COUNT));
    tb_.check(aq == view.aq_late, "%s: AQ_LATE_COUNT %u, expected %u", name.c_str(), aq, view.aq_late);
    if (acquired[s] && !moves_back(plan)) {
      tb_.check(aq - aq_seen_[s] == static_cast<uint32_t>(owed[s]), "%s: %u late acquire events, the plan has %d",
                name.c_str(), aq - aq_seen_[s], owed[s]);
    }
    aq_seen_[s] = aq;
  }
}

// One result for every acquire on time or fired late, opened on D when it
// was on time, and one late result for every held acquire
void SyncDue::check_windows(const std::vector<ResultRecord>& results) {
  for (const Window& window : windows_) {
    std::vector<ResultRecord> own;
    for (const ResultRecord& result : results) {
      uint64_t from = (result.open_time - window.deadline) & kOpenMask;
      bool near = from < 200 || from > kOpenMask - 20;
      if (result.channel == window.channel && result.serial == kSingleSerial && near) own.push_back(result);
    }
    const char* name = window.name.c_str();
    if (window.dropped) {
      tb_.check(own.empty(), "%s: %zu results, expected the acquire dropped", name, own.size());
    } else if (!window.late) {
      bool ok = own.size() == 1 && !(own[0].flags & (FLAG_LATE | FLAG_REFUSED)) &&
                own[0].open_time == (window.deadline & kOpenMask);
      tb_.check(ok, "%s: %zu results%s, expected one on time opened at %llu", name, own.size(),
                own.empty() ? "" : (", first " + own[0].str()).c_str(),
                static_cast<unsigned long long>(window.deadline));
    } else {
      bool ok = own.size() == 1 && (own[0].flags & FLAG_LATE) && !(own[0].flags & FLAG_REFUSED);
      tb_.check(ok, "%s: %zu results%s, expected one late", name, own.size(),
                own.empty() ? "" : (", first " + own[0].str()).c_str());
    }
  }
  unsigned held = 0;
  for (const ResultRecord& result : results) {
    if (result.channel != sequencer_of(kHeld) || result.serial != kHeldSerial) continue;
    ++held;
    tb_.check((result.flags & FLAG_LATE) && !(result.flags & FLAG_REFUSED), "held acquire: result %s, expected late",
              result.str().c_str());
  }
  tb_.check(held == held_rounds_, "held acquires: %u results, expected %u", held, held_rounds_);
  tb_.progress("%zu one-shot windows and %u held acquires checked on the ring", windows_.size(), held);
}

// The alarm records carry the timestamp of their acceptance cycle, which
// is before the load
void SyncDue::check_alarms(const std::vector<ErrorRecord>& errors) {
  for (const Alarm& alarm : alarms_) {
    std::vector<ErrorRecord> own;
    for (const ErrorRecord& record : errors) {
      bool ours = record.source == SOURCE_TIMEBASE && record.cause == CAUSE_SYNC_ALARM &&
                  record.detail == (alarm.edge_ts & kErrorDetailMask);
      if (ours) own.push_back(record);
    }
    bool ok = own.size() == 1 && (own[0].timestamp == alarm.accept_ts || own[0].timestamp == alarm.accept_ts + 1);
    tb_.check(ok, "%s: %zu alarm records for the edge at %llu%s, expected one stamped %llu or %llu", alarm.name.c_str(),
              own.size(), static_cast<unsigned long long>(alarm.edge_ts),
              own.empty() ? "" : (", first " + own[0].str()).c_str(),
              static_cast<unsigned long long>(alarm.accept_ts), static_cast<unsigned long long>(alarm.accept_ts + 1));
  }
  tb_.progress("%zu alarm records checked", alarms_.size());
}

std::vector<Round> rounds() {
  constexpr int kHalf = static_cast<int>(kPeriod / 2);
  return {
      {"alignment of width 1, two ahead", Source::Alignment, 1, 2, 1},
      {"alignment of width 4, one ahead", Source::Alignment, 4, 1, 4},
      {"alignment of width 4, three back", Source::Alignment, 4, -3, 6},
      {"alignment of width 255, five ahead", Source::Alignment, 255, 5, 255},
      {"realignment four early", Source::Realignment, 4, -4, 4, 0, true},
      {"realignment three late", Source::Realignment, 4, 3, 5, 0, true},
      {"realignment of width 1, two early", Source::Realignment, 1, -2, 1},
      {"pulse on E", Source::Realignment, 4, 0, 4},
      {"glitch of 3 cycles at width 4, armed", Source::Alignment, 4, 3, 3},
      {"glitch of 254 cycles at width 255, armed", Source::Alignment, 255, 3, 254},
      {"glitch of 3 cycles at width 4, three before E", Source::Realignment, 4, -3, 3},
      {"LOAD_NOW in the cycle of an alignment", Source::HostLoad, 4, 3, 4, 0},
      {"LOAD_NOW a cycle before an alignment", Source::HostLoad, 4, 3, 4, -1},
      {"LOAD_NOW a cycle after an alignment", Source::HostLoad, 4, 3, 4, 1},
      {"realignment accepted a cycle after a missing sync", Source::Realignment, 4, kHalf + 3 - 4, 4},
  };
}

// The pulse is accepted in the first cycle whose timestamp is past
// E + SYNC_PERIOD/2, so no missing sync is counted and it realigns to E
Round missing_cycle_round() {
  return {"realignment accepted in the missing-sync cycle", Source::Realignment, 4, static_cast<int>(kPeriod / 2) + 2 - 4,
          4};
}

// Realignments forward and far back, whose alarm records are stamped in
// the timeline before the load
std::vector<Round> alarm_rounds() {
  constexpr int kHalf = static_cast<int>(kPeriod / 2);
  return {
      {"realignment four early", Source::Realignment, 4, -4, 4},
      {"realignment three late", Source::Realignment, 4, 3, 5},
      {"realignment accepted a cycle before the missing-sync cycle", Source::Realignment, 4, kHalf + 1 - 4, 4},
  };
}

void run_rounds(Harness& tb, const std::vector<Round>& plan, bool alarm_times = false) {
  align(tb);
  std::vector<ErrorRecord> errors;
  std::vector<ResultRecord> results;
  collect_ring_records(tb, errors, results);
  tb.axil.set_stall(0.0);
  uint64_t latency = write_latency(tb, KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  tb.axil.set_stall(kMasterStall);

  SyncDue test(tb, latency);
  test.load_programs();
  for (unsigned n = 0; n < plan.size(); ++n) test.run(n, plan[n]);
  tb.progress("%zu rounds with %u events, %u deadlines left out", plan.size(), test.events(), test.left_out());

  // Records and results on the ring, matched to the model as it closes
  tb.close_default_ring();
  tb.progress("ring closed with %zu results and %zu error records", results.size(), errors.size());
  if (tb.full()) test.check_windows(results);
  if (alarm_times) test.check_alarms(errors);
  check_irq(tb);
}

}  // namespace

// Trigger and acquire events due at, before and after the timestamps that a
// sync alignment, a realignment, a LOAD_NOW beside an alignment, a pulse on
// E and glitches would load, on both builds
KRK_TEST(sync_due, false) {
  tb.set_watchdog(200000);
  run_rounds(tb, rounds());
}

// A pulse accepted in the missing-sync cycle, alone, because the design
// counts a missing sync there
KRK_TEST(sync_due_missing, false) {
  tb.set_watchdog(20000);
  run_rounds(tb, {missing_cycle_round()});
}

// Timestamps of the alarm records of three realignments
KRK_TEST(sync_due_alarm_time, false) {
  tb.set_watchdog(40000);
  run_rounds(tb, alarm_rounds(), true);
}

namespace {

constexpr unsigned kTwoEvents = 10;

}  // namespace

// One pulse aligns both chips two cycles ahead, with six events at the first
// aligned timestamp, one at each phase, and events next to it, at three
// widths
KRK_TWO_CHIP_TEST(sync_due_two) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(60000);
  align_both(full);
  for (Harness* chip : {&full, &drive}) {
    for (unsigned n = 0; n < kTwoEvents; ++n) {
      unsigned s = kSequencers - kTwoEvents + n;
      chip->load_program(s, single_program(s, false).words());
    }
  }

  // Six at the first aligned timestamp Vo + 2, then Vo - 1 on time, Vo
  // dropped, Vo + 1 fired late and Vo + 3, as cycles from L and Vo
  struct Placed {
    int deadline;
    unsigned phase;
    bool late_fire;
    bool late;
    int cycle;
  };
  std::vector<Placed> placed;
  for (unsigned phase = 0; phase < 6; ++phase) placed.push_back({2, phase, false, false, 0});
  placed.push_back({-1, 1, false, false, -1});
  placed.push_back({0, 2, false, true, 0});
  placed.push_back({1, 3, true, true, 0});
  placed.push_back({3, 4, false, false, 1});
  uint32_t mask = 0;
  for (Harness* chip : {&full, &drive}) {
    for (unsigned n = 0; n < kTwoEvents; ++n) {
      unsigned s = kSequencers - kTwoEvents + n;
      chip->write(krk_seq_reg(s, KRK_SQ_REG(1)), static_cast<uint32_t>(kLead + placed[n].deadline) << 3);
      chip->write(krk_seq_reg(s, KRK_SQ_REG(2)), placed[n].phase);
      set_late_fire(*chip, s, placed[n].late_fire);
      mask |= 1u << s;
    }
  }

  for (unsigned width : {1u, 4u, 255u}) {
    std::string what = "alignment of width " + std::to_string(width);
    full.progress("%s on both chips", what.c_str());
    uint64_t start_ts = full.ts() + std::max<uint64_t>(kStartLead, width + kLead + 40);
    uint64_t vo = start_ts + kLead;
    uint64_t load_cycle = full.cycle_of_ts(vo);
    uint64_t first = vo + 2;
    full.check(drive.cycle_of_ts(vo) == load_cycle, "%s: the chips disagree on the cycle of %llu", what.c_str(),
               static_cast<unsigned long long>(vo));

    // Arm both, then one pulse and one start time for both
    for (Harness* chip : {&full, &drive}) {
      write_timebase64(*chip, KRK_TB_LOAD_VALUE_LO, first - width - 1);
      chip->write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, width);
      chip->write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
    }
    uint64_t edge = load_cycle - width - 1;
    if (full.cycle() + 5 >= edge) full.fail("%s: pulse set up too late", what.c_str());
    full.sync.pulse(edge, width);
    size_t full_first = full.wavegen.triggers().size();
    size_t drive_first = drive.wavegen.triggers().size();
    full.start_at(mask, start_ts);
    drive.start_at(mask, start_ts);
    while (full.cycle() < load_cycle + kRun) full.tick();
    wait_both_stopped(full, mask, mask, 2000);
    settle(full, 20);

    // Both loads, then the triggers of each chip against the plan and each other
    for (Harness* chip : {&full, &drive}) {
      chip->check(chip->model.last_load_cycle() == load_cycle && chip->model.ts_at(load_cycle) == first,
                  "%s: %s model did not load %llu in cycle %llu", what.c_str(), chip->name().c_str(),
                  static_cast<unsigned long long>(first), static_cast<unsigned long long>(load_cycle));
      const auto& all = chip->wavegen.triggers();
      size_t from = chip == &full ? full_first : drive_first;
      for (unsigned n = 0; n < kTwoEvents; ++n) {
        unsigned s = kSequencers - kTwoEvents + n;
        std::vector<Trigger> seen;
        for (size_t k = from; k < all.size(); ++k) {
          if (all[k].port == s) seen.push_back(all[k]);
        }
        const Placed& p = placed[n];
        bool ok = p.late ? (p.late_fire ? seen.size() == 1 && seen[0].late : seen.empty())
                         : seen.size() == 1 && !seen[0].late && seen[0].cycle == load_cycle + p.cycle;
        ok = ok && (seen.empty() || seen[0].fine_delay == p.phase);
        chip->check(ok, "%s, %s, sequencer %u: %zu triggers%s for deadline Vo%s", what.c_str(), chip->name().c_str(),
                    s, seen.size(), seen.empty() ? "" : (", first " + seen[0].str()).c_str(),
                    offset_str(p.deadline).c_str());
      }
      check_timebase(*chip, what + ", " + chip->name());
    }
    compare_triggers(full, full_first, drive_first, what);
  }

  for (Harness* chip : {&full, &drive}) check_errors(*chip, chip->name());
}

}  // namespace krk::tests
