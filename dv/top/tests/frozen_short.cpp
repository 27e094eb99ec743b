// Frozen-lane records at short runs

#include <algorithm>
#include <array>
#include <map>
#include <utility>

#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kLanes = 6;
constexpr unsigned kShortestRun = 1;
constexpr unsigned kShortRun = 6;
constexpr unsigned kStormCycles = 60;

// An expected record: lane and code
using LaneRecord = std::pair<unsigned, int16_t>;
using Freeze = std::pair<uint64_t, LaneRecord>;

// Records in the order the rule sends them. In each cycle the freezes of
// that cycle join the waiting records, a lane that is waiting already keeps
// its one record with the newer code, and the lowest waiting lane leaves.
std::vector<LaneRecord> leave_order(std::vector<Freeze> freezes) {
  std::stable_sort(freezes.begin(), freezes.end(), [](const Freeze& a, const Freeze& b) { return a.first < b.first; });
  std::map<unsigned, int16_t> waiting;
  std::vector<LaneRecord> order;
  size_t next = 0;
  for (uint64_t cycle = freezes.empty() ? 0 : freezes.front().first; next < freezes.size() || !waiting.empty();
       ++cycle) {
    for (; next < freezes.size() && freezes[next].first == cycle; ++next) {
      waiting[freezes[next].second.first] = freezes[next].second.second;
    }
    if (waiting.empty()) continue;
    order.emplace_back(waiting.begin()->first, waiting.begin()->second);
    waiting.erase(waiting.begin());
  }
  return order;
}

// Converter codes under the test's control. Outside its script a lane either
// holds its last code or toggles between two codes of its own, so that no
// run of two builds up.
class LaneScript {
 public:
  explicit LaneScript(Harness& tb) : tb_(tb) {
    tb.converter.set_source([this](uint64_t cycle, unsigned feedline, AdcCycle& adc) { drive(cycle, feedline, adc); });
  }
  ~LaneScript() { tb_.converter.set_source(nullptr); }

  void set_toggling(unsigned feedline, bool on) { toggling_[feedline] = on; }

  // A code no lane has carried lately
  int16_t fresh() {
    next_ = next_ >= 1500 ? 100 : next_ + 1;
    return next_;
  }

  // Lane carries code over cycles first to first + length - 1
  void hold(unsigned feedline, unsigned lane, int16_t code, uint64_t first, uint64_t length) {
    for (uint64_t cycle = first; cycle < first + length; ++cycle) script_[feedline][lane][cycle] = code;
  }

  // Lane takes a fresh code in each of length cycles from first and returns
  // the last
  int16_t step(unsigned feedline, unsigned lane, uint64_t first, uint64_t length) {
    int16_t code = 0;
    for (uint64_t cycle = first; cycle < first + length; ++cycle) {
      code = fresh();
      script_[feedline][lane][cycle] = code;
    }
    return code;
  }

 private:
  void drive(uint64_t cycle, unsigned feedline, AdcCycle& adc) {
    adc.valid = true;
    adc.overrange = 0;
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      std::map<uint64_t, int16_t>& script = script_[feedline][lane];
      int16_t& last = last_[feedline][lane];
      auto entry = script.find(cycle);
      if (entry != script.end()) {
        last = entry->second;
      } else if (toggling_[feedline]) {
        int16_t low = static_cast<int16_t>(-600 - 20 * static_cast<int>(lane));
        last = last == low ? static_cast<int16_t>(low - 1) : low;
      }
      adc.sample[lane] = last;
      script.erase(script.begin(), script.upper_bound(cycle));
    }
  }

  Harness& tb_;
  std::array<std::array<std::map<uint64_t, int16_t>, kLanes>, 2> script_;
  std::array<std::array<int16_t, kLanes>, 2> last_{};
  std::array<bool, 2> toggling_{};
  int16_t next_ = 100;
};

// Runs one scripted case on a feedline and checks the records it made on
// the ring, in the model and in the counters
class Cases {
 public:
  Cases(Harness& tb, RingReader& ring) : tb_(tb), ring_(ring) {}

