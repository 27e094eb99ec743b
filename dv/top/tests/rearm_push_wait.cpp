// Pushes that meet periodic re-arms over many phases

#include <algorithm>
#include <array>
#include <deque>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr uint64_t kFirstIssue = 3;
constexpr unsigned kPushBuffer = 2;
constexpr unsigned kQueueDepth = 16;
constexpr unsigned kChainId = 1;
constexpr unsigned kChainSerial = 15;
constexpr unsigned kSpinReg = 5;
constexpr unsigned kShortPeriodReg = 3;
constexpr unsigned kTriggerRounds = 25;
constexpr unsigned kFullRounds = 24;
constexpr unsigned kAcquireRounds = 15;
constexpr uint64_t kTriggerFirstDue = 40;
constexpr uint64_t kAcquireFirstDue = 90;
constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;

// Acquire rounds hold the chain's window, the probe's window and the other
// windows of a burst, with never more than two open at once. Every acquire
// leaves its queue at least six cycles away from the cycle in which an
// earlier result leaves the integrator, because the context it takes
// depends on that order.
constexpr unsigned kAcquireSpacing = kWindowMin + 4;
constexpr unsigned kAcquireAfterProbe = kWindowMin + 34;
constexpr unsigned kAcquirePeriod = 3 * kWindowMin + 64;

// Offsets of the filler departures of a full queue from the chain's fires.
// A filler due in the fire cycle would meet the chain on the port.
constexpr std::array<int, 6> kFillerGaps = {-1, 2, -2, 1, -4, 3};

enum class Kind { kTrigger, kFull, kAcquire };

// One push. Timestamps are relative to the start.
struct Push {
  uint64_t deadline = 0;
  unsigned phase = 0;
  unsigned id = 0;
  unsigned wave = 0;
  unsigned serial = 0;
  bool probe = false;
  bool ends = false;  // period 2, so that its chain ends as it leaves late
  uint64_t issue = 0;
  uint64_t take = 0;
  uint64_t place = 0;
  bool late = false;
  uint64_t port = 0;  // fire, or release of an acquire
};

// Burst length, the index of its probe, and the cycle in which the probe
// is taken when nothing waits, counted from the kept cycle
struct Shape {
  unsigned length = 0;
  unsigned probe = 0;
  int offset = 0;
};

struct Plan {
  std::string name;
  unsigned sequencer = 0;
  Kind kind = Kind::kTrigger;
  bool late_fire = false;
  unsigned period = 0;
  unsigned chain_phase = 0;
  uint64_t first_due = 0;
  std::vector<uint64_t> words;
  std::vector<uint64_t> cost;  // cycles from the issue of each instruction to the next
  std::vector<int> push_of;    // push index of each instruction, or -1
  std::vector<Push> pushes;
  std::vector<uint64_t> issue;
  uint64_t cancel = 0;
  std::vector<uint64_t> chain;  // port cycles of the chain's fires or releases

  // What the rounds reach
  unsigned waited = 0;   // pushes taken in the cycle before a placement
  unsigned refused = 0;  // cycles in which the queue refuses a buffered push
  unsigned kept_full = 0;  // placements in a full queue with a push buffered
  unsigned stalls = 0;   // cycles in which a push finds the buffer full
  unsigned late = 0;
  unsigned ends = 0;
};

bool acquire(const Plan& plan) { return plan.kind == Kind::kAcquire; }
uint64_t lead_of(const Plan& plan) { return acquire(plan) ? model::kAcqLead : 0; }

// Port cycle of the chain's k-th fire, or the cycle of its k-th release,
// which is the cycle that the queue keeps for its placement
uint64_t chain_cycle(const Plan& plan, unsigned k) { return plan.first_due - lead_of(plan) + uint64_t{k} * plan.period; }

std::vector<Shape> shapes(unsigned longest) {
  std::vector<Shape> list;
  for (unsigned length = 1; length <= longest; ++length) {
    for (unsigned probe = 0; probe < length; ++probe) {
      for (int offset = -2; offset <= 2; ++offset) list.push_back({length, probe, offset});
    }
  }
  return list;
}

