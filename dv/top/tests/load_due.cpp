// Event queues at a host LOAD_NOW

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <tuple>
#include <vector>

#include "../ports.h"
#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr int64_t kLoadShows = 4;
constexpr int64_t kForward = 200;
constexpr int64_t kBackward = 500;
constexpr int64_t kHostSpacing = 12;
constexpr int64_t kLead = model::kAcqLead;
constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;
constexpr unsigned kFirstId = 1;

// Two long windows take both contexts of a channel, and six short acquires
// behind them are refused and fill its order store
constexpr unsigned kLongLength = 560;
constexpr unsigned kRefused = 6;
constexpr int64_t kRefusedStep = 10;
constexpr int64_t kHeldRelease = 100;

// Sequencer of case k, spread over the sequencers of the build
unsigned sequencer_of(unsigned k) { return k * kSequencers / 16; }

// An expected trigger at the port, or an expected result of an acquire.
// Cycles count from the start cycle and timestamps from the start
// timestamp.
struct Fire {
  int64_t cycle = 0;     // port cycle, or the cycle the acquire leaves its queue
  int64_t deadline = 0;  // deadline of this instance
  bool late = false;     // trigger or window flagged late
  bool refused = false;  // result refused
  bool retired = false;  // result retired
};

struct Record {
  unsigned cause = 0;
  int64_t deadline = 0;
};

// One PLAY or ACQUIRE of a case
struct Event {
  std::string name;
  unsigned sequencer = 0;
  bool acquire = false;
  int64_t deadline = 0;
  unsigned phase = 0;
  unsigned period = 0;
  unsigned length = kWindowMin;
  unsigned id = 0;
  unsigned wave = 0;
  unsigned serial = 0;
  std::vector<Fire> fires;
  std::vector<Record> records;

  // Fire of instance n of a chain, on time or late
  Event& fire(int64_t cycle, bool late = false, int64_t instance = 0) {
    fires.push_back({cycle, deadline + instance * static_cast<int64_t>(period), late, false, false});
    return *this;
  }
  Event& refused(int64_t cycle) {
    fires.push_back({cycle, deadline, false, true, false});
    return *this;
  }
  Event& retired(int64_t cycle) {
    fires.push_back({cycle, deadline, false, false, true});
    return *this;
  }
  Event& late(int64_t instance = 0) {
    records.push_back({CAUSE_LATE, deadline + instance * static_cast<int64_t>(period)});
    return *this;
  }
  Event& chain_end(int64_t instance = 0) {
    records.push_back({CAUSE_CHAIN_END, deadline + instance * static_cast<int64_t>(period)});
    return *this;
  }
};

// A LOAD_NOW that shows in cycle at
struct Load {
  std::string name;
  int64_t at = 0;
  int64_t skipped = 0;  // X, the timestamp that cycle would have read
  int64_t value = 0;    // V, the first loaded timestamp
};

// A host access at its handshake cycle: a write, a write of a burst whose
// writes are queued together, or a TIME_LO read
struct HostAccess {
  int64_t cycle = 0;
  uint32_t addr = 0;
  uint32_t data = 0;
  bool burst = false;
  bool read = false;
  std::string what;
};

class Plan {
 public:
  // Loads are added in cycle order, each on the timeline that the ones
  // before it leave
  const Load& load(const std::string& name, int64_t at, int64_t jump) {
    if (!loads_.empty() && at <= loads_.back().at) throw std::runtime_error("loads out of order");
    Load next;
    next.name = name;
    next.at = at;
    next.skipped = ts(at - 1) + 1;
    next.value = next.skipped + jump;
    loads_.push_back(next);
    return loads_.back();
  }

  // The LOAD_VALUE write and the LOAD_NOW write of a load
  void write_load(const Load& load) {
    int64_t h = load.at - kLoadShows;
    write(h - kHostSpacing, KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, 0, "LOAD_VALUE of " + load.name,
          load.value);
    write(h, KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW, "LOAD_NOW of " + load.name);
  }

  int64_t ts(int64_t cycle) const {
    int64_t value = cycle;
    for (const Load& load : loads_) {
      if (load.at <= cycle) value = load.value + (cycle - load.at);
    }
    return value;
  }

  // First cycle from the start whose timestamp is value
  int64_t first_cycle(int64_t value, int64_t horizon) const {
    for (int64_t cycle = 0; cycle < horizon; ++cycle) {
      if (ts(cycle) == value) return cycle;
    }
    return -1;
  }

  Event& trigger(unsigned k, const std::string& name, int64_t deadline, unsigned phase, unsigned period = 0) {
    events_.emplace_back();
    Event& event = events_.back();
    event.name = name;
    event.sequencer = sequencer_of(k);
    event.deadline = deadline;
    event.phase = phase;
    event.period = period;
    event.id = kFirstId + static_cast<unsigned>(events_.size() - 1);
    event.wave = 0x100 + event.id;
    return event;
  }

  Event& acquire(unsigned k, const std::string& name, int64_t deadline, unsigned period = 0,
                 unsigned length = kWindowMin) {
    Event& event = trigger(k, name, deadline, 0, period);
    event.acquire = true;
    event.length = length;
    event.serial = serials_[event.sequencer]++;
    if (event.serial > 15) {
      throw std::runtime_error("more than 16 acquires on channel " + std::to_string(event.sequencer));
    }
    return event;
  }

  // LATE_FIRE of a sequencer from cycle by on
  void late_fire(unsigned k, bool on, int64_t by) { late_fire_.push_back({sequencer_of(k), on, by}); }