  void run(const std::string& what, unsigned feedline, uint64_t cycles, const std::vector<LaneRecord>& expected,
           unsigned freezes, uint64_t timestamp_slack = 24) {
    tb_.progress("%s on feedline %u: %zu records from %u freezes expected", what.c_str(), feedline, expected.size(),
                 freezes);
    ring_.run(cycles + 40);
    ring_.drain(300, 20000);

    // The model follows the rule
    std::vector<LaneRecord> made;
    for (const model::ExpectedError& record : tb_.model.take_errors()) {
      if (record.source != SOURCE_INGRESS + feedline || record.cause != CAUSE_FROZEN) {
        tb_.fail("%s: the model made %s", what.c_str(), record.str().c_str());
        continue;
      }
      made.emplace_back(static_cast<unsigned>((record.detail >> 12) & 7),
                        static_cast<int16_t>(static_cast<int16_t>((record.detail & 0xfff) << 4) >> 4));
    }
    tb_.check(made == expected, "%s: the model made %zu records, %s, expected %s", what.c_str(), made.size(),
              describe(made).c_str(), describe(expected).c_str());

    // The design against the model
    model::RecordModel::Rules rules;
    rules.timestamp_slack = timestamp_slack;
    model::RecordModel::Counts counts = ring_.check(what, rules);
    tb_.check(counts.error_matched == expected.size() && counts.error_missing == 0,
              "%s: %llu error records on the ring and %llu missing, expected %zu", what.c_str(),
              static_cast<unsigned long long>(counts.error_matched),
              static_cast<unsigned long long>(counts.error_missing), expected.size());
    uint32_t frozen = tb_.read(krk_ingress_reg(feedline, KRK_IN_FROZEN_COUNT));
    uint32_t model_frozen = tb_.model.ingress_counter(feedline, KRK_IN_FROZEN_COUNT);
    tb_.check(frozen == model_frozen && frozen == frozen_[feedline] + freezes,
              "%s: FROZEN_COUNT %u, model %u, expected %u", what.c_str(), frozen, model_frozen,
              frozen_[feedline] + freezes);
    frozen_[feedline] = frozen;
    check_errors(tb_, what);
  }

  // First cycle of a case, clear of the register writes before it
  uint64_t begin() const { return tb_.cycle() + 8; }

 private:
  static std::string describe(const std::vector<LaneRecord>& records) {
    std::string text;
    for (const LaneRecord& record : records) {
      if (!text.empty()) text += " ";
      text += std::to_string(record.first) + ":" + std::to_string(record.second);
    }
    return text.empty() ? "none" : text;
  }

  Harness& tb_;
  RingReader& ring_;
  std::array<uint32_t, 2> frozen_{};
};

// At a run of 1 every new code freezes its lane, so a lane holds its code
// between cases
void shortest_run(Harness& tb, LaneScript& script, Cases& cases) {
  constexpr unsigned f = 1;

  // Six lanes in one cycle leave lowest first
  uint64_t t = cases.begin();
  std::vector<LaneRecord> expected;
  for (unsigned lane = 0; lane < kLanes; ++lane) expected.emplace_back(lane, script.step(f, lane, t, 1));
  cases.run("six lanes in one cycle", f, 8, expected, 6);

  // Lanes 5 down to 0 in consecutive cycles leave as they freeze
  t = cases.begin();
  expected.clear();
  for (unsigned n = 0; n < kLanes; ++n) expected.emplace_back(5 - n, script.step(f, 5 - n, t + n, 1));
  cases.run("lanes 5 to 0 in consecutive cycles", f, 8, expected, 6);

  // Lanes 2 and 4, then lane 0 in the next cycle, which passes lane 4
  t = cases.begin();
  int16_t code2 = script.step(f, 2, t, 1);
  int16_t code4 = script.step(f, 4, t, 1);
  int16_t code0 = script.step(f, 0, t + 1, 1);
  cases.run("lanes 2 and 4, then lane 0", f, 8, {{2, code2}, {0, code0}, {4, code4}}, 3);

  // Lane 3 freezes three times while lanes 0 to 2 go first, so one record
  // carries its newest code
  t = cases.begin();
  expected.clear();
  for (unsigned lane = 0; lane < 3; ++lane) expected.emplace_back(lane, script.step(f, lane, t, 1));
  expected.emplace_back(3, script.step(f, 3, t, 3));
  cases.run("lane 3 again before its record left", f, 8, expected, 6);

  // Lane 0 freezes in every cycle, so the record of lane 2 waits until lane
  // 0 stops. The specification does not say whether a waiting record carries
  // the cycle of its freeze or of its leaving, so either is accepted.
  t = cases.begin();
  expected.clear();
  for (unsigned n = 0; n < kStormCycles; ++n) expected.emplace_back(0, script.step(f, 0, t + n, 1));
  int16_t waiting = script.step(f, 2, t + 2, 1);
  expected.emplace_back(2, waiting);
  tb.progress("lane 0 of feedline %u takes a new code in each of %u cycles, lane 2 one code in the third", f,
              kStormCycles);
  cases.run("lane 2 behind a storm on lane 0", f, kStormCycles, expected, kStormCycles + 1, kStormCycles + 24);

  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), 0);
}

