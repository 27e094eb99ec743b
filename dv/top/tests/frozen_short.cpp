// Frozen-lane records at short runs

#include <array>
#include <vector>

#include "frozen_lanes.h"

namespace krk::tests {
namespace {

constexpr unsigned kShortestRun = 1;
constexpr unsigned kShortRun = 6;
constexpr unsigned kStormCycles = 60;

// At a run of 1 every new code freezes its lane, so a lane holds its code
// between cases
void shortest_run(Harness& tb, LaneScript& script, FrozenCases& cases, FrozenOrder& order) {
  constexpr unsigned f = 1;

  // Six lanes in one cycle
  uint64_t t = cases.begin();
  std::vector<Freeze> freezes;
  for (unsigned lane = 0; lane < kLanes; ++lane) freezes.push_back({t, lane, script.step(f, lane, t, 1)});
  cases.run("six lanes in one cycle", f, 8, FrozenOrder::lanes(order.leave(freezes)), 6);

  // Lanes 5 down to 0 in consecutive cycles leave as they freeze
  t = cases.begin();
  freezes.clear();
  for (unsigned n = 0; n < kLanes; ++n) freezes.push_back({t + n, 5 - n, script.step(f, 5 - n, t + n, 1)});
  cases.run("lanes 5 to 0 in consecutive cycles", f, 8, FrozenOrder::lanes(order.leave(freezes)), 6);

  // Lanes 2 and 4, then lane 0 in the next cycle
  t = cases.begin();
  freezes = {{t, 2, script.step(f, 2, t, 1)}, {t, 4, script.step(f, 4, t, 1)}, {t + 1, 0, script.step(f, 0, t + 1, 1)}};
  cases.run("lanes 2 and 4, then lane 0", f, 8, FrozenOrder::lanes(order.leave(freezes)), 3);

  // Lane 3 freezes three times while other lanes go first, so one record
  // carries its newest code
  t = cases.begin();
  freezes.clear();
  for (unsigned lane = 0; lane < 3; ++lane) freezes.push_back({t, lane, script.step(f, lane, t, 1)});
  for (unsigned n = 0; n < 3; ++n) freezes.push_back({t + n, 3, script.step(f, 3, t + n, 1)});
  cases.run("lane 3 again before its record left", f, 8, FrozenOrder::lanes(order.leave(freezes)), 6);

  // Lane 0 freezes in every cycle and lane 2 once, whose record leaves
  // within a round of the lanes while lane 0 keeps freezing
  t = cases.begin();
  freezes.clear();
  for (unsigned n = 0; n < kStormCycles; ++n) freezes.push_back({t + n, 0, script.step(f, 0, t + n, 1)});
  freezes.push_back({t + 2, 2, script.step(f, 2, t + 2, 1)});
  tb.progress("lane 0 of feedline %u takes a new code in each of %u cycles, lane 2 one code in the third", f,
              kStormCycles);
  cases.run("lane 2 during a storm on lane 0", f, kStormCycles, FrozenOrder::lanes(order.leave(freezes)),
            kStormCycles + 1);

  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), 0);
}

// At a run of 6 the lanes toggle between cases and a lane freezes on its
// sixth cycle of one code
void short_run(Harness& tb, LaneScript& script, FrozenCases& cases, FrozenOrder& order) {
  constexpr unsigned f = 0;
  script.set_toggling(f, true);
  tb.tick(4);
  tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), kShortRun);
  tb.progress("feedline %u: FROZEN_RUN %u", f, kShortRun);

  // Hold a fresh code on a lane for a run and note its freeze
  std::vector<Freeze> freezes;
  auto freeze = [&](unsigned lane, uint64_t first, uint64_t length) {
    int16_t code = script.fresh();
    script.hold(f, lane, code, first, length);
    freezes.push_back({first + kShortRun - 1, lane, code});
  };

  // Six lanes in one cycle
  uint64_t t = cases.begin();
  for (unsigned lane = 0; lane < kLanes; ++lane) freeze(lane, t, kShortRun + 2);
  cases.run("six lanes in one cycle", f, kShortRun + 8, FrozenOrder::lanes(order.leave(freezes)), 6);

  // Lanes 5 down to 0 in consecutive cycles
  t = cases.begin();
  freezes.clear();
  for (unsigned n = 0; n < kLanes; ++n) freeze(5 - n, t + n, kShortRun);
  cases.run("lanes 5 to 0 in consecutive cycles", f, kShortRun + 12, FrozenOrder::lanes(order.leave(freezes)), 6);

  // Lanes 2 and 4, then lane 0 in the next cycle
  t = cases.begin();
  freezes.clear();
  freeze(2, t, kShortRun);
  freeze(4, t, kShortRun);
  freeze(0, t + 1, kShortRun);
  cases.run("lanes 2 and 4, then lane 0", f, kShortRun + 8, FrozenOrder::lanes(order.leave(freezes)), 3);

  // Every lane freezes every six cycles in step. Each round of six records
  // ends before the next freezes, so no record is shared.
  constexpr unsigned kPeriods = 8;
  t = cases.begin();
  freezes.clear();
  for (unsigned period = 0; period < kPeriods; ++period) {
    for (unsigned lane = 0; lane < kLanes; ++lane) freeze(lane, t + period * kShortRun, kShortRun);
  }
  cases.run("every lane every six cycles", f, kPeriods * kShortRun + 8, FrozenOrder::lanes(order.leave(freezes)),
            kPeriods * kLanes);

  // Lanes 0 to 4 freeze every six cycles at staggered phases, and lane 5
  // once among them
  t = cases.begin();
  freezes.clear();
  for (unsigned period = 0; period < kPeriods; ++period) {
    for (unsigned lane = 0; lane < 5; ++lane) freeze(lane, t + period * kShortRun + lane, kShortRun);
  }
  freeze(5, t + 2, kShortRun);
  cases.run("lane 5 among lanes 0 to 4 at staggered phases", f, kPeriods * kShortRun + 12,
            FrozenOrder::lanes(order.leave(freezes)), kPeriods * 5 + 1);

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

  // The shortest run is set while every lane holds one code, which freezes
  // all six lanes in the next cycle. Their records go before the ring
  // starts, and the counters are cleared.
  std::array<FrozenOrder, 2> order;
  uint64_t written = tb.cycle();
  tb.write(krk_ingress_reg(1, KRK_IN_FROZEN_RUN), kShortestRun);
  tb.progress("feedline 1: FROZEN_RUN %u", kShortestRun);
  std::vector<Freeze> held;
  for (unsigned lane = 0; lane < kLanes; ++lane) held.push_back({written, lane, 0});
  order[1].leave(held);
  tb.tick(40);
  tb.write(krk_ingress_reg(1, KRK_IN_FROZEN_COUNT), 0);
  tb.write(KRK_WIN_GLOBAL + KRK_ERROR_COUNT, 0);
  tb.tick(4);

  RingReader ring(tb);
  RingSetup setup;
  setup.size = 1024;
  ring.setup(setup);
  tb.model.take_errors();
  FrozenCases cases(tb, ring);
  shortest_run(tb, script, cases, order[1]);
  short_run(tb, script, cases, order[0]);

  // The model leaves the ring notification to the ring reader
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
  check_irq(tb);
}

}  // namespace krk::tests
