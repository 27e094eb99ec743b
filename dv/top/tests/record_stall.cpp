// A slave that stops for 10,000 cycles under full traffic

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

constexpr uint64_t kStallCycles = 10000;

KRK_TEST(record_stall, true) {
  tb.set_watchdog(900000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.dma_memory.set_response_delay(4, 24);
  RingSetup setup;
  setup.size = 1024;
  setup.coalesce_count = 32;
  setup.coalesce_timer = 64;
  ring.setup(setup);

  // Sixteen channels at the peak rate with a refused window per run, for
  // longer than the stall
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = 16;
  plan.repeats = 16;
  plan.refused_window = true;
  uint64_t windows = uint64_t{kChannels} * plan.repeats * (2 * plan.pairs + 1);
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  tb.progress("sixteen channels at the peak rate, %llu results", static_cast<unsigned long long>(windows));
  start(tb, kSequencerMask, 200);
  ring.run(1500);

  // Neither AWREADY nor WREADY for the length of the stall
  tb.progress("slave stalls for %llu cycles", static_cast<unsigned long long>(kStallCycles));
  tb.dma_memory.set_stall(1.0, 1.0);
  ring.run(kStallCycles);
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.progress("slave accepts again");
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 60000);

  // The overflow records and the counters account for every record the
  // model made and the ring lacks
  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  rules.errors_may_drop = true;
  model::RecordModel::Counts counts = ring.check("stalled slave", rules);
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint64_t missing = counts.local_missing + counts.remote_missing + counts.error_missing;
  tb.progress("stalled slave: %llu records missing, DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u; "
              "%llu overflow records count %llu at the ring and %llu in the record path",
              static_cast<unsigned long long>(missing), ring_drops, path_drops, collector_drops,
              static_cast<unsigned long long>(counts.overflow_records),
              static_cast<unsigned long long>(counts.overflow_total),
              static_cast<unsigned long long>(counts.overflow_path_total));
  tb.check(counts.local_expected == windows, "the model made %llu results for %llu acquires",
           static_cast<unsigned long long>(counts.local_expected), static_cast<unsigned long long>(windows));
  tb.check(counts.local_matched + counts.local_missing == windows, "%llu results matched and %llu missing of %llu",
           static_cast<unsigned long long>(counts.local_matched),
           static_cast<unsigned long long>(counts.local_missing), static_cast<unsigned long long>(windows));
  tb.check(path_drops > 0, "the stall dropped nothing in the record path");
  tb.check(counts.overflow_records > 0, "no overflow record after the stall");
  ring.check_losses_counted(counts, ring_drops, path_drops, collector_drops);
  ring.check_registers("stalled slave");
}

}  // namespace krk::tests