// Issue, take, placement and fire of every push from the rules of the
// sequencer and the queue. A push waits while it finds two events in the
// buffer at the start of its cycle. The queue takes the oldest buffered
// push while it holds fewer than 16 events, a slot counting as free from
// the port cycle of the event that left it, from the cycle after for an
// event whose chain ends, and never for the chain. It places a taken push
// in the next cycle unless that cycle is kept for a re-arm or a chain end,
// and then the push waits a cycle and the queue takes nothing meanwhile. A
// push placed two cycles before its release is on time, and a late one
// leaves in its first cycle at the head.
void simulate(Plan& plan) {
  std::set<uint64_t> kept;
  uint64_t horizon = kFirstIssue + (plan.words.size() + plan.pushes.size() + 2) * plan.period;
  for (unsigned k = 0; chain_cycle(plan, k) < (plan.cancel != 0 ? plan.cancel : horizon); ++k) {
    kept.insert(chain_cycle(plan, k));
  }
  plan.waited = plan.refused = plan.kept_full = plan.stalls = plan.late = plan.ends = 0;
  plan.issue.assign(plan.words.size(), 0);
  std::deque<int> buffer;
  std::vector<int> held_events;
  size_t next = 0;
  uint64_t next_free = kFirstIssue;
  uint64_t waiting_until = 0;
  for (uint64_t x = kFirstIssue; next < plan.words.size() || !buffer.empty(); ++x) {
    size_t held = buffer.size();
    unsigned occupancy = 1;
    for (int index : held_events) {
      const Push& push = plan.pushes[index];
      occupancy += push.port + (push.ends ? 1 : 0) > x;
    }

    // Take the oldest buffered push
    if (!buffer.empty() && plan.pushes[buffer.front()].issue < x) {
      if (occupancy >= kQueueDepth) {
        plan.kept_full += kept.count(x) != 0;
      } else if (waiting_until > x) {
        ++plan.refused;
      } else {
        Push& push = plan.pushes[buffer.front()];
        buffer.pop_front();
        push.take = x;
        push.place = kept.count(x + 1) ? x + 2 : x + 1;
        if (push.place == x + 2) {
          waiting_until = x + 2;
          ++plan.waited;
        }
        uint64_t release = push.deadline - lead_of(plan);
        push.late = push.place + 2 > release;
        push.port = push.late ? push.place + 2 : release;
        plan.late += push.late;
        plan.ends += push.ends;
        if (push.ends) kept.insert(push.port);
        held_events.push_back(static_cast<int>(&push - plan.pushes.data()));
      }
    }

    // Issue the next instruction
    if (next >= plan.words.size() || x < next_free) continue;
    int index = plan.push_of[next];
    if (index >= 0 && held >= kPushBuffer) {
      ++plan.stalls;
      continue;
    }
    if (index >= 0) {
      plan.pushes[index].issue = x;
      buffer.push_back(index);
    }
    plan.issue[next] = x;
    next_free = x + plan.cost[next];
    ++next;
  }
}

// First cycle free for the next instruction of a partly built program
uint64_t next_issue(Plan& plan) {
  if (plan.words.empty()) return kFirstIssue;
  simulate(plan);
  return plan.issue.back() + plan.cost.back();
}

void emit(Plan& plan, uint64_t word, int push = -1, uint64_t cost = 1) {
  plan.words.push_back(word);
  plan.cost.push_back(cost);
  plan.push_of.push_back(push);
}