  void write(int64_t cycle, uint32_t addr, uint32_t data, const std::string& what, int64_t load_value = -1) {
    HostAccess access;
    access.cycle = cycle;
    access.addr = addr;
    access.data = data;
    access.what = what;
    accesses_.push_back(access);
    load_values_.push_back(load_value);
  }

  void read(int64_t cycle, uint32_t addr, const std::string& what) {
    write(cycle, addr, 0, what);
    accesses_.back().read = true;
  }

  // Cancels a chain by its identifier so that the cancel reaches its queue
  // in cycle at
  void cancel(const Event& event, int64_t at) {
    uint32_t data = event.id | (event.acquire ? KRK_SQ_QUEUE_CANCEL_ACQUIRE : KRK_SQ_QUEUE_CANCEL_TRIGGER);
    write(at - kLoadShows, krk_seq_reg(event.sequencer, KRK_SQ_QUEUE_CANCEL), data, "cancel of " + event.name);
  }

  struct LateFire {
    unsigned sequencer = 0;
    bool on = false;
    int64_t by = 0;
  };

  std::vector<Load>& loads() { return loads_; }
  std::deque<Event>& events() { return events_; }
  std::vector<HostAccess>& accesses() { return accesses_; }
  std::vector<int64_t>& load_values() { return load_values_; }
  std::vector<LateFire>& late_fires() { return late_fire_; }

 private:
  std::vector<Load> loads_;
  std::deque<Event> events_;
  std::vector<HostAccess> accesses_;
  std::vector<int64_t> load_values_;
  std::vector<LateFire> late_fire_;
  std::map<unsigned, unsigned> serials_;
};

// Emits the events of one sequencer in deadline order, each from a cursor
// moved onto its deadline cycle and phase
as::Program program_of(unsigned sequencer, const std::deque<Event>& events) {
  std::vector<const Event*> own;
  for (const Event& event : events) {
    if (event.sequencer == sequencer) own.push_back(&event);
  }
  std::stable_sort(own.begin(), own.end(), [](const Event* a, const Event* b) {
    return a->deadline != b->deadline ? a->deadline < b->deadline : a->phase < b->phase;
  });

  // Period registers
  as::Program program;
  std::vector<unsigned> periods;
  for (const Event* event : own) {
    if (event->period != 0 && std::find(periods.begin(), periods.end(), event->period) == periods.end()) {
      periods.push_back(event->period);
    }
  }
  if (periods.size() > 15) throw std::runtime_error("too many periods in one program");
  for (size_t n = 0; n < periods.size(); ++n) program << as::li(static_cast<unsigned>(n + 1), periods[n]);
  auto period_reg = [&](unsigned period) {
    if (period == 0) return 0u;
    return static_cast<unsigned>(std::find(periods.begin(), periods.end(), period) - periods.begin() + 1);
  };

  // Advance in sample phases, so that the carry lands on the target
  int64_t cycle = 0;
  unsigned phase = 0;
  for (const Event* event : own) {
    unsigned target = event->acquire ? 0 : event->phase;
    int64_t steps = (event->deadline - cycle) * 6 + static_cast<int64_t>(target) - static_cast<int64_t>(phase);
    if (steps < 0) throw std::runtime_error("events out of order in sequencer " + std::to_string(sequencer));
    if (steps > 0) {
      program << as::advance(static_cast<uint32_t>(steps / 6), static_cast<unsigned>(steps % 6));
      cycle = event->deadline;
      phase = target;
    }
    if (event->acquire) {
      as::Acquire acquire;
      acquire.serial = event->serial;
      acquire.length = event->length;
      acquire.id = event->id;
      acquire.period_reg = period_reg(event->period);
      program << as::acquire(acquire);
    } else {
      as::Play play;
      play.wave = event->wave;
      play.amplitude = 0x2000 + event->sequencer;
      play.id = event->id;
      play.period_reg = period_reg(event->period);
      program << as::play(play);
    }
  }
  program << as::halt();
  return program;
}

std::string detail_str(unsigned cause, uint64_t detail) {
  char text[64];
  std::snprintf(text, sizeof text, "cause 0x%02x id %llu deadline %llu", cause,
                static_cast<unsigned long long>(detail >> 32), static_cast<unsigned long long>(detail & 0xffffffff));
  return text;
}

}  // namespace