// At a run of 6 the lanes toggle between cases and a lane freezes on its
// sixth cycle of one code
void short_run(Harness& tb, LaneScript& script, Cases& cases) {
  constexpr unsigned f = 0;
  script.set_toggling(f, true);
  tb.tick(4);
  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), kShortRun);
  tb.progress("feedline %u: FROZEN_RUN %u", f, kShortRun);

  // Six lanes in one cycle
  uint64_t t = cases.begin();
  std::vector<LaneRecord> expected;
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    int16_t code = script.fresh();
    script.hold(f, lane, code, t, kShortRun + 2);
    expected.emplace_back(lane, code);
  }
  cases.run("six lanes in one cycle", f, kShortRun + 8, expected, 6);

  // Lanes 5 down to 0 in consecutive cycles
  t = cases.begin();
  expected.clear();
  for (unsigned n = 0; n < kLanes; ++n) {
    int16_t code = script.fresh();
    script.hold(f, 5 - n, code, t + n, kShortRun);
    expected.emplace_back(5 - n, code);
  }
  cases.run("lanes 5 to 0 in consecutive cycles", f, kShortRun + 12, expected, 6);

  // Lanes 2 and 4, then lane 0 in the next cycle
  t = cases.begin();
  std::array<int16_t, 3> codes = {script.fresh(), script.fresh(), script.fresh()};
  script.hold(f, 2, codes[0], t, kShortRun);
  script.hold(f, 4, codes[1], t, kShortRun);
  script.hold(f, 0, codes[2], t + 1, kShortRun);
  cases.run("lanes 2 and 4, then lane 0", f, kShortRun + 8, {{2, codes[0]}, {0, codes[2]}, {4, codes[1]}}, 3);

  // Every lane freezes every six cycles in step. Lane 5 leaves in the cycle
  // before it freezes again, so no record is shared.
  constexpr unsigned kPeriods = 8;
  t = cases.begin();
  expected.clear();
  for (unsigned period = 0; period < kPeriods; ++period) {
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      int16_t code = script.fresh();
      script.hold(f, lane, code, t + period * kShortRun, kShortRun);
      expected.emplace_back(lane, code);
    }
  }
  cases.run("every lane every six cycles", f, kPeriods * kShortRun + 8, expected, kPeriods * kLanes);

  // Lanes 0 to 4 freeze every six cycles at staggered phases, which leaves
  // lane 5 one free cycle in six
  t = cases.begin();
  std::vector<Freeze> freezes;
  for (unsigned period = 0; period < kPeriods; ++period) {
    for (unsigned lane = 0; lane < 5; ++lane) {
      int16_t code = script.fresh();
      uint64_t first = t + period * kShortRun + lane;
      script.hold(f, lane, code, first, kShortRun);
      freezes.emplace_back(first + kShortRun - 1, LaneRecord{lane, code});
    }
  }
  int16_t code5 = script.fresh();
  script.hold(f, 5, code5, t + 2, kShortRun);
  freezes.emplace_back(t + 2 + kShortRun - 1, LaneRecord{5, code5});
  expected = leave_order(freezes);
  cases.run("lane 5 among lanes 0 to 4 at staggered phases", f, kPeriods * kShortRun + 12, expected,
            kPeriods * 5 + 1);

  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), 0);
}

}  // namespace

KRK_TEST(frozen_short, true) {
  tb.set_watchdog(200000);
  align(tb);

  // The records of the lanes that freeze at the FROZEN_RUN write below are
  // left open, so the default ring closes before it
  tb.release_default_ring();
  tb.dma_memory.set_stall(0.0);
  LaneScript script(tb);
  tb.tick(20);

  // Whether a lane whose run already passed a newly written FROZEN_RUN
  // freezes is left open, so the shortest run is set while every lane holds
  // one code, and the counters are cleared before the ring starts
  tb.write(krk_ingress_reg(1, KRK_IN_FROZEN_RUN), kShortestRun);
  tb.progress("feedline 1: FROZEN_RUN %u", kShortestRun);
  tb.tick(40);
  tb.write(krk_ingress_reg(1, KRK_IN_FROZEN_COUNT), 0);
  tb.write(KRK_WIN_GLOBAL + KRK_ERROR_COUNT, 0);
  tb.tick(4);

  RingReader ring(tb);
  RingSetup setup;
  setup.size = 1024;
  ring.setup(setup);
  tb.model.take_errors();
  Cases cases(tb, ring);
  shortest_run(tb, script, cases);
  short_run(tb, script, cases);

  // The model leaves the ring notification to the ring reader
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
  check_irq(tb);
}

}  // namespace krk::tests
