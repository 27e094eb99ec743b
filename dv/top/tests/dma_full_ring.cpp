// Full ring: drops, the overflow record and a disabled DMA

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

KRK_TEST(dma_full_ring, true) {
  tb.set_watchdog(600000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.dma_memory.set_response_delay(4, 16);
  RingSetup setup;
  setup.size = 32;
  setup.coalesce_count = 8;
  setup.coalesce_timer = 100;
  ring.setup(setup);

  // The host stops reading while sixteen channels fill the ring
  tb.progress("host stopped, ring of %u records", setup.size);
  ring.set_reading(false);
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = 8;
  plan.repeats = 2;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 40000);
  tb.tick(600);
  tb.check(ring.visible_count() == setup.size - 1, "%llu records written to a ring of %u with the host stopped",
           static_cast<unsigned long long>(ring.visible_count()), setup.size);
  uint32_t drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t pending = tb.read(KRK_WIN_DMA + KRK_DMA_PENDING);
  tb.progress("full ring: DROP_COUNT %u, PENDING %u", drops, pending);
  tb.check(pending == setup.size - 1, "full ring: PENDING %u, expected %u", pending, setup.size - 1);
  tb.check(drops > 0, "full ring: no drop counted");

  // Space frees: the next record is the overflow record with the count
  tb.progress("host reads again");
  ring.set_reading(true);
  ring.run(400);
  for (unsigned s = 0; s < 2; ++s) {
    WindowPlan one;
    one.pairs = 2;
    tb.load_program(s, window_program(tb, one).words());
  }
  start(tb, 0x0003, 200);
  run_until_stopped(tb, ring, 0x0003, 20000);
  ring.drain(600, 20000);
  const std::vector<unsigned>& types = ring.types();
  size_t next = setup.size - 1;
  tb.check(types.size() > next && types[next] == RECORD_OVERFLOW,
           "record %zu after the full ring has type %u, expected the overflow record", next,
           types.size() > next ? types[next] : 0);
  tb.check(ring.overflow_records() == 1, "%llu overflow records, expected 1",
           static_cast<unsigned long long>(ring.overflow_records()));
  drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  tb.check(ring.overflow_total() == drops, "overflow record counts %llu, DROP_COUNT %u",
           static_cast<unsigned long long>(ring.overflow_total()), drops);
  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  model::RecordModel::Counts counts = ring.check("full ring", rules);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.check(counts.local_missing + counts.error_missing == uint64_t{drops} + path_drops + collector_drops,
           "full ring: %llu records missing, DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u",
           static_cast<unsigned long long>(counts.local_missing + counts.error_missing), drops, path_drops,
           collector_drops);
  ring.check_registers("after the full ring");

  // A disabled DMA takes no record; enabled again, it loses none
  tb.progress("DMA disabled during traffic");
  ring.setup(setup);
  tb.write(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0);
  tb.write(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, 0);
  plan.repeats = 3;
  for (unsigned s = 0; s < 4; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, 0x000f, 200);
  ring.run(300);
  ring.control(false, false);
  uint64_t off = tb.cycle();
  ring.run(600);
  uint64_t written = ring.visible_count();
  ring.control(true, false);
  tb.progress("disabled from cycle %llu to %llu", static_cast<unsigned long long>(off),
              static_cast<unsigned long long>(tb.cycle()));
  run_until_stopped(tb, ring, 0x000f, 40000);
  ring.drain(600, 20000);
  tb.check(ring.visible_count() > written, "no record written after the DMA was enabled again");
  rules.ring_may_fill = false;
  counts = ring.check("disabled DMA", rules);
  tb.check(counts.local_excused > 0 && counts.local_excused < 4ull * kChannels * plan.repeats,
           "disabled DMA: %llu of %llu results dropped", static_cast<unsigned long long>(counts.local_excused),
           4ull * kChannels * plan.repeats);
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0, 0xffffffff, "disabled DMA: DROP_COUNT");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, 0, 0xffffffff, "disabled DMA: RECORD_DROP_COUNT");
  ring.check_registers("after the disabled stretch");
}

}  // namespace krk::tests