// Spend cycles up to the issue cycle given: a one-instruction DBNZ loop of
// n turns takes 3n - 2 cycles after the load of its count, and NOPs make up
// the rest
void pad_to(Harness& tb, Plan& plan, uint64_t issue) {
  uint64_t free = next_issue(plan);
  if (free > issue) {
    tb.fail("%s: an instruction due at start + %llu can issue only at start + %llu", plan.name.c_str(),
            static_cast<unsigned long long>(issue), static_cast<unsigned long long>(free));
    return;
  }
  uint64_t gap = issue - free;
  if (gap >= 4) {
    uint64_t turns = (gap - 1 + 2) / 3;
    emit(plan, as::li(kSpinReg, static_cast<uint32_t>(turns)));
    emit(plan, as::dbnz(kSpinReg, static_cast<unsigned>(plan.words.size())), -1, 3 * turns - 2);
    gap -= 3 * turns - 1;
  }
  for (; gap > 0; --gap) emit(plan, as::nop());
}

unsigned chain_wave(const Plan& plan) { return 0x3c0 + plan.sequencer; }
unsigned wave_of(const Plan& plan, size_t push) { return 0x100 + ((plan.sequencer * 64 + push) & 0x2bf); }
unsigned amplitude_of(const Plan& plan) { return 0x1400 + plan.sequencer; }

void emit_push(Plan& plan, Push push, uint64_t cursor) {
  size_t index = plan.pushes.size();
  push.id = 2 + index % 250;
  uint32_t offset = static_cast<uint32_t>(push.deadline - cursor);
  if (acquire(plan)) {
    push.serial = 1 + index % 14;
    as::Acquire window;
    window.serial = push.serial;
    window.id = push.id;
    window.offset = offset;
    plan.pushes.push_back(push);
    emit(plan, as::acquire(window), static_cast<int>(index));
  } else {
    push.wave = wave_of(plan, index);
    as::Play play;
    play.wave = push.wave;
    play.amplitude = amplitude_of(plan);
    play.id = push.id;
    play.period_reg = push.ends ? kShortPeriodReg : 0;
    play.offset = offset;
    plan.pushes.push_back(push);
    emit(plan, as::play(play), static_cast<int>(index));
  }
}

// A round aims at one kept cycle: the placement of the chain's re-arm, or
// with ending set the port cycle of a late event of period 2 pushed just
// before, whose chain ends there. The probe gets the shortest lead, so that
// it is late exactly when its placement slips, and the other pushes get room
// to slip a cycle and stay on time. CURSOR_SYNC takes the cursor to the
// issue cycle first, so that every round also shows the cycles that the
// sequencer lost before it.
void emit_round(Harness& tb, Plan& plan, uint64_t kept, unsigned phase, const Shape& shape, bool ending) {
  uint64_t first = kept + shape.offset - 1 - shape.probe;
  uint64_t sync = ending ? kept - 6 : acquire(plan) ? first - 1 : first - 2;
  pad_to(tb, plan, sync);
  emit(plan, as::cursor_sync(0));
  if (!acquire(plan)) emit(plan, as::advance(0, phase));
  if (ending) {
    Push late;
    late.ends = true;
    late.phase = phase;
    late.deadline = sync;
    emit_push(plan, late, sync);
    pad_to(tb, plan, first);
  }

  unsigned other = 0;
  for (unsigned n = 0; n < shape.length; ++n) {
    Push push;
    push.phase = phase;
    push.probe = n == shape.probe;
    if (push.probe) {
      push.deadline = first + n + 4 + lead_of(plan);
    } else if (acquire(plan)) {
      push.deadline = kept + model::kAcqLead + kAcquireAfterProbe + other++ * kAcquireSpacing;
    } else {
      push.deadline = kept + 10 + 2 * n;
    }
    emit_push(plan, push, sync);
  }
}

// Departure of the j-th filler of a full queue
uint64_t filler_due(const Plan& plan, unsigned j) {
  return chain_cycle(plan, j + 1) + kFillerGaps[j % kFillerGaps.size()];
}