// Trigger and acquire events of many sequencers placed against host
// LOAD_NOW writes. Each load gets its own group of cases, and a load whose
// cases write more than one record from one queue gets that queue alone, so
// that no record waits in the error collector and none is dropped.
KRK_TEST(load_due, false) {
  bool full = tb.full();
  tb.set_watchdog(200000);
  tb.axil.set_stall(0.0);
  align(tb);

  // Watch the write accepts and the read handshakes and answers
  struct Watch {
    uint64_t last = 0;
    std::vector<uint64_t> accepts;
    std::vector<uint64_t> reads;
    std::vector<uint64_t> answers;
  };
  auto watch = std::make_shared<Watch>();
  watch->last = tb.last_write_accept();
  Harness* bench = &tb;
  tb.on_cycle([bench, watch](uint64_t cycle) {
    if (bench->last_write_accept() != watch->last) {
      watch->last = bench->last_write_accept();
      watch->accepts.push_back(watch->last);
    }
    const AxiLiteSignals& master = bench->port_inputs().axil;
    const AxiLiteSignals& slave = bench->port_outputs().axil;
    if (master.arvalid && slave.arready) watch->reads.push_back(cycle);
    if (slave.rvalid && (watch->answers.empty() || watch->answers.back() + 1 != cycle)) watch->answers.push_back(cycle);
  });

  // Measure the accept spacing of back-to-back writes
  uint64_t latency = write_latency(tb, KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, 0);
  watch->accepts.clear();
  for (unsigned n = 0; n < 3; ++n) tb.axil.issue_write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, 0);
  tb.wait_until([&] { return tb.axil.idle(); }, 200, "three back-to-back writes");
  const std::vector<uint64_t>& accepts = watch->accepts;
  if (accepts.size() != 3 || accepts[2] - accepts[1] != accepts[1] - accepts[0]) {
    tb.fail("back-to-back writes are not accepted at a fixed spacing");
    return;
  }
  int64_t spacing = static_cast<int64_t>(accepts[1] - accepts[0]);
  tb.progress("back-to-back writes are accepted %lld cycles apart", static_cast<long long>(spacing));

  Plan plan;
  std::deque<Event>& events = plan.events();
  int64_t after_windows = kWindowMin + 30;

  // Forward load: deadlines on V, one less and one more, on the last
  // timestamp before the load and on the skipped timestamp X
  {
    const Load& load = plan.load("edges", 300, kForward);
    int64_t l = load.at, x = load.skipped, v = load.value;
    plan.trigger(0, "edges: V", v, 3).fire(l);
    plan.trigger(1, "edges: V - 1, dropped", v - 1, 2).late();
    plan.trigger(2, "edges: V - 1, fired late", v - 1, 5).fire(l + 1, true).late();
    plan.trigger(3, "edges: V + 1", v + 1, 1).fire(l + 1);
    plan.trigger(4, "edges: X - 1", x - 1, 4).fire(l - 1);
    plan.trigger(4, "edges: X at the head from the load cycle, fired late", x, 0).fire(l + 1, true).late();
    plan.trigger(5, "edges: X, dropped", x, 1).late();
    plan.trigger(6, "edges: V - 30, fired late", v - 30, 1).fire(l + 1, true).late();
    plan.trigger(6, "edges: V behind the late head", v, 4).fire(l);
    if (full) {
      plan.acquire(0, "edges: release V", v + kLead).fire(l);
      plan.acquire(1, "edges: release V - 1, dropped", v - 1 + kLead).late();
      plan.acquire(2, "edges: release V - 1, taken late", v - 1 + kLead).fire(l + 1, true).late();
      plan.acquire(3, "edges: release V + 1", v + 1 + kLead).fire(l + 1);
      plan.acquire(4, "edges: release X - 1, deadline jumped", x - 1 + kLead).fire(l - 1, true);
      plan.acquire(4, "edges: release X at the head from the load cycle, taken late", x + kLead)
          .fire(l + 1, true)
          .late();
      plan.acquire(5, "edges: release X, dropped", x + kLead).late();
      plan.acquire(6, "edges: release V - 30, taken late", v - 30 + kLead).fire(l + 1, true).late();
      plan.acquire(6, "edges: release V behind the late head", v + kLead).fire(l);
      plan.acquire(6, "edges: release after both windows", v + after_windows + kLead).fire(l + after_windows);
    }
    for (unsigned k : {0u, 1u, 3u, 5u}) plan.late_fire(k, false, l - 100);
    for (unsigned k : {2u, 4u, 6u}) plan.late_fire(k, true, l - 100);
    plan.write_load(load);
  }

  // Runs of late events with due ones behind and after them
  {
    const Load& load = plan.load("late run fired", 450, kForward);
    int64_t l = load.at, v = load.value;
    plan.trigger(9, "late run fired: V - 30", v - 30, 1).fire(l + 1, true).late();
    plan.trigger(9, "late run fired: V - 20", v - 20, 2).fire(l + 2, true).late();
    plan.trigger(9, "late run fired: V - 10", v - 10, 5).fire(l + 3, true).late();
    plan.trigger(9, "late run fired: V behind the late head", v, 4).fire(l);
    plan.trigger(9, "late run fired: V + 1 behind a late pop", v + 1, 0).fire(l + 4, true).late();
    plan.trigger(9, "late run fired: V + 6", v + 6, 3).fire(l + 6);
    plan.late_fire(9, true, l - 100);
    plan.write_load(load);
  }
  {
    const Load& load = plan.load("late run dropped", 600, kForward);
    int64_t l = load.at, v = load.value;
    plan.trigger(10, "late run dropped: V - 30", v - 30, 1).late();
    plan.trigger(10, "late run dropped: V - 20", v - 20, 2).late();
    plan.trigger(10, "late run dropped: V - 10", v - 10, 5).late();
    plan.trigger(10, "late run dropped: V behind the late head", v, 4).fire(l);
    plan.trigger(10, "late run dropped: V + 1 behind a late pop", v + 1, 0).late();
    plan.trigger(10, "late run dropped: V + 5", v + 5, 3).fire(l + 5);
    plan.late_fire(10, false, l - 100);
    plan.write_load(load);
  }
  if (full) {
    const Load& load = plan.load("acquire run dropped", 750, kForward);
    int64_t l = load.at, v = load.value;
    plan.acquire(11, "acquire run dropped: V - 30", v - 30 + kLead).late();
    plan.acquire(11, "acquire run dropped: V - 20", v - 20 + kLead).late();
    plan.acquire(11, "acquire run dropped: V - 10", v - 10 + kLead).late();
    plan.acquire(11, "acquire run dropped: V behind the late head", v + kLead).fire(l);
    plan.acquire(11, "acquire run dropped: V + 1 behind a late pop", v + 1 + kLead).late();
    plan.acquire(11, "acquire run dropped: after", v + after_windows + kLead).fire(l + after_windows);
    plan.late_fire(11, false, l - 100);
    plan.write_load(load);
  }

  // Periodic chains across a forward load, cancelled before the next load.
  // The chains of period 4 fire from L + 3 on, and their cancels reach the
  // queues two cycles after a fire.
  {
    const Load& load = plan.load("chains", 900, kForward);
    int64_t l = load.at, x = load.skipped, v = load.value;
    Event& skipped = plan.trigger(12, "chains: period 210 from X + 20, fired late", x + 20, 2, 210);
    skipped.fire(l + 1, true).fire(l + 30, false, 1).late();
    Event& short_fired = plan.trigger(13, "chains: period 4 from V - 1, fired late", v - 1, 4, 4);
    short_fired.fire(l + 1, true).late();
    Event& exact = plan.trigger(14, "chains: period 100 from V", v, 0, 100);
    exact.fire(l).fire(l + 100, false, 1);
    Event& short_dropped = plan.trigger(15, "chains: period 4 from V - 1, dropped", v - 1, 1, 4);
    short_dropped.late();
    int64_t cancel_fired = l + 3 + 4 * 26 + 2;
    int64_t cancel_dropped = cancel_fired + 2 * kHostSpacing;
    for (int64_t n = 1; l - 1 + 4 * n <= cancel_dropped; ++n) {
      if (l - 1 + 4 * n <= cancel_fired) short_fired.fire(l - 1 + 4 * n, false, n);
      short_dropped.fire(l - 1 + 4 * n, false, n);
    }
    plan.cancel(short_fired, cancel_fired);
    plan.cancel(short_dropped, cancel_dropped);
    plan.cancel(skipped, cancel_dropped + kHostSpacing);
    plan.cancel(exact, cancel_dropped + 2 * kHostSpacing);
    if (full) {
      Event& acquire_fired =
          plan.acquire(12, "chains: acquire period 210 from X + 20, taken late", x + 20 + kLead, 210);
      acquire_fired.fire(l + 1, true).fire(l + 30, false, 1).late();
      Event& acquire_exact = plan.acquire(13, "chains: acquire period 100 from V", v + kLead, 100);
      acquire_exact.fire(l).fire(l + 100, false, 1);
      Event& acquire_dropped = plan.acquire(14, "chains: acquire period 210 from X + 20, dropped", x + 20 + kLead, 210);
      acquire_dropped.fire(l + 30, false, 1).late();
      plan.cancel(acquire_fired, cancel_dropped + 3 * kHostSpacing);
      plan.cancel(acquire_exact, cancel_dropped + 4 * kHostSpacing);
      plan.cancel(acquire_dropped, cancel_dropped + 5 * kHostSpacing);
    }
    for (unsigned k : {12u, 13u}) plan.late_fire(k, true, l - 100);
    for (unsigned k : {14u, 15u}) plan.late_fire(k, false, l - 100);
    plan.write_load(load);
  }

  // Chains that a forward load ends, one queue a load
  {
    const Load& load = plan.load("chain end fired", 1150, kForward);
    int64_t l = load.at, v = load.value;
    plan.trigger(9, "chain end: period 3 from V - 1, fired late", v - 1, 2, 3).fire(l + 1, true).late().chain_end();
    plan.write_load(load);
  }
  {
    const Load& load = plan.load("chain end dropped", 1300, kForward);
    plan.trigger(10, "chain end: period 150 from X + 20, dropped", load.skipped + 20, 3, 150).late().chain_end();
    plan.write_load(load);
  }
  if (full) {
    const Load& load = plan.load("acquire chain end dropped", 1450, kForward);
    plan.acquire(11, "chain end: acquire period 150 from X + 20, dropped", load.skipped + 20 + kLead, 150)
        .late()
        .chain_end();
    plan.write_load(load);
  }

  // Acquires held at the port, from their release while the order store is
  // full until the first long window's result leaves: across the first
  // forward loads, where the chain ends at the take, and across the
  // backward load below, where the take retires the acquire and the chain
  // goes on
  struct Held {
    unsigned k = 0;
    int64_t first = 0;
    unsigned period = 0;
  };
  std::vector<Held> held;
  if (full) held = {{7, 100, 800}, {8, 1550, 250}};
  auto add_held = [&](const Held& hold, bool ends) {
    std::string name = "held from " + std::to_string(hold.first);
    int64_t first = hold.first;
    int64_t take = first + kLongLength + 3;
    plan.acquire(hold.k, name + ": long window A", plan.ts(first), 0, kLongLength).fire(first - kLead);
    plan.acquire(hold.k, name + ": long window B", plan.ts(first + 10), 0, kLongLength).fire(first + 10 - kLead);
    for (unsigned n = 0; n < kRefused; ++n) {
      int64_t cycle = first + 20 + kRefusedStep * static_cast<int64_t>(n);
      plan.acquire(hold.k, name + ": refused " + std::to_string(n), plan.ts(cycle)).refused(cycle - kLead);
    }
    Event& chain = plan.acquire(hold.k, name + ": periodic acquire", plan.ts(first + kHeldRelease), hold.period);
    chain.late();
    if (ends) {
      chain.fire(take, true).chain_end();
    } else {
      chain.retired(take).fire(take + hold.period, false, 1);
    }
    plan.late_fire(hold.k, true, first - 60);
    return &chain;
  };
  if (full) add_held(held[0], true);
  Event* held_chain = full ? add_held(held[1], false) : nullptr;

  // Backward load over pending events, an equal pair on X - 1 and chains
  {
    const Load& load = plan.load("backward", 1850, -kBackward);
    int64_t l = load.at, x = load.skipped, v = load.value;
    int64_t back = x - v;
    plan.trigger(0, "backward: X - 1", x - 1, 0).fire(l - 1);
    plan.trigger(0, "backward: X", x, 2).fire(l + back);
    plan.trigger(0, "backward: X + 1", x + 1, 4).fire(l + back + 1);
    plan.trigger(1, "backward: first of two on X - 1", x - 1, 1).fire(l - 1);
    plan.trigger(1, "backward: second of two on X - 1, fired late", x - 1, 3).fire(l, true).late();
    plan.trigger(2, "backward: first of two on X - 1", x - 1, 0).fire(l - 1);
    plan.trigger(2, "backward: second of two on X - 1, dropped", x - 1, 5).late();
    Event& chain = plan.trigger(3, "backward: period 100 from X - 50", x - 50, 2, 100);
    chain.fire(l - 50).fire(l + back + 50, false, 1);
    plan.cancel(chain, l + back + 100);
    Event& short_chain = plan.trigger(5, "backward: period 3 from X - 1", x - 1, 5, 3);
    short_chain.fire(l - 1);
    int64_t cancel_short = l + back + 2 + 3 * 6 + 1;
    for (int64_t n = 1; l + back - 1 + 3 * n <= cancel_short; ++n) short_chain.fire(l + back - 1 + 3 * n, false, n);
    plan.cancel(short_chain, cancel_short);
    if (full) {
      plan.acquire(4, "backward: release X - 1, retired by the load", x - 1 + kLead).retired(l - 1);
      plan.acquire(4, "backward: release X", x + kLead).fire(l + back);
      plan.cancel(*held_chain, l + back + 130);
    }
    for (unsigned k : {0u, 1u, 5u}) plan.late_fire(k, true, l - 100);
    for (unsigned k : {2u, 3u}) plan.late_fire(k, false, l - 100);
    plan.write_load(load);
  }

  // LOAD_NOW in back-to-back writes: a forward load, the same value again a
  // write later, and a forward load after a LOAD_VALUE write
  {
    int64_t h = 2600 - kLoadShows;
    const Load& first = plan.load("back-to-back first", h + kLoadShows, kForward);
    int64_t l1 = first.at, v1 = first.value;
    const Load& again = plan.load("back-to-back again", l1 + spacing, v1 - (v1 + spacing));
    int64_t l2 = again.at;
    const Load& third = plan.load("back-to-back third", l1 + 3 * spacing, kForward);
    int64_t l3 = third.at, v2 = third.value;
    int64_t burst_first = h - spacing;
    plan.write(burst_first, KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, 0, "LOAD_VALUE of the burst", v1);
    plan.write(h, KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW, "first LOAD_NOW of the burst");
    plan.write(h + spacing, KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW, "second LOAD_NOW of the burst");
    plan.write(h + 2 * spacing, KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, 0, "second LOAD_VALUE of the burst", v2);
    plan.write(h + 3 * spacing, KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW, "third LOAD_NOW of the burst");
    for (size_t n = plan.accesses().size() - 5; n < plan.accesses().size(); ++n) plan.accesses()[n].burst = true;

    plan.trigger(12, "burst: V1", v1, 1).fire(l1);
    plan.trigger(13, "burst: V1 + gap - 1", v1 + spacing - 1, 2).fire(l2 - 1);
    plan.trigger(13, "burst: V1 + gap, moved by the second load", v1 + spacing, 3).fire(l2 + spacing);
    plan.trigger(14, "burst: last timestamp before the third load", v1 + 2 * spacing - 1, 4).fire(l3 - 1);
    plan.trigger(14, "burst: X of the third load, fired late", v1 + 2 * spacing, 0).fire(l3 + 1, true).late();
    plan.trigger(15, "burst: first of two before the second load", v1 + spacing - 1, 0).fire(l2 - 1);
    plan.trigger(15, "burst: second of two before the second load, fired late", v1 + spacing - 1, 5)
        .fire(l2, true)
        .late();
    plan.trigger(9, "burst: V2 - 1, fired late", v2 - 1, 3).fire(l3 + 1, true).late();
    plan.trigger(9, "burst: V2 behind the late head", v2, 1).fire(l3);
    for (unsigned k : {9u, 12u, 13u, 14u, 15u}) plan.late_fire(k, true, burst_first - 100);
  }

  // LOAD_NOW whose write handshake falls in the cycle in which the timebase
  // answers a TIME_LO read, the closest a write can follow a read of the
  // same unit
  {
    int64_t h = 2800 - kLoadShows;
    int64_t read = h - 2 - 2;
    const Load& load = plan.load("after a read", h + kLoadShows, kForward);
    int64_t l = load.at, x = load.skipped, v = load.value;
    plan.write(read - kHostSpacing, KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, 0, "LOAD_VALUE before the read", v);
    plan.read(read, KRK_WIN_TIMEBASE + KRK_TB_TIME_LO, "TIME_LO read before the LOAD_NOW");
    plan.write(h, KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW, "LOAD_NOW after the read");
    plan.trigger(12, "after a read: V - 1, fired late", v - 1, 4).fire(l + 1, true).late();
    plan.trigger(12, "after a read: V behind the late head", v, 2).fire(l);
    plan.trigger(13, "after a read: X - 1", x - 1, 1).fire(l - 1);
    plan.trigger(13, "after a read: X at the head from the load cycle, fired late", x, 5).fire(l + 1, true).late();
  }

  // LATE_FIRE: the first setting of each sequencer before the start, and
  // each change as a write on the first free cycle from its own
  std::vector<Plan::LateFire>& late_fires = plan.late_fires();
  std::stable_sort(late_fires.begin(), late_fires.end(),
                   [](const Plan::LateFire& a, const Plan::LateFire& b) { return a.by < b.by; });
  std::vector<int> late_fire(kSequencers, -1);
  std::vector<std::pair<unsigned, bool>> initial_late_fire;
  for (const Plan::LateFire& setting : late_fires) {
    int on = setting.on ? 1 : 0;
    if (late_fire[setting.sequencer] < 0) {
      initial_late_fire.push_back({setting.sequencer, setting.on});
    } else if (late_fire[setting.sequencer] != on) {
      int64_t cycle = setting.by;
      auto busy = [&](int64_t at) {
        for (const HostAccess& access : plan.accesses()) {
          if (access.cycle > at - kHostSpacing && access.cycle < at + kHostSpacing) return true;
        }
        return false;
      };
      while (busy(cycle)) ++cycle;
      plan.write(cycle, krk_seq_reg(setting.sequencer, KRK_SQ_CTRL), setting.on ? KRK_SQ_CTRL_LATE_FIRE : 0,
                 "LATE_FIRE of sequencer " + std::to_string(setting.sequencer));
    }
    late_fire[setting.sequencer] = on;
  }

  // Host accesses in cycle order, and never closer than a write takes
  std::vector<size_t> order(plan.accesses().size());
  for (size_t n = 0; n < order.size(); ++n) order[n] = n;
  std::stable_sort(order.begin(), order.end(),
                   [&](size_t a, size_t b) { return plan.accesses()[a].cycle < plan.accesses()[b].cycle; });
  for (size_t n = 1; n < order.size(); ++n) {
    const HostAccess& before = plan.accesses()[order[n - 1]];
    const HostAccess& access = plan.accesses()[order[n]];
    int64_t gap = access.cycle - before.cycle;
    bool tight = access.burst && before.burst ? gap != spacing : gap < (access.read || before.read ? 4 : kHostSpacing);
    if (tight) {
      tb.fail("plan: %s in cycle %lld is %lld cycles after %s", access.what.c_str(),
              static_cast<long long>(access.cycle), static_cast<long long>(gap), before.what.c_str());
      return;
    }
  }

  // Every event due on time leaves its queue in the first cycle that reads
  // its key, so that no other load of the plan moves it
  int64_t horizon = plan.loads().back().at + 1200;
  for (const Event& event : events) {
    if (event.fires.empty() || event.fires[0].late || event.fires[0].retired) continue;
    int64_t first = plan.first_cycle(event.fires[0].deadline - (event.acquire ? kLead : 0), horizon);
    if (first != event.fires[0].cycle) {
      tb.fail("plan: %s expects cycle %lld, but its key is first read in cycle %lld", event.name.c_str(),
              static_cast<long long>(event.fires[0].cycle), static_cast<long long>(first));
      return;
    }
  }

  // Load the programs and set the first LATE_FIRE of each sequencer
  std::vector<bool> used(kSequencers, false);
  std::vector<bool> acquires(kSequencers, false);
  for (const Event& event : events) {
    used[event.sequencer] = true;
    if (event.acquire) acquires[event.sequencer] = true;
  }
  uint32_t mask = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!used[s]) continue;
    mask |= 1u << s;
    if (acquires[s]) setup_readout(tb, s, 400.0, kWindowMin);
    tb.load_program(s, program_of(s, events).words());
  }
  for (const auto& [sequencer, on] : initial_late_fire) set_late_fire(tb, sequencer, on);
  tb.progress("%zu events on %u sequencers, %zu loads, %zu host accesses", events.size(),
              static_cast<unsigned>(__builtin_popcount(mask)), plan.loads().size(), plan.accesses().size());

  // Collect the error and result records of the default ring
  std::vector<ErrorRecord> errors;
  std::vector<ResultRecord> results;
  collect_ring_records(tb, errors, results);

  // Start, then perform the host accesses on their cycles
  size_t triggers_before = tb.wavegen.triggers().size();
  uint64_t start_ts = start(tb, mask, 150 + latency);
  uint64_t base = tb.cycle_of_ts(start_ts);
  tb.progress("sequencers 0x%06x started at timestamp %llu in cycle %llu", mask,
              static_cast<unsigned long long>(start_ts), static_cast<unsigned long long>(base));
  for (size_t n = 0; n < order.size(); ++n) {
    const HostAccess& access = plan.accesses()[order[n]];
    int64_t value = plan.load_values()[order[n]];
    uint32_t data = value >= 0 ? static_cast<uint32_t>(start_ts + static_cast<uint64_t>(value)) : access.data;
    uint64_t at = base + static_cast<uint64_t>(access.cycle);
    if (tb.cycle() + latency > at) {
      tb.fail("%s for cycle %llu comes too late", access.what.c_str(), static_cast<unsigned long long>(at));
      return;
    }

    // A burst is queued at once, with no idle cycle between its writes
    if (access.burst) {
      std::vector<const HostAccess*> burst;
      std::vector<uint32_t> words;
      for (; n < order.size() && plan.accesses()[order[n]].burst; ++n) {
        const HostAccess& next = plan.accesses()[order[n]];
        int64_t next_value = plan.load_values()[order[n]];
        burst.push_back(&next);
        words.push_back(next_value >= 0 ? static_cast<uint32_t>(start_ts + static_cast<uint64_t>(next_value))
                                        : next.data);
      }
      --n;
      tb.tick(at - latency - tb.cycle());
      watch->accepts.clear();
      for (size_t w = 0; w < burst.size(); ++w) tb.axil.issue_write(burst[w]->addr, words[w]);
      tb.wait_until([&] { return tb.axil.idle(); }, 400, "the writes of the burst");
      bool exact = watch->accepts.size() == burst.size();
      for (size_t w = 0; exact && w < burst.size(); ++w) {
        exact = watch->accepts[w] == base + static_cast<uint64_t>(burst[w]->cycle);
      }
      tb.check(exact, "the %zu writes of the burst were not accepted in the planned cycles", burst.size());
      tb.progress("%zu back-to-back writes accepted from cycle %llu, %lld cycles apart", burst.size(),
                  static_cast<unsigned long long>(at), static_cast<long long>(spacing));
      continue;
    }

    // A read, with the next write handshaken in the cycle of its answer
    if (access.read) {
      const HostAccess& write = plan.accesses()[order[n + 1]];
      tb.tick(at - tb.cycle());
      watch->reads.clear();
      watch->answers.clear();
      watch->accepts.clear();
      size_t read = tb.axil.issue_read(access.addr);
      tb.tick(static_cast<uint64_t>(write.cycle - access.cycle) - latency);
      tb.axil.issue_write(write.addr, write.data);
      tb.wait_until([&] { return tb.axil.idle(); }, 200, "the read and the LOAD_NOW");
      bool ok = watch->reads.size() == 1 && watch->reads[0] == at && watch->accepts.size() == 1 &&
                watch->accepts[0] == base + static_cast<uint64_t>(write.cycle) && !watch->answers.empty() &&
                watch->answers[0] == watch->accepts[0] + 1;
      tb.check(ok,
               "TIME_LO read handshaken in cycle %llu, R first valid in cycle %llu, LOAD_NOW accepted in cycle "
               "%llu; planned %llu, %llu and %llu",
               static_cast<unsigned long long>(watch->reads.empty() ? 0 : watch->reads[0]),
               static_cast<unsigned long long>(watch->answers.empty() ? 0 : watch->answers[0]),
               static_cast<unsigned long long>(watch->accepts.empty() ? 0 : watch->accepts[0]),
               static_cast<unsigned long long>(at), static_cast<unsigned long long>(base + write.cycle + 1),
               static_cast<unsigned long long>(base + write.cycle));
      uint32_t value_read = tb.axil.operation(read).data;
      uint64_t first = tb.model.ts_at(at + 2);
      tb.check(value_read >= static_cast<uint32_t>(first) && value_read <= static_cast<uint32_t>(first + 2),
               "TIME_LO reads %u, expected %llu to %llu", value_read, static_cast<unsigned long long>(first),
               static_cast<unsigned long long>(first + 2));
      tb.progress("TIME_LO read in cycle %llu, LOAD_NOW accepted in the cycle of its answer",
                  static_cast<unsigned long long>(at));
      ++n;
      continue;
    }
    write_accepted_in(tb, access.addr, data, at, latency, access.what);
  }

  // Run past the last fire and window
  int64_t last = 0;
  for (const Event& event : events) {
    for (const Fire& fire : event.fires) last = std::max(last, fire.cycle);
  }
  uint64_t end = base + static_cast<uint64_t>(last) + kLongLength + 100;
  if (tb.cycle() < end) tb.tick(end - tb.cycle());
  wait_stopped(tb, mask, 2000);
  settle(tb, 200);
  tb.progress("every load done, every chain ended or cancelled and every window closed");

  // Triggers: each event's fires against the plan, by the event's own wave
  std::map<unsigned, const Event*> by_wave;
  for (const Event& event : events) {
    if (!event.acquire) by_wave[event.wave] = &event;
  }
  std::map<const Event*, std::vector<Trigger>> seen;
  const std::vector<Trigger>& all = tb.wavegen.triggers();
  for (size_t n = triggers_before; n < all.size(); ++n) {
    auto found = by_wave.find(all[n].wave);
    if (found == by_wave.end() || found->second->sequencer != all[n].port) {
      tb.fail("unexpected trigger %s", all[n].str().c_str());
      continue;
    }
    seen[found->second].push_back(all[n]);
  }
  unsigned on_time = 0, late_fired = 0;
  for (const Event& event : events) {
    if (event.acquire) continue;
    const std::vector<Trigger>& fired = seen[&event];
    bool ok = fired.size() == event.fires.size();
    for (size_t n = 0; ok && n < fired.size(); ++n) {
      const Fire& fire = event.fires[n];
      ok = fired[n].cycle == base + static_cast<uint64_t>(fire.cycle) && fired[n].late == fire.late &&
           fired[n].fine_delay == event.phase && fired[n].amplitude == 0x2000 + event.sequencer;
    }
    if (!ok) {
      std::string expected, observed;
      for (const Fire& fire : event.fires) {
        expected += " " + std::to_string(fire.cycle) + (fire.late ? " late" : "");
      }
      for (const Trigger& trigger : fired) {
        observed += " " + std::to_string(static_cast<int64_t>(trigger.cycle - base)) + (trigger.late ? " late" : "") +
                    " phase " + std::to_string(trigger.fine_delay);
      }
      tb.fail("%s (sequencer %u): fires in cycles%s, expected%s (phase %u), counted from the start",
              event.name.c_str(), event.sequencer, observed.empty() ? " none" : observed.c_str(),
              expected.empty() ? " none" : expected.c_str(), event.phase);
    }
    for (const Fire& fire : event.fires) (fire.late ? late_fired : on_time) += 1;
  }
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!used[s]) continue;
    uint64_t ranged = tb.scoreboard.matched_ranged(s);
    tb.check(ranged == 0, "sequencer %u: the model gave %llu triggers a range of cycles", s,
             static_cast<unsigned long long>(ranged));
  }
  tb.progress("%u triggers on time and %u fired late checked against the plan", on_time, late_fired);

  // Counters and registers against the plan and the model
  std::vector<unsigned> trigger_records(kSequencers, 0), acquire_records(kSequencers, 0);
  for (const Event& event : events) {
    (event.acquire ? acquire_records : trigger_records)[event.sequencer] += static_cast<unsigned>(event.records.size());
  }
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!used[s]) continue;
    uint32_t late = tb.read(krk_seq_reg(s, KRK_SQ_TQ_LATE_COUNT));
    tb.check(late == trigger_records[s], "sequencer %u: TQ_LATE_COUNT %u, expected %u", s, late, trigger_records[s]);
    if (full) {
      uint32_t acquire_late = tb.read(krk_seq_reg(s, KRK_SQ_AQ_LATE_COUNT));
      tb.check(acquire_late == acquire_records[s], "sequencer %u: AQ_LATE_COUNT %u, expected %u", s, acquire_late,
               acquire_records[s]);
    }
    check_sequencer(tb, s, "after the loads");
    if (acquires[s]) check_result_count(tb, s);
  }
  check_errors(tb, "after the loads");
  check_irq(tb);

  // Records on the ring, once it is closed and matched to the model: every
  // late event and chain end once, and none dropped
  tb.close_default_ring();
  tb.progress("ring closed with %zu results and %zu error records", results.size(), errors.size());
  std::vector<std::tuple<unsigned, unsigned, uint64_t, std::string>> expected_records;
  for (const Event& event : events) {
    unsigned source = (event.acquire ? SOURCE_ACQUIRE_QUEUE : SOURCE_TRIGGER_QUEUE) + event.sequencer;
    for (const Record& record : event.records) {
      uint64_t deadline = static_cast<uint32_t>(start_ts + static_cast<uint64_t>(record.deadline));
      expected_records.emplace_back(source, record.cause, (uint64_t{event.id} << 32) | deadline, event.name);
    }
  }
  std::vector<bool> matched(expected_records.size(), false);
  unsigned late_records = 0, chain_ends = 0;
  for (const ErrorRecord& record : errors) {
    unsigned unit = record.source & ~SOURCE_INSTANCE_MASK;
    if (unit != SOURCE_TRIGGER_QUEUE && unit != SOURCE_ACQUIRE_QUEUE) continue;
    bool found = false;
    for (size_t n = 0; n < expected_records.size() && !found; ++n) {
      const auto& [source, cause, detail, name] = expected_records[n];
      if (matched[n] || source != record.source || cause != record.cause || detail != record.detail) continue;
      matched[n] = found = true;
      (cause == CAUSE_LATE ? late_records : chain_ends) += 1;
    }
    tb.check(found, "unexpected record from source 0x%02x: %s", record.source,
             detail_str(record.cause, record.detail).c_str());
  }
  for (size_t n = 0; n < expected_records.size(); ++n) {
    const auto& [source, cause, detail, name] = expected_records[n];
    tb.check(matched[n], "%s: no record from source 0x%02x with %s", name.c_str(), source,
             detail_str(cause, detail).c_str());
  }
  uint32_t dropped = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.check(dropped == 0, "ERROR_DROP_COUNT %u, expected 0", dropped);
  tb.progress("%u late records and %u chain ends matched, each once", late_records, chain_ends);

  // Results of each acquire in the order of their takes
  unsigned windows = 0, late_windows = 0, refused = 0, retired = 0;
  for (unsigned s = 0; full && s < kSequencers; ++s) {
    if (!acquires[s]) continue;
    std::vector<std::pair<const Event*, const Fire*>> expected;
    for (const Event& event : events) {
      if (!event.acquire || event.sequencer != s) continue;
      for (const Fire& fire : event.fires) expected.push_back({&event, &fire});
    }
    std::stable_sort(expected.begin(), expected.end(),
                     [](const auto& a, const auto& b) { return a.second->cycle < b.second->cycle; });
    std::vector<const ResultRecord*> own;
    for (const ResultRecord& result : results) {
      if (result.channel == s) own.push_back(&result);
    }
    tb.check(own.size() == expected.size(), "channel %u: %zu results, expected %zu", s, own.size(), expected.size());
    for (size_t n = 0; n < std::min(own.size(), expected.size()); ++n) {
      const Event& event = *expected[n].first;
      const Fire& fire = *expected[n].second;
      const ResultRecord& result = *own[n];
      bool late = (result.flags & FLAG_LATE) != 0;
      bool is_refused = (result.flags & FLAG_REFUSED) != 0;
      bool ok = result.serial == event.serial && is_refused == (fire.refused || fire.retired);
      if (fire.retired) ok = ok && (result.flags & FLAG_SYNC) != 0;
      if (!fire.refused && !fire.retired) {
        ok = ok && late == fire.late;
        uint64_t due = (start_ts + static_cast<uint64_t>(fire.deadline)) & kOpenMask;
        if (!fire.late) ok = ok && result.open_time == due;
      }
      std::string want = fire.refused ? "refused"
                         : fire.retired ? "retired"
                         : fire.late    ? "late"
                                        : "on time, opened at " + std::to_string(start_ts + fire.deadline);
      tb.check(ok, "%s: result %s, expected serial %u %s", event.name.c_str(), result.str().c_str(), event.serial,
               want.c_str());
      if (fire.refused) {
        ++refused;
      } else if (fire.retired) {
        ++retired;
      } else {
        ++windows;
        late_windows += fire.late;
      }
    }
  }
  if (full) {
    tb.progress("%u windows (%u late), %u refused and %u retired acquires checked in take order", windows, late_windows,
                refused, retired);
  }
}

}  // namespace krk::tests
