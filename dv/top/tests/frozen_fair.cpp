// Frozen-lane records raised by cycle c + 7 of a freeze in cycle c

#include <algorithm>
#include <cstddef>
#include <map>
#include <optional>
#include <vector>

#include "frozen_lanes.h"

namespace krk::tests {
namespace {

// A record that does not wait is raised two cycles after its freeze, and
// every record by seven. A lane that freezes in every cycle therefore has a
// record leave at least once in six cycles.
constexpr uint64_t kRaiseDelay = 2;
constexpr uint64_t kRecordBound = 7;
constexpr uint64_t kLongestGap = kRecordBound - kRaiseDelay + 1;

constexpr unsigned kFeedline = 0;
constexpr unsigned kStormCycles = 60;
constexpr unsigned kStormLanes = 5;
constexpr unsigned kShortRun = 3;
constexpr unsigned kPeriods = 16;

unsigned lane_of(const ErrorRecord& record) { return static_cast<unsigned>((record.detail >> 12) & 7); }

int16_t code_of(const ErrorRecord& record) {
  return static_cast<int16_t>(static_cast<int16_t>((record.detail & 0xfff) << 4) >> 4);
}

// Every record of the rule is raised within the bound
void check_bound(Harness& tb, const std::string& what, const std::vector<LeftRecord>& records) {
  uint64_t worst = 0;
  for (const LeftRecord& record : records) {
    uint64_t raised = record.leave + kRaiseDelay;
    worst = std::max(worst, raised - record.first_freeze);
    tb.check(raised <= record.first_freeze + kRecordBound,
             "%s: the rule raises lane %u's record in cycle %llu for a freeze in cycle %llu", what.c_str(),
             record.lane, static_cast<unsigned long long>(raised),
             static_cast<unsigned long long>(record.first_freeze));
  }
  tb.progress("%s: %zu records, each raised within %llu cycles of its first freeze", what.c_str(), records.size(),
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

  // Leave cycle of each storm record that left before the storm's last cycle
  std::vector<std::optional<uint64_t>> leave(ring.size());
  for (size_t n = 0; n < ring.size(); ++n) {
    if (lane_of(ring[n]) >= kStormLanes) continue;
    auto found = cycle_of_code.find(code_of(ring[n]));
    if (found != cycle_of_code.end() && found->second < last) leave[n] = found->second;
  }

  // Lanes 0 to 4: each record raised by the bound of its first freeze
  for (unsigned lane = 0; lane < kStormLanes; ++lane) {
    uint64_t covered = first;
    unsigned seen = 0;
    for (size_t n = 0; n < ring.size(); ++n) {
      if (lane_of(ring[n]) != lane || !leave[n]) continue;
      tb.check(*leave[n] + kRaiseDelay <= covered + kRecordBound,
               "ring: lane %u's record left in cycle %llu, waiting since %llu", lane,
               static_cast<unsigned long long>(*leave[n]), static_cast<unsigned long long>(covered));
      covered = *leave[n] + 1;
      ++seen;
    }
    uint64_t least = (last - first) / kLongestGap;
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
    tb.check(latest + kRaiseDelay <= frozen->second + kRecordBound,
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

  // A run of 1, written while every lane holds code 0, freezes all six lanes
  // in the first cycle of the write. Their records go to the default ring.
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), 1);
  std::optional<uint64_t> from = tb.model.frozen_run_cycle(kFeedline);
  tb.check(from.has_value(), "feedline %u: the model took no FROZEN_RUN write", kFeedline);
  uint64_t written = from.value_or(tb.cycle());
  tb.progress("feedline %u: FROZEN_RUN 1 from cycle %llu", kFeedline, static_cast<unsigned long long>(written));
  std::vector<Freeze> held;
  for (unsigned lane = 0; lane < kLanes; ++lane) held.push_back({written, lane, 0});
  std::vector<LeftRecord> held_records = order.leave(held);
  check_bound(tb, "FROZEN_RUN 1 over held codes", held_records);
  tb.tick(40);

  // Read the freezes of the write, then clear the counters
  uint32_t count = tb.read(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_COUNT));
  uint32_t lanes = tb.read(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_LANES)) & 0x3f;
  tb.check(count == kLanes && count == tb.model.ingress_counter(kFeedline, KRK_IN_FROZEN_COUNT),
           "feedline %u: FROZEN_COUNT %u after FROZEN_RUN 1, model %u, expected %u", kFeedline, count,
           tb.model.ingress_counter(kFeedline, KRK_IN_FROZEN_COUNT), kLanes);
  tb.check(lanes == 0x3f && lanes == tb.model.ingress_counter(kFeedline, KRK_IN_FROZEN_LANES),
           "feedline %u: FROZEN_LANES 0x%02x after FROZEN_RUN 1, model 0x%02x, expected 0x3f", kFeedline, lanes,
           tb.model.ingress_counter(kFeedline, KRK_IN_FROZEN_LANES));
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

  // The records of the FROZEN_RUN 1 write come first, from the default ring
  std::vector<ErrorRecord> storm_ring = cases.ring_records();
  std::vector<LaneRecord> write_records = FrozenOrder::lanes(held_records);
  std::vector<LaneRecord> ring_first;
  for (size_t n = 0; n < std::min(write_records.size(), storm_ring.size()); ++n) {
    ring_first.emplace_back(lane_of(storm_ring[n]), code_of(storm_ring[n]));
  }
  tb.check(ring_first == write_records, "ring: the FROZEN_RUN 1 write left %s, expected %s",
           FrozenCases::describe(ring_first).c_str(), FrozenCases::describe(write_records).c_str());
  storm_ring.erase(storm_ring.begin(), storm_ring.begin() + static_cast<std::ptrdiff_t>(ring_first.size()));
  check_storm_ring(tb, storm_ring, freezes, t, t + kStormCycles - 1);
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