// A full queue holds the chain and 15 fillers. Each round pushes a probe on
// a synced cursor and a filler for a later round, so that both wait in the
// buffer and the probe is taken, late, when the round's filler leaves. A
// fire of the chain frees no slot, because its re-arm takes it back. Every
// third probe has a period of 2 and ends its chain as it leaves, and its
// slot is free only from the cycle after its port cycle, which the queue
// keeps for the placement.
void emit_full_rounds(Plan& plan, unsigned rounds) {
  for (unsigned j = 0; j + 1 < kQueueDepth; ++j) {
    Push filler;
    filler.deadline = filler_due(plan, j);
    filler.phase = plan.chain_phase;
    emit_push(plan, filler, 0);
  }
  for (unsigned round = 0; round < rounds; ++round) {
    unsigned phase = (round + plan.sequencer) % 6;
    uint64_t sync = next_issue(plan);
    emit(plan, as::cursor_sync(0));
    emit(plan, as::advance(0, phase));
    Push probe;
    probe.probe = true;
    probe.ends = round % 3 == 2;
    probe.phase = phase;
    probe.deadline = sync + 6;
    emit_push(plan, probe, sync);
    Push filler;
    filler.phase = phase;
    filler.deadline = filler_due(plan, round + kQueueDepth - 1);
    emit_push(plan, filler, sync);
  }
}

Plan build(Harness& tb, unsigned sequencer, Kind kind, unsigned rotate) {
  Plan plan;
  plan.sequencer = sequencer;
  plan.kind = kind;
  plan.late_fire = sequencer % 2 == 1;
  plan.period = acquire(plan) ? kAcquirePeriod : kind == Kind::kFull ? 30 + sequencer % 12 : 48 + sequencer % 12;
  plan.chain_phase = acquire(plan) ? 0 : (sequencer * 5 + 1) % 6;
  plan.first_due = acquire(plan) ? kAcquireFirstDue : kTriggerFirstDue + sequencer % 7;
  const char* what = kind == Kind::kAcquire ? "acquire chain" : kind == Kind::kFull ? "full trigger queue" : "trigger chain";
  plan.name = std::string(what) + " of period " + std::to_string(plan.period) +
              (plan.late_fire ? ", late fired" : ", late dropped") + ", sequencer " + std::to_string(sequencer);

  // The chain, pushed on a cursor at the start
  emit(plan, as::li(2, plan.period));
  emit(plan, as::li(kShortPeriodReg, 2));
  if (acquire(plan)) {
    as::Acquire chain;
    chain.serial = kChainSerial;
    chain.id = kChainId;
    chain.period_reg = 2;
    chain.offset = static_cast<uint32_t>(plan.first_due);
    emit(plan, as::acquire(chain));
  } else {
    emit(plan, as::advance(0, plan.chain_phase));
    as::Play chain;
    chain.wave = chain_wave(plan);
    chain.amplitude = amplitude_of(plan);
    chain.id = kChainId;
    chain.period_reg = 2;
    chain.offset = static_cast<uint32_t>(plan.first_due);
    emit(plan, as::play(chain));
  }

  // Rounds, at every shape in turn
  if (kind == Kind::kFull) {
    emit_full_rounds(plan, kFullRounds);
  } else {
    std::vector<Shape> list = shapes(acquire(plan) ? 3 : 4);
    unsigned rounds = acquire(plan) ? kAcquireRounds : kTriggerRounds;
    for (unsigned round = 0; round < rounds; ++round) {
      uint64_t kept = chain_cycle(plan, round + 1);
      unsigned phase = acquire(plan) ? 0 : (round + plan.sequencer) % 6;
      emit_round(tb, plan, kept, phase, list[(round + rotate) % list.size()], false);
      if (acquire(plan)) continue;

      // A chain end midway to the next fire, with a burst that starts after
      // the late event
      const Shape* shape = &list[(round + rotate + 11) % list.size()];
      for (unsigned n = 1; static_cast<int>(shape->probe) > shape->offset + 2; ++n) {
        shape = &list[(round + rotate + 11 + n) % list.size()];
      }
      emit_round(tb, plan, kept + plan.period / 2, (phase + 3) % 6, *shape, true);
    }
  }

  // Cancel the chain midway between two placements once the buffer is
  // empty, then stop
  uint64_t free = next_issue(plan);
  uint64_t drained = 0;
  for (const Push& push : plan.pushes) drained = std::max(drained, push.take + 1);
  unsigned k = 0;
  while (chain_cycle(plan, k) + plan.period / 2 < std::max(free, drained)) ++k;
  plan.cancel = chain_cycle(plan, k) + plan.period / 2;
  pad_to(tb, plan, plan.cancel);
  emit(plan, as::cancel(kChainId, acquire(plan), !acquire(plan)));
  emit(plan, as::halt());
  simulate(plan);
  for (unsigned n = 0; n <= k; ++n) plan.chain.push_back(chain_cycle(plan, n));
  return plan;
}

