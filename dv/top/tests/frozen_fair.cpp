// Frozen-lane records within six record slots

#include <algorithm>
#include <map>
#include <vector>

#include "frozen_lanes.h"

namespace krk::tests {
namespace {

// A waiting record must leave within six record slots of the ingress, its
// freeze cycle and the five after it. The specification will state its own
// bound for the round-robin service, and this one is used until it does.
constexpr uint64_t kBoundSlots = 6;

constexpr unsigned kFeedline = 0;
constexpr unsigned kStormCycles = 60;
constexpr unsigned kStormLanes = 5;
constexpr unsigned kShortRun = 3;
constexpr unsigned kPeriods = 16;

// Every record of the rule leaves within the bound
void check_bound(Harness& tb, const std::string& what, const std::vector<LeftRecord>& records) {
  uint64_t worst = 0;
  for (const LeftRecord& record : records) {
    uint64_t wait = record.leave - record.first_freeze;
    worst = std::max(worst, wait);
    tb.check(wait < kBoundSlots, "%s: the rule sends lane %u's record %llu cycles after its freeze", what.c_str(),
             record.lane, static_cast<unsigned long long>(wait));
  }
  tb.progress("%s: %zu records, each within %llu cycles of its first freeze", what.c_str(), records.size(),
              static_cast<unsigned long long>(worst));
}

// Leave cycles of the design's records, read from the ring alone. While
// lanes 0 to 4 freeze in every cycle, each of their records carries the code
// of the cycle it leaves, and a record of lane 5 leaves before the record
// after it.
void check_storm_ring(Harness& tb, const std::vector<ErrorRecord>& ring, const std::vector<Freeze>& freezes,
                      uint64_t first, uint64_t last) {
  std::map<int16_t, uint64_t> cycle_of_code;
  for (const Freeze& freeze : freezes) cycle_of_code[freeze.code] = freeze.cycle;
  auto lane_of = [](const ErrorRecord& record) { return static_cast<unsigned>((record.detail >> 12) & 7); };
  auto code_of = [](const ErrorRecord& record) {
    return static_cast<int16_t>(static_cast<int16_t>((record.detail & 0xfff) << 4) >> 4);
  };

  // Leave cycle of each storm record that left before the storm's last cycle
  std::vector<std::optional<uint64_t>> leave(ring.size());
  for (size_t n = 0; n < ring.size(); ++n) {
    if (lane_of(ring[n]) >= kStormLanes) continue;
    auto found = cycle_of_code.find(code_of(ring[n]));
    if (found != cycle_of_code.end() && found->second < last) leave[n] = found->second;
  }

  // Lanes 0 to 4: consecutive records at most six cycles apart
  for (unsigned lane = 0; lane < kStormLanes; ++lane) {
    uint64_t covered = first;
    unsigned seen = 0;
    for (size_t n = 0; n < ring.size(); ++n) {
      if (lane_of(ring[n]) != lane || !leave[n]) continue;
      tb.check(*leave[n] - covered < kBoundSlots, "ring: lane %u's record left in cycle %llu, waiting since %llu",
               lane, static_cast<unsigned long long>(*leave[n]), static_cast<unsigned long long>(covered));
      covered = *leave[n] + 1;
      ++seen;
    }
    uint64_t least = (last - first) / kBoundSlots;
    tb.check(seen >= least, "ring: lane %u has %u records inside the storm, expected at least %llu", lane, seen,
             static_cast<unsigned long long>(least));
  }

  // Lane 5: before the next storm record, which bounds its leave cycle
  unsigned checked = 0;
  for (size_t n = 0; n < ring.size(); ++n) {
    if (lane_of(ring[n]) != 5) continue;
    auto frozen = cycle_of_code.find(code_of(ring[n]));
    if (frozen == cycle_of_code.end()) {
      tb.fail("ring: lane 5 record with code %d, which the storm never gave it", code_of(ring[n]));
      continue;
    }
    size_t next = n + 1;
    while (next < ring.size() && !leave[next]) ++next;
    if (next == ring.size()) {
      tb.fail("ring: lane 5's record of cycle %llu left after the storm ended in cycle %llu",
              static_cast<unsigned long long>(frozen->second), static_cast<unsigned long long>(last));
      continue;
    }
    uint64_t latest = *leave[next] - (next - n);
    tb.check(latest - frozen->second < kBoundSlots,
             "ring: lane 5's record of cycle %llu left in cycle %llu or earlier, %llu cycles late at most",
             static_cast<unsigned long long>(frozen->second), static_cast<unsigned long long>(latest),
             static_cast<unsigned long long>(latest - frozen->second));
    tb.progress("ring: lane 5 froze in cycle %llu and its record left by cycle %llu",
                static_cast<unsigned long long>(frozen->second), static_cast<unsigned long long>(latest));
    ++checked;
  }
  tb.check(checked == 3, "ring: %u records of lane 5 checked, expected 3", checked);
}

}  // namespace

KRK_TEST(frozen_fair, true) {
  tb.set_watchdog(200000);
  align(tb);
  tb.dma_memory.set_stall(0.0);
  LaneScript script(tb);
  FrozenOrder order;
  tb.tick(20);

  // A run of 1, set while every lane holds one code, freezes all six lanes
  // in the next cycle. Their records go before the ring starts.
  uint64_t written = tb.cycle();
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), 1);
  tb.progress("feedline %u: FROZEN_RUN 1", kFeedline);
  std::vector<Freeze> held;
  for (unsigned lane = 0; lane < kLanes; ++lane) held.push_back({written, lane, 0});
  order.leave(held);
  tb.tick(40);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_COUNT), 0);
  tb.write(KRK_WIN_GLOBAL + KRK_ERROR_COUNT, 0);
  tb.tick(4);

  RingReader ring(tb);
  RingSetup setup;
  setup.size = 1024;
  ring.setup(setup);
  tb.model.take_errors();
  FrozenCases cases(tb, ring);

  // Lanes 0 to 4 take a new code in every cycle, lane 5 three times
  uint64_t t = cases.begin();
  std::vector<Freeze> freezes;
  for (unsigned n = 0; n < kStormCycles; ++n) {
    for (unsigned lane = 0; lane < kStormLanes; ++lane) {
      freezes.push_back({t + n, lane, script.step(kFeedline, lane, t + n, 1)});
    }
  }
  for (unsigned n : {7u, 26u, 45u}) freezes.push_back({t + n, 5, script.step(kFeedline, 5, t + n, 1)});
  tb.progress("lanes 0 to 4 freeze in each of %u cycles, lane 5 in three of them", kStormCycles);
  std::vector<LeftRecord> expected = order.leave(freezes);
  check_bound(tb, "storm at a run of 1", expected);
  unsigned storm_freezes = kStormCycles * kStormLanes + 3;
  cases.collect("storm at a run of 1", kFeedline, kStormCycles, expected.size(), storm_freezes);
  check_storm_ring(tb, cases.ring_records(), freezes, t, t + kStormCycles - 1);
  cases.check("storm at a run of 1", kFeedline, FrozenOrder::lanes(expected), storm_freezes);

  // Lanes toggle while the detector is off, then a run of 3
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), 0);
  script.set_toggling(kFeedline, true);
  tb.tick(8);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), kShortRun);
  tb.progress("feedline %u: FROZEN_RUN %u", kFeedline, kShortRun);

  // Lanes 0 to 4 freeze together every three cycles, lane 5 three times
  t = cases.begin();
  freezes.clear();
  auto freeze = [&](unsigned lane, uint64_t first) {
    int16_t code = script.fresh();
    script.hold(kFeedline, lane, code, first, kShortRun);
    freezes.push_back({first + kShortRun - 1, lane, code});
  };
  for (unsigned period = 0; period < kPeriods; ++period) {
    for (unsigned lane = 0; lane < kStormLanes; ++lane) freeze(lane, t + period * kShortRun);
  }
  for (unsigned n : {4u, 20u, 37u}) freeze(5, t + n);
  expected = order.leave(freezes);
  check_bound(tb, "lanes in step at a run of 3", expected);
  cases.run("lanes in step at a run of 3", kFeedline, kPeriods * kShortRun + 8, FrozenOrder::lanes(expected),
            kPeriods * kStormLanes + 3);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), 0);

  // The model leaves the ring notification to the ring reader
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
  check_irq(tb);
}

}  // namespace krk::tests
