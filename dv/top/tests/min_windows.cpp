// Back-to-back windows of the minimum length on every channel

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

constexpr unsigned kChainWindows = 8;
constexpr unsigned kChainRuns = 4;
constexpr unsigned kPairs = 8;
constexpr unsigned kPairRuns = 3;

// One chain of windows of the minimum length, each opening in the cycle
// after the one before it closes, so the two contexts take turns
as::Program chain_program() {
  as::Program program;
  program << as::li(1, kChainRuns) << as::advance(100) << as::play(kWaveReadout, 0x4000)
          << as::advance(kWindowOffset);
  program.label("chain");
  for (unsigned k = 0; k < kChainWindows; ++k) program << as::acquire(k, kWindowMin, 0, 0) << as::advance(kWindowMin);
  program.emit(as::dbnz(1, 0), "chain");
  program << as::halt();
  return program;
}

// Absent sequencers and channels below 32 read as zero with OKAY
void check_absent_windows(Harness& tb) {
  if (kSequencers >= kFormatUnits) return;
  tb.progress("register windows of sequencer %u and channel %u are absent at %u qubits", kSequencers, kChannels,
              kQubits);
  const std::pair<uint32_t, const char*> registers[] = {
      {krk_seq_reg(kSequencers, KRK_SQ_STATUS), "STATUS of an absent sequencer"},
      {krk_readout_reg(kChannels, KRK_RO_RESULT_COUNT), "RESULT_COUNT of an absent channel"},
      {krk_nco_reg(kChannels, KRK_NCO_FREQ), "FREQ of an absent channel"},
  };
  for (const auto& [addr, what] : registers) {
    uint32_t data = 0xffffffffu;
    tb.expect_resp(tb.read_resp(addr, &data), Resp::Okay, what);
    tb.check(data == 0, "%s: 0x%08x, expected zero", what, data);
  }
}

// Runs the programs to their end, drains the ring and matches every record
void run_and_match(Harness& tb, RingReader& ring, uint64_t windows, const std::string& what) {
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 60000);
  model::RecordModel::Rules rules;
  model::RecordModel::Counts counts = ring.check(what, rules);
  tb.check(counts.local_matched == windows && counts.local_missing == 0,
           "%s: %llu of %llu results matched on the ring, %llu missing", what.c_str(),
           static_cast<unsigned long long>(counts.local_matched), static_cast<unsigned long long>(windows),
           static_cast<unsigned long long>(counts.local_missing));
  tb.check(counts.error_expected == 0, "%s: the model raised %llu error records", what.c_str(),
           static_cast<unsigned long long>(counts.error_expected));
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    check_result_count(tb, channel);
    check_last_result(tb, channel, what);
  }
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0, 0xffffffff, what + ": DROP_COUNT");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, 0, 0xffffffff, what + ": RECORD_DROP_COUNT");
  ring.check_registers(what);
  tb.progress("%s: %llu results matched", what.c_str(), static_cast<unsigned long long>(counts.local_matched));
}

}  // namespace

KRK_TEST(min_windows, true) {
  tb.set_watchdog(600000);
  tb.progress("%u channels, minimum window %u cycles", kChannels, kWindowMin);
  check_absent_windows(tb);

  // Set up the channels, and a memory that takes one beat per cycle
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

  // Run one chain per channel, its windows taking the contexts in turn
  tb.progress("one chain of back-to-back minimum windows per channel");
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, chain_program().words());
  run_and_match(tb, ring, uint64_t{kChannels} * kChainWindows * kChainRuns, "single chain");

  // Run one chain per context, each window booked behind the one before it
  // in its context, the second chain half a window behind the first
  tb.progress("two chains of back-to-back minimum windows per channel, one per context");
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = kPairs;
  plan.repeats = kPairRuns;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  run_and_match(tb, ring, uint64_t{kChannels} * 2 * kPairs * kPairRuns, "two chains");

  check_errors(tb, "minimum windows");
}

}  // namespace krk::tests