// Two events of one queue never meet on the port and every push was
// taken, so that every expected cycle follows from the rules above alone
void check_plan(Harness& tb, const Plan& plan) {
  std::vector<uint64_t> cycles(plan.chain.begin(), plan.chain.end());
  bool taken = true;
  for (const Push& push : plan.pushes) {
    cycles.push_back(push.port);
    taken &= push.take != 0;
  }
  std::sort(cycles.begin(), cycles.end());
  bool apart = std::adjacent_find(cycles.begin(), cycles.end()) == cycles.end();
  tb.check(apart && taken, "%s: the stimulus lets two events meet on the port or leaves a push untaken",
           plan.name.c_str());
}

struct Fire {
  uint64_t ts = 0;
  unsigned wave = 0;
  unsigned phase = 0;
  bool late = false;
};

void check_triggers(Harness& tb, const Plan& plan, uint64_t start_ts, const std::vector<Trigger>& seen) {
  std::vector<Fire> fires;
  for (uint64_t cycle : plan.chain) fires.push_back({cycle, chain_wave(plan), plan.chain_phase, false});
  for (const Push& push : plan.pushes) {
    if (!push.late || plan.late_fire) fires.push_back({push.port, push.wave, push.phase, push.late});
  }
  std::sort(fires.begin(), fires.end(), [](const Fire& a, const Fire& b) { return a.ts < b.ts; });

  const char* name = plan.name.c_str();
  tb.check(seen.size() == fires.size(), "%s: %zu triggers, expected %zu", name, seen.size(), fires.size());
  for (size_t n = 0; n < std::min(seen.size(), fires.size()); ++n) {
    const Fire& fire = fires[n];
    uint64_t cycle = tb.cycle_of_ts(start_ts + fire.ts);
    bool ok = seen[n].cycle == cycle && seen[n].wave == fire.wave && seen[n].amplitude == amplitude_of(plan) &&
              seen[n].fine_delay == fire.phase && seen[n].late == fire.late;
    tb.check(ok, "%s: trigger %zu is %s, expected wave 0x%03x phase %u%s at start + %llu (cycle %llu)", name, n,
             seen[n].str().c_str(), fire.wave, fire.phase, fire.late ? " late" : "",
             static_cast<unsigned long long>(fire.ts), static_cast<unsigned long long>(cycle));
  }
}

// A late acquire opens its window in the cycle it leaves its queue, or on
// its deadline when that is still ahead
void check_windows(Harness& tb, const Plan& plan, uint64_t start_ts, const std::vector<ResultRecord>& ring) {
  std::vector<Fire> windows;
  for (uint64_t cycle : plan.chain) windows.push_back({cycle + model::kAcqLead, kChainSerial, 0, false});
  for (const Push& push : plan.pushes) {
    if (push.late && !plan.late_fire) continue;
    windows.push_back({std::max(push.port, push.deadline), push.serial, 0, push.late});
  }
  std::sort(windows.begin(), windows.end(), [](const Fire& a, const Fire& b) { return a.ts < b.ts; });

  std::vector<ResultRecord> seen;
  for (const ResultRecord& result : ring) {
    if (result.channel == plan.sequencer) seen.push_back(result);
  }
  const char* name = plan.name.c_str();
  tb.check(seen.size() == windows.size(), "%s: %zu results, expected %zu", name, seen.size(), windows.size());
  for (size_t n = 0; n < std::min(seen.size(), windows.size()); ++n) {
    const Fire& window = windows[n];
    bool late = (seen[n].flags & FLAG_LATE) != 0;
    bool ok = seen[n].serial == window.wave && seen[n].open_time == ((start_ts + window.ts) & kOpenMask) &&
              late == window.late && (seen[n].flags & FLAG_REFUSED) == 0;
    tb.check(ok, "%s: result %zu is %s, expected serial %u%s opened at start + %llu", name, n, seen[n].str().c_str(),
             window.wave, window.late ? " late" : "", static_cast<unsigned long long>(window.ts));
  }
}

