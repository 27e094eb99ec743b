// Notification by count, by timer and on an arm with records pending

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

// Pairs of records from channel 0, far apart
void sparse_windows(Harness& tb, unsigned pairs, unsigned step) {
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = step;
  plan.pairs = pairs;
  tb.load_program(0, window_program(tb, plan).words());
  start(tb, 0x0001, 200);
}

}  // namespace

KRK_TEST(dma_coalesce, true) {
  tb.set_watchdog(600000);
  RingReader ring(tb);
  setup_record_channels(tb, 0x0001, kWindowMin);
  align(tb);
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.dma_memory.set_response_delay(2, 8);
  model::RecordModel::Rules rules;

  // By count: four records wake the host, the timer never does
  tb.progress("notification by count");
  RingSetup setup;
  setup.size = 64;
  setup.coalesce_count = 4;
  setup.coalesce_timer = 1000000;
  ring.setup(setup);
  uint64_t wakes = ring.wakes();
  sparse_windows(tb, 10, 400);
  run_until_stopped(tb, ring, 0x0001, 40000);
  ring.run(5000);
  uint64_t by_count = ring.wakes() - wakes;
  tb.progress("by count: %llu wakes for %llu records", static_cast<unsigned long long>(by_count),
              static_cast<unsigned long long>(ring.read_count()));
  tb.check(ring.read_count() == 20 && by_count == 5, "by count: %llu wakes for %llu records, expected 5 for 20",
           static_cast<unsigned long long>(by_count), static_cast<unsigned long long>(ring.read_count()));
  ring.check("by count", rules);

  // By timer: every pair wakes the host once, 150 cycles after its first
  tb.progress("notification by timer");
  ring.set_coalescing(1000, 150);
  wakes = ring.wakes();
  uint64_t read = ring.read_count();
  sparse_windows(tb, 10, 400);
  run_until_stopped(tb, ring, 0x0001, 40000);
  ring.run(5000);
  uint64_t by_timer = ring.wakes() - wakes;
  tb.progress("by timer: %llu wakes for %llu records", static_cast<unsigned long long>(by_timer),
              static_cast<unsigned long long>(ring.read_count() - read));
  tb.check(ring.read_count() - read == 20 && by_timer == 10, "by timer: %llu wakes for %llu records, expected 10 for 20",
           static_cast<unsigned long long>(by_timer), static_cast<unsigned long long>(ring.read_count() - read));
  ring.check("by timer", rules);

  // A count of 0 or 1 and a timer of 0 fire on the first record
  const std::pair<uint32_t, uint32_t> firsts[] = {{0, 1000000}, {1, 1000000}, {1000, 0}};
  for (const auto& [count, timer] : firsts) {
    tb.progress("coalescing count %u, timer %u", count, timer);
    ring.set_coalescing(count, timer);
    wakes = ring.wakes();
    sparse_windows(tb, 3, 600);
    run_until_stopped(tb, ring, 0x0001, 40000);
    ring.run(5000);
    tb.check(ring.wakes() - wakes >= 3, "count %u, timer %u: %llu wakes for three pairs", count, timer,
             static_cast<unsigned long long>(ring.wakes() - wakes));
  }
  ring.check("first record", rules);

  // An armed host shows in STATUS
  ring.set_coalescing(1000, 1000000);
  ring.run(300);
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_STATUS, KRK_DMA_STATUS_ARMED, 0xffffffff, "STATUS with the host asleep");

  // An arm while records are pending fires at once, so a record that came
  // after the host's last poll is never stranded
  tb.progress("arm with records pending");
  ring.set_coalescing(1000, 1000000);
  ring.run(200);
  ring.set_reading(false);
  sparse_windows(tb, 5, 500);
  unsigned stranded = 0;
  for (unsigned round = 0; round < 5; ++round) {
    uint64_t before = ring.visible_count();
    if (!tb.wait_until([&] { return ring.visible_count() > before; }, 3000, "a record to show")) break;
    tb.tick(30);
    if (!ring.arm_and_sleep(200)) ++stranded;
    ring.set_reading(true);
    ring.poll();
    ring.set_reading(false);
  }
  tb.check(stranded == 0, "arm with records pending: %u of 5 arms did not fire", stranded);
  ring.set_reading(true);
  run_until_stopped(tb, ring, 0x0001, 40000);
  ring.set_coalescing(1, 100);
  ring.drain(600, 20000);
  ring.check("arm with records pending", rules);
  ring.check_registers("coalescing");
}

}  // namespace krk::tests
