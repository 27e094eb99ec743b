// Record rate: sixteen channels at the shortest windows

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

#include <memory>

namespace krk::tests {

namespace {

constexpr unsigned kShortest = kWindowMin;

struct RateRun {
  uint64_t windows = 0;
  uint64_t refused = 0;
};

RateRun run_rate(Harness& tb, RingReader& ring, unsigned repeats, bool refused, LinkPeer* peer = nullptr) {
  WindowPlan plan;
  plan.length = kShortest;
  plan.step = kShortest;
  plan.pairs = 8;
  plan.repeats = repeats;
  plan.refused_window = refused;
  RateRun run;
  run.windows = uint64_t{kChannels} * repeats * (2 * plan.pairs + (refused ? 1 : 0));
  run.refused = refused ? uint64_t{kChannels} * repeats : 0;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  if (peer) peer->send(kChannelMask, repeats * plan.pairs * plan.length / 10 + 20);
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 60000);
  return run;
}

// Every record the ring lacks is counted once: on the ring, in the record
// path or in the error collector. Returns RECORD_DROP_COUNT.
uint32_t check_drops(Harness& tb, const model::RecordModel::Counts& counts, const std::string& what) {
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint64_t missing = counts.local_missing + counts.remote_missing + counts.error_missing;
  tb.progress("%s: %llu records missing, DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u", what.c_str(),
              static_cast<unsigned long long>(missing), ring_drops, path_drops, collector_drops);
  tb.check(missing == uint64_t{ring_drops} + path_drops + collector_drops,
           "%s: %llu records missing, counters hold %llu", what.c_str(), static_cast<unsigned long long>(missing),
           static_cast<unsigned long long>(uint64_t{ring_drops} + path_drops + collector_drops));
  tb.check(counts.overflow_total <= ring_drops, "%s: overflow records count %llu, DROP_COUNT %u", what.c_str(),
           static_cast<unsigned long long>(counts.overflow_total), ring_drops);
  return path_drops;
}

}  // namespace

KRK_TEST(record_rate, true) {
  tb.set_watchdog(800000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kShortest);
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, kChannelMask);

  // One beat per cycle with late responses, a peer sending sixteen remote
  // results every ten cycles: no local result may be lost
  tb.progress("highest local rate, one beat per cycle, peer at full rate");
  tb.dma_memory.set_stall(0.0, 0.0);
  tb.dma_memory.set_response_delay(8, 24);
  RingSetup setup;
  setup.size = 1024;
  setup.coalesce_count = 32;
  setup.coalesce_timer = 64;
  ring.setup(setup);
  std::unique_ptr<LinkPeer> peer(new LinkPeer(tb, ring));
  peer->set_recorded(kChannelMask);
  RateRun fast = run_rate(tb, ring, 6, false, peer.get());
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_PACKET_COUNT, static_cast<uint32_t>(peer->packets_sent()), 0xffffffff,
                 "one beat per cycle: RX_PACKET_COUNT");
  peer.reset();
  model::RecordModel::Rules rules;
  rules.errors_may_drop = true;
  model::RecordModel::Counts counts = ring.check("one beat per cycle", rules);
  tb.check(counts.local_matched == fast.windows, "one beat per cycle: %llu of %llu results reached the ring",
           static_cast<unsigned long long>(counts.local_matched), static_cast<unsigned long long>(fast.windows));
  tb.check(counts.error_expected >= fast.refused, "one beat per cycle: the model raised %llu error records, expected %llu",
           static_cast<unsigned long long>(counts.error_expected), static_cast<unsigned long long>(fast.refused));
  check_drops(tb, counts, "one beat per cycle");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0, 0xffffffff, "one beat per cycle: DROP_COUNT");
  ring.check_registers("one beat per cycle");

  // Slow memory: every record lost is counted, and an overflow record
  // reports the count
  tb.progress("highest local rate, memory at a third of a beat per cycle");
  tb.write(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0);
  tb.write(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, 0);
  tb.write(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT, 0);
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_RECORD_DROP);
  tb.dma_memory.set_stall(0.3, 0.67);
  tb.dma_memory.set_response_delay(20, 60);
  run_rate(tb, ring, 4, false);
  rules.ring_may_fill = true;
  counts = ring.check("slow memory", rules);
  uint32_t path_drops = check_drops(tb, counts, "slow memory");
  uint32_t causes = tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  tb.check((path_drops == 0) == !(causes & KRK_IRQ_RECORD_DROP),
           "slow memory: RECORD_DROP_COUNT %u with IRQ_STATUS 0x%03x", path_drops, causes);
  ring.check_registers("slow memory");
}

// Refused windows at the highest local rate: a refused window adds a third
// result and an error record per channel in one window time
KRK_TEST(record_refused, true) {
  tb.set_watchdog(400000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);
  tb.dma_memory.set_stall(0.0, 0.0);
  tb.dma_memory.set_response_delay(8, 24);
  RingSetup setup;
  setup.size = 1024;
  setup.coalesce_count = 32;
  setup.coalesce_timer = 64;
  ring.setup(setup);

  // Whatever is lost must be counted
  tb.progress("sixteen channels at the highest rate, a refused window on each once per run");
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = 8;
  plan.repeats = 4;
  plan.refused_window = true;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 40000);

  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  model::RecordModel::Counts counts = ring.check("refused windows", rules);
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint64_t missing = counts.local_missing + counts.error_missing;
  tb.progress("refused windows: %llu records missing, DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u",
              static_cast<unsigned long long>(missing), ring_drops, path_drops, collector_drops);
  tb.check(missing == uint64_t{ring_drops} + path_drops + collector_drops,
           "refused windows: %llu records missing, counters hold %llu", static_cast<unsigned long long>(missing),
           static_cast<unsigned long long>(uint64_t{ring_drops} + path_drops + collector_drops));
  tb.check(ring_drops == 0, "refused windows: DROP_COUNT %u with a ring that has space", ring_drops);
  ring.check_registers("refused windows");
}

}  // namespace krk::tests
