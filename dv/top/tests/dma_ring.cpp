// Ring wrap, burst splits and outstanding bursts

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

// Bursts that end on a 4 KB boundary or at the ring end
void count_splits(Harness& tb, const RingSetup& setup, size_t first_burst, const std::string& what) {
  const auto& log = tb.dma_memory.burst_log();
  uint64_t ring_end = setup.base + 16ull * setup.size;
  unsigned page_ends = 0;
  unsigned ring_ends = 0;
  unsigned longest = 0;
  for (size_t n = first_burst; n < log.size(); ++n) {
    uint64_t end = log[n].addr + 16ull * log[n].beats;
    if (end == ring_end) ++ring_ends;
    else if (end % 4096 == 0) ++page_ends;
    longest = std::max(longest, log[n].beats);
    uint64_t index = (log[n].addr - setup.base) / 16;
    tb.check(index % 16 + log[n].beats <= 16, "%s: burst of %u records at index %llu runs past a multiple of 16",
             what.c_str(), log[n].beats, static_cast<unsigned long long>(index));
  }
  tb.progress("%s: %zu bursts, %u end on a 4 KB boundary inside the ring, %u at the ring end, longest %u beats",
              what.c_str(), log.size() - first_burst, page_ends, ring_ends, longest);
  tb.check(ring_ends > 0 && page_ends > 0, "%s: no burst ended at a 4 KB boundary or at the ring end", what.c_str());
}

}  // namespace

KRK_TEST(dma_ring, true) {
  tb.set_watchdog(800000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);

  // A ring of 512 records spans two 4 KB pages; four and a half laps
  tb.progress("ring wrap and burst splits");
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.dma_memory.set_response_delay(4, 24);
  RingSetup setup;
  setup.base = 0x00000000abcde000ull;
  setup.size = 512;
  setup.coalesce_count = 24;
  setup.coalesce_timer = 100;
  ring.setup(setup);
  size_t first_burst = tb.dma_memory.burst_log().size();
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = 8;
  plan.repeats = 9;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 40000);
  model::RecordModel::Rules rules;
  model::RecordModel::Counts counts = ring.check("wrap", rules);
  tb.check(ring.read_count() > 4 * setup.size, "wrap: %llu records read, fewer than four laps",
           static_cast<unsigned long long>(ring.read_count()));
  uint64_t windows = uint64_t{kChannels} * 2 * plan.pairs * plan.repeats;
  tb.check(counts.local_matched == windows, "wrap: %llu results matched, expected %llu",
           static_cast<unsigned long long>(counts.local_matched), static_cast<unsigned long long>(windows));
  count_splits(tb, setup, first_burst, "wrap");
  ring.check_registers("wrap");

  // Slow responses: the master keeps four bursts in flight
  tb.progress("four outstanding bursts behind slow responses");
  tb.dma_memory.set_stall(0.0, 0.0);
  tb.dma_memory.set_response_delay(60, 80);
  tb.dma_memory.clear_max_outstanding();
  plan.repeats = 4;
  for (unsigned s = 0; s < 4; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, 0x000f, 200);
  run_until_stopped(tb, ring, 0x000f, 60000);
  ring.drain(600, 40000);
  counts = ring.check("slow responses", rules);
  uint64_t slow_windows = 4ull * kChannels * plan.repeats;
  tb.check(counts.local_matched == slow_windows, "slow responses: %llu results matched, expected %llu",
           static_cast<unsigned long long>(counts.local_matched), static_cast<unsigned long long>(slow_windows));
  tb.progress("slow responses: at most %u bursts outstanding", tb.dma_memory.max_outstanding());
  tb.check(tb.dma_memory.max_outstanding() == 4, "slow responses: at most %u bursts outstanding, expected 4",
           tb.dma_memory.max_outstanding());
  ring.check_registers("slow responses");
}

}  // namespace krk::tests
