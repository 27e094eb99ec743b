// FROZEN_RUN writes against runs already under way

#include <algorithm>
#include <array>
#include <optional>
#include <vector>

#include "frozen_lanes.h"

namespace krk::tests {
namespace {

constexpr unsigned kOldRun = 60;
constexpr unsigned kNewRun = 20;
constexpr unsigned kRaisedRun = 120;
constexpr unsigned kLoweredRun = 10;
constexpr unsigned kEnabledRun = 16;
constexpr uint64_t kLead = 200;
constexpr uint64_t kHold = 400;

// First cycle of the last FROZEN_RUN write that the model took from the bus
uint64_t write_cycle(Harness& tb, unsigned feedline) {
  std::optional<uint64_t> first = tb.model.frozen_run_cycle(feedline);
  if (!first) {
    tb.fail("feedline %u: the model took no FROZEN_RUN write", feedline);
    return tb.cycle();
  }
  return *first;
}

// Runs the ring reader until a write issued then applies from the given
// cycle, writes and returns the cycle from which the model applies it
uint64_t write_at(Harness& tb, RingReader& ring, uint64_t cycle, uint64_t latency, unsigned feedline, unsigned value) {
  // The host loop may overrun by a read, so the last cycles are plain ticks
  constexpr uint64_t kMargin = 40;
  if (tb.cycle() + latency + kMargin < cycle) ring.run(cycle - latency - kMargin - tb.cycle());
  if (tb.cycle() + latency < cycle) tb.tick(cycle - latency - tb.cycle());
  if (tb.cycle() + latency > cycle) {
    tb.fail("feedline %u: FROZEN_RUN write for cycle %llu issued too late", feedline,
            static_cast<unsigned long long>(cycle));
  }
  tb.write(krk_ingress_reg(feedline, KRK_IN_FROZEN_RUN), value);
  uint64_t first = write_cycle(tb, feedline);
  tb.progress("feedline %u: FROZEN_RUN %u written for cycle %llu, applies from cycle %llu", feedline, value,
              static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(first));
  return first;
}

// Freezes of a lane that holds a code for a number of cycles from first on,
// under FROZEN_RUN values that each apply from the sample of their first
// cycle. The lane is frozen while its run is at least the value in force and
// freezes whenever it becomes frozen within the run.
struct Threshold {
  uint64_t first = 0;
  unsigned value = 0;
};

void hold_freezes(std::vector<Freeze>& freezes, const std::vector<Threshold>& thresholds, unsigned lane, int16_t code,
                  uint64_t first, uint64_t length) {
  bool frozen = false;
  for (uint64_t cycle = first; cycle < first + length; ++cycle) {
    unsigned value = 0;
    for (const Threshold& threshold : thresholds) {
      if (threshold.first <= cycle) value = threshold.value;
    }
    bool now = value != 0 && cycle - first + 1 >= value;
    if (now && !frozen) freezes.push_back({cycle, lane, code});
    frozen = now;
  }
}

// Freeze cycle of a lane that holds a code from first on, with a run
// threshold that applies from cycle from on
uint64_t freeze_cycle(uint64_t first, unsigned run, uint64_t from) { return std::max(first + run - 1, from); }

// Runs longer and shorter than values written over them, with the detector
// on: lowered below some runs, raised above frozen ones, lowered again.
// Returns the write latency.
uint64_t lowered_and_raised(Harness& tb, LaneScript& script, RingReader& ring, FrozenCases& cases, FrozenOrder& order) {
  constexpr unsigned f = 0;
  script.set_toggling(f, true);
  tb.tick(4);

  // Measure the cycles from issue to the first cycle of the write, which the
  // AXI4-Lite master keeps fixed without stalls, so that a run can be at the
  // written value exactly
  uint64_t issued = tb.cycle();
  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), kOldRun);
  uint64_t old_first = write_cycle(tb, f);
  uint64_t latency = old_first - issued;
  tb.progress("feedline %u: FROZEN_RUN %u, lanes toggling, writes apply %llu cycles after issue", f, kOldRun,
              static_cast<unsigned long long>(latency));

  // Runs at the first write: lane 0 above the new value, lane 1 at it, lane
  // 2 below it, lane 3 already frozen at the old value, lane 4 toggling
  uint64_t w = tb.cycle() + kLead;
  std::array<int16_t, kLanes> codes{};
  const uint64_t starts[4] = {w - 45, w - kNewRun + 1, w - 8, w - 100};
  for (unsigned lane = 0; lane < 4; ++lane) {
    codes[lane] = script.fresh();
    script.hold(f, lane, codes[lane], starts[lane], kHold);
  }

  // Lane 5 holds a code past the new value after the first write, and
  // holds another one across the last write
  int16_t first5 = script.fresh();
  int16_t second5 = script.fresh();
  uint64_t first5_start = w + 30;
  uint64_t raise = w + 100;
  uint64_t lower = w + 150;
  uint64_t second5_start = lower - 15;
  script.hold(f, 5, first5, first5_start, kNewRun + 5);
  script.hold(f, 5, second5, second5_start, 60);

