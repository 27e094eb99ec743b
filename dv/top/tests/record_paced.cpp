// Refused and retired results at the peak local rate

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

#include <memory>

namespace krk::tests {

namespace {

constexpr unsigned kShortest = kWindowMin;
constexpr unsigned kBurst = 4;
constexpr uint64_t kJumpBack = 1000000;
// Channels whose newest acquire the backward load retires
constexpr uint32_t kRetiring = 0x0421;

// Every local and remote record on the ring and nothing dropped at the
// ring. The error records of the refused acquires meet the window results,
// which go first, so they may be dropped in the record path or the
// collector, and the counters must hold exactly those.
void check_ring(Harness& tb, RingReader& ring, const std::string& what, uint64_t windows) {
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  tb.progress("%s: RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u", what.c_str(), path_drops, collector_drops);
  model::RecordModel::Rules rules;
  rules.errors_may_drop = collector_drops + path_drops != 0;
  rules.remote_may_drop = false;
  rules.timestamp_late_slack = 2000;
  model::RecordModel::Counts counts = ring.check(what, rules);
  tb.check(counts.local_expected == windows, "%s: the model made %llu results for %llu acquires", what.c_str(),
           static_cast<unsigned long long>(counts.local_expected), static_cast<unsigned long long>(windows));
  tb.check(counts.local_matched == windows, "%s: %llu of %llu results reached the ring", what.c_str(),
           static_cast<unsigned long long>(counts.local_matched), static_cast<unsigned long long>(windows));
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0, 0xffffffff, what + ": DROP_COUNT");
  uint64_t missing = counts.local_missing + counts.remote_missing + counts.error_missing;
  tb.check(missing == uint64_t{path_drops} + collector_drops,
           "%s: %llu records missing, RECORD_DROP_COUNT %u and ERROR_DROP_COUNT %u", what.c_str(),
           static_cast<unsigned long long>(missing), path_drops, collector_drops);
  ring.check_registers(what);

  // Clear the counters for the next step
  tb.write(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, 0);
  tb.write(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT, 0);
}

}  // namespace

KRK_TEST(record_paced, true) {
  tb.set_watchdog(900000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kShortest);
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, 0x00ff);

  // A slave that stalls at random and still keeps up, and a peer sending
  // eight remote results every 305 cycles. A burst keeps local results
  // staged for about 200 cycles, and a remote result that waits behind them
  // must not meet the next one of its channel.
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.dma_memory.set_response_delay(4, 24);
  RingSetup setup;
  setup.size = 1024;
  setup.coalesce_count = 32;
  setup.coalesce_timer = 64;
  ring.setup(setup);
  std::unique_ptr<LinkPeer> peer(new LinkPeer(tb, ring));
  peer->set_recorded(0x00ff);
  peer->set_gap(300);

  // Both contexts busy on every channel, and four refused acquires behind
  // one window per run on every channel at once
  WindowPlan plan;
  plan.length = kShortest;
  plan.step = kShortest;
  plan.pairs = 16;
  plan.repeats = 3;
  plan.refused_burst = kBurst;
  uint64_t windows = uint64_t{kChannels} * plan.repeats * (2 * plan.pairs + kBurst);
  tb.progress("sixteen channels at the peak rate, bursts of %u refused acquires, %llu results", kBurst,
              static_cast<unsigned long long>(windows));
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  peer->send(0x00ff, plan.repeats * plan.pairs * plan.length / 305 + 2);
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 60000);
  peer.reset();
  check_ring(tb, ring, "refused bursts", windows);

  // Three windows on a few channels, the third taken and not yet open when
  // a backward load retires it
  tb.progress("backward load with acquires held on channels 0x%04x", kRetiring);
  unsigned retiring = static_cast<unsigned>(__builtin_popcount(kRetiring));
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((kRetiring >> s) & 1)) continue;
    as::Program p;
    p << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kShortest, 0, kWindowOffset)
      << as::acquire(2, kShortest, 0, kWindowOffset + 24) << as::acquire(3, kShortest, 0, kWindowOffset + 48)
      << as::halt();
    tb.load_program(s, p.words());
  }
  uint64_t start_ts = start(tb, kRetiring, 300);
  uint64_t third = start_ts + 100 + kWindowOffset + 48;
  sync_load_at(tb, third - 4 - kJumpBack, third - 4);
  run_until_stopped(tb, ring, kRetiring, 20000);
  ring.drain(600, 20000);
  check_ring(tb, ring, "retired by the load", 3ull * retiring);
  for (unsigned channel = 0; channel < kChannels; ++channel) check_result_count(tb, channel);
}

}  // namespace krk::tests