// Records of the queue in the order of their pops. A source stages one
// record at a time, so with every sequencer writing records the collector
// drops some, counted, and the ring holds the others in order.
unsigned check_records(Harness& tb, const Plan& plan, uint64_t start_ts, const std::vector<ErrorRecord>& ring) {
  unsigned source = (acquire(plan) ? SOURCE_ACQUIRE_QUEUE : SOURCE_TRIGGER_QUEUE) + plan.sequencer;
  std::vector<const Push*> late;
  for (const Push& push : plan.pushes) {
    if (push.late) late.push_back(&push);
  }
  std::sort(late.begin(), late.end(), [](const Push* a, const Push* b) { return a->place < b->place; });
  std::vector<std::pair<unsigned, uint64_t>> expected;
  for (const Push* push : late) {
    uint64_t detail = (uint64_t{push->id} << 32) | static_cast<uint32_t>(start_ts + push->deadline);
    expected.push_back({CAUSE_LATE, detail});
    if (push->ends) expected.push_back({CAUSE_CHAIN_END, detail});
  }

  size_t next = 0;
  size_t seen = 0;
  for (const ErrorRecord& record : ring) {
    if (record.source != source) continue;
    ++seen;
    size_t match = next;
    while (match < expected.size() && !(expected[match].first == record.cause && expected[match].second == record.detail)) {
      ++match;
    }
    if (match == expected.size()) {
      tb.fail("%s: record %s is not among the expected records from position %zu on", plan.name.c_str(),
              record.str().c_str(), next);
      return 0;
    }
    next = match + 1;
  }
  return static_cast<unsigned>(expected.size() - seen);
}

}  // namespace