  // Raising the value above the runs of frozen lanes unfreezes them, and a
  // run that reaches the raised value or the lowered one freezes again
  std::vector<Threshold> thresholds = {{old_first, kOldRun}};
  thresholds.push_back({write_at(tb, ring, w, latency, f, kNewRun), kNewRun});
  thresholds.push_back({write_at(tb, ring, raise, latency, f, kRaisedRun), kRaisedRun});
  thresholds.push_back({write_at(tb, ring, lower, latency, f, kLoweredRun), kLoweredRun});
  std::vector<Freeze> freezes;
  for (unsigned lane = 0; lane < 4; ++lane) hold_freezes(freezes, thresholds, lane, codes[lane], starts[lane], kHold);
  hold_freezes(freezes, thresholds, 5, first5, first5_start, kNewRun + 5);
  hold_freezes(freezes, thresholds, 5, second5, second5_start, 60);
  std::sort(freezes.begin(), freezes.end(),
            [](const Freeze& a, const Freeze& b) { return a.cycle != b.cycle ? a.cycle < b.cycle : a.lane < b.lane; });
  ring.run(20);
  uint32_t lanes = tb.read(krk_ingress_reg(f, KRK_IN_FROZEN_LANES)) & 0x3f;
  tb.check(lanes == 0x2f && lanes == tb.model.ingress_counter(f, KRK_IN_FROZEN_LANES),
           "feedline %u: FROZEN_LANES 0x%02x, model 0x%02x, expected 0x2f", f, lanes,
           tb.model.ingress_counter(f, KRK_IN_FROZEN_LANES));

  std::vector<LaneRecord> expected = FrozenOrder::lanes(order.leave(freezes));
  cases.run("FROZEN_RUN lowered, raised and lowered again", f, 8, expected, static_cast<unsigned>(freezes.size()));
  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), 0);
  return latency;
}

// The detector turned on over runs above, at and below the value
void enabled_over_runs(Harness& tb, LaneScript& script, RingReader& ring, FrozenCases& cases, FrozenOrder& order,
                       uint64_t latency) {
  constexpr unsigned f = 1;
  script.set_toggling(f, true);
  tb.tick(4);
  uint64_t w = tb.cycle() + kLead;
  const uint64_t runs[5] = {100, kEnabledRun + 1, kEnabledRun, kEnabledRun - 1, 5};
  std::array<int16_t, kLanes> codes{};
  std::array<uint64_t, kLanes> starts{};
  for (unsigned lane = 0; lane < 5; ++lane) {
    codes[lane] = script.fresh();
    starts[lane] = w - runs[lane] + 1;
    script.hold(f, lane, codes[lane], starts[lane], kHold);
  }
  tb.progress("feedline %u: lanes 0 to 4 reach runs of 100, %u, %u, %u and 5 as the detector turns on at %u, lane 5 "
              "toggles", f, kEnabledRun + 1, kEnabledRun, kEnabledRun - 1, kEnabledRun);

  uint64_t from = write_at(tb, ring, w, latency, f, kEnabledRun);
  std::vector<Freeze> freezes;
  for (unsigned lane = 0; lane < 5; ++lane) {
    freezes.push_back({freeze_cycle(starts[lane], kEnabledRun, from), lane, codes[lane]});
  }
  ring.run(40);
  uint32_t lanes = tb.read(krk_ingress_reg(f, KRK_IN_FROZEN_LANES)) & 0x3f;
  tb.check(lanes == 0x1f && lanes == tb.model.ingress_counter(f, KRK_IN_FROZEN_LANES),
           "feedline %u: FROZEN_LANES 0x%02x, model 0x%02x, expected 0x1f", f, lanes,
           tb.model.ingress_counter(f, KRK_IN_FROZEN_LANES));

  std::vector<LaneRecord> expected = FrozenOrder::lanes(order.leave(freezes));
  cases.run("detector turned on over held codes", f, 8, expected, 5);
  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), 0);
}

}  // namespace

KRK_TEST(frozen_run_write, true) {
  tb.set_watchdog(200000);
  align(tb);
  tb.dma_memory.set_stall(0.0);
  tb.axil.set_stall(0.0);
  LaneScript script(tb);
  std::array<FrozenOrder, 2> order;
  tb.tick(20);

  RingReader ring(tb);
  RingSetup setup;
  setup.size = 256;
  ring.setup(setup);
  tb.model.take_errors();
  FrozenCases cases(tb, ring);
  uint64_t latency = lowered_and_raised(tb, script, ring, cases, order[0]);
  enabled_over_runs(tb, script, ring, cases, order[1], latency);

  // The model leaves the ring notification to the ring reader
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
  check_irq(tb);
}

}  // namespace krk::tests