// Periodic triggers and acquires whose re-arms meet bursts of pushes at
// every offset from two cycles before to two cycles after the placement,
// and a periodic trigger in a full queue whose fires free no slot
KRK_TEST(rearm_push_wait, true) {
  unsigned acquires = std::max(1u, kSequencers / 4);
  unsigned fulls = std::max(1u, kSequencers / 8);
  unsigned triggers = kSequencers - acquires - fulls;
  for (unsigned s = kSequencers - acquires; s < kSequencers; ++s) setup_readout(tb, s);
  align(tb);

  // Collect the error and result records of the default ring
  std::vector<ErrorRecord> errors;
  std::vector<ResultRecord> results;
  collect_ring_records(tb, errors, results);

  // Build and load one plan per sequencer, the shapes rotated between them
  std::vector<Plan> plans;
  uint32_t mask = 0;
  uint64_t end = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    Kind kind = s < triggers ? Kind::kTrigger : s < triggers + fulls ? Kind::kFull : Kind::kAcquire;
    unsigned rotate = kind == Kind::kAcquire ? (s - triggers - fulls) * kAcquireRounds : s * kTriggerRounds;
    plans.push_back(build(tb, s, kind, rotate));
    Plan& plan = plans.back();
    check_plan(tb, plan);
    tb.load_program(s, plan.words);
    set_late_fire(tb, s, plan.late_fire);
    mask |= 1u << s;
    for (const Push& push : plan.pushes) end = std::max(end, push.port);
    end = std::max(end, plan.chain.back() + lead_of(plan));
    tb.progress("%s: %zu instructions, %zu pushes, %u taken before a placement, %u refused cycles, %u placements "
                "in a full queue, %u stalls, %u late, %u chain ends",
                plan.name.c_str(), plan.words.size(), plan.pushes.size(), plan.waited, plan.refused, plan.kept_full,
                plan.stalls, plan.late, plan.ends);
  }

  // Start every sequencer together and run past the last window
  tb.set_watchdog(end + 40000);
  size_t before = tb.wavegen.triggers().size();
  uint64_t start_ts = start(tb, mask);
  tb.progress("sequencers started at timestamp %llu", static_cast<unsigned long long>(start_ts));
  for (uint64_t step = 1000; step < end; step += 1000) {
    tb.run_until_ts(start_ts + step);
    tb.progress("start + %llu, %zu triggers so far", static_cast<unsigned long long>(step),
                tb.wavegen.triggers().size() - before);
  }
  wait_stopped(tb, mask, 20000);
  tb.run_until_ts(start_ts + end + kWindowMin + 40);
  settle(tb, 100);
  tb.progress("every chain cancelled and every window closed");

  // Triggers of each port against the rules, and the model's exactness
  std::vector<std::vector<Trigger>> ports(kTriggerPorts);
  const std::vector<Trigger>& all = tb.wavegen.triggers();
  for (size_t n = before; n < all.size(); ++n) {
    if (all[n].port < kTriggerPorts) ports[all[n].port].push_back(all[n]);
  }
  unsigned waited = 0, refused = 0, kept_full = 0, stalls = 0;
  for (const Plan& plan : plans) {
    waited += plan.waited;
    refused += plan.refused;
    kept_full += plan.kept_full;
    stalls += plan.stalls;
    if (acquire(plan)) {
      tb.check(ports[plan.sequencer].empty(), "%s: %zu triggers, expected none", plan.name.c_str(),
               ports[plan.sequencer].size());
      continue;
    }
    check_triggers(tb, plan, start_ts, ports[plan.sequencer]);
    uint64_t ranged = tb.scoreboard.matched_ranged(plan.sequencer);
    tb.check(ranged == 0, "%s: the model gave %llu triggers a range of cycles", plan.name.c_str(),
             static_cast<unsigned long long>(ranged));
    tb.progress("%s: %zu triggers checked", plan.name.c_str(), ports[plan.sequencer].size());
  }

  // Counters and registers against the plans and the model
  for (const Plan& plan : plans) {
    uint32_t late = tb.read(krk_seq_reg(plan.sequencer, acquire(plan) ? KRK_SQ_AQ_LATE_COUNT : KRK_SQ_TQ_LATE_COUNT));
    tb.check(late == plan.late + plan.ends, "%s: LATE_COUNT %u, expected %u", plan.name.c_str(), late,
             plan.late + plan.ends);
    check_sequencer(tb, plan.sequencer, plan.name);
    if (acquire(plan)) check_result_count(tb, plan.sequencer);
  }
  check_errors(tb, "pushes beside re-arms");

  // Records on the ring, once it is closed and matched to the model
  tb.close_default_ring();
  tb.progress("ring closed with %zu results and %zu error records", results.size(), errors.size());
  unsigned dropped = 0;
  for (const Plan& plan : plans) {
    if (acquire(plan)) check_windows(tb, plan, start_ts, results);
    dropped += check_records(tb, plan, start_ts, errors);
  }
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  tb.check(dropped <= collector_drops + path_drops + ring_drops,
           "%u queue records missing from the ring, %u dropped by the collector, %u by the record path and %u at the "
           "ring",
           dropped, collector_drops, path_drops, ring_drops);
  tb.progress("queue records checked in order, %u missing, %u dropped by the collector, %u by the record path and %u "
              "at the ring",
              dropped, collector_drops, path_drops, ring_drops);
  tb.progress("%u pushes taken in the cycle before a placement, %u cycles of a refused push, %u placements in a full "
              "queue with a push buffered, %u stalled issues",
              waited, refused, kept_full, stalls);
}

}  // namespace krk::tests
