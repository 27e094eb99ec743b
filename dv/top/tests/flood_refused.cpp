// One channel flooding refused acquires

#include <map>
#include <memory>

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kFlooding = kChannels - 7;
constexpr unsigned kPairs = 8;
constexpr unsigned kRepeats = 3;
constexpr unsigned kBlock = 16;
constexpr unsigned kFloodSerial = 15;

// Cycles that the windows of the other channels take, from the start
constexpr unsigned kWindowSpan = 100 + kWindowOffset + kRepeats * kPairs * kWindowMin;

constexpr unsigned kFloodAcquires = (kWindowSpan / kBlock + 4) * kBlock;

// Blocks of acquires one window short of the minimum, one deadline per
// cycle. A block issues in 20 cycles and covers 16 deadlines, so the program
// soon falls behind the timeline and the rest of the flood is pushed late.
as::Program flood_program() {
  as::Program p;
  p << as::li(1, kFloodAcquires / kBlock) << as::advance(100);
  p.label("block");
  for (unsigned k = 0; k < kBlock; ++k) p << as::acquire(kFloodSerial, kWindowMin - 1, 0, k);
  p << as::advance(kBlock);
  p.emit(as::dbnz(1, 0), "block");
  p << as::halt();
  return p;
}

// Serials of each channel's local results, in order
using SerialLists = std::map<unsigned, std::vector<unsigned>>;

bool is_subsequence(const std::vector<unsigned>& part, const std::vector<unsigned>& whole) {
  size_t n = 0;
  for (unsigned serial : whole) {
    if (n < part.size() && part[n] == serial) ++n;
  }
  return n == part.size();
}

}  // namespace

KRK_TEST(flood_refused, true) {
  tb.set_watchdog(900000);
  tb.progress("%u channels, channel %u floods acquires of %u cycles, the others run windows of %u cycles", kChannels,
              kFlooding, kWindowMin - 1, kWindowMin);

  // Set up the channels and a free ring behind a slave of one beat per cycle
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

  // Collect the local results that reach the ring
  auto seen = std::make_shared<SerialLists>();
  ring.on_record([seen](const std::array<uint32_t, 4>& words) {
    if (((words[3] >> 28) & 7) != RECORD_RESULT) return;
    ResultRecord record = decode_result(words.data());
    (*seen)[record.channel].push_back(record.serial);
  });
  tb.model.take_results();

  // Windows on both contexts of every other channel at the highest rate
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = kPairs;
  plan.repeats = kRepeats;
  for (unsigned s = 0; s < kSequencers; ++s) {
    tb.load_program(s, s == kFlooding ? flood_program().words() : window_program(tb, plan).words());
  }
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 80000);
  ring.drain(600, 60000);

  // Match the ring, allowing only counted error losses
  model::RecordModel::Rules rules;
  rules.errors_may_drop = true;
  rules.timestamp_late_slack = 2000;
  model::RecordModel::Counts counts = ring.check("flood", rules);
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.progress("flood: DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u, %llu overflow records", ring_drops,
              path_drops, collector_drops, static_cast<unsigned long long>(counts.overflow_records));
  tb.check(ring_drops == 0, "flood: DROP_COUNT %u with a ring that has space", ring_drops);
  ring.check_losses_counted(counts, ring_drops, path_drops, collector_drops);
  uint32_t causes = tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  tb.check((path_drops + collector_drops == 0) == !(causes & KRK_IRQ_RECORD_DROP),
           "flood: RECORD_DROP_COUNT %u and ERROR_DROP_COUNT %u with IRQ_STATUS 0x%03x", path_drops, collector_drops,
           causes);

  // Counts of the flooding channel first, ahead of the ring checks
  tb.progress("flooding channel %u: RESULT_COUNT %u and REFUSED_COUNT %u, model %u and %u", kFlooding,
              tb.read(krk_readout_reg(kFlooding, KRK_RO_RESULT_COUNT)),
              tb.read(krk_readout_reg(kFlooding, KRK_RO_REFUSED_COUNT)), tb.model.result_count(kFlooding),
              tb.model.refused_count(kFlooding));
  check_result_count(tb, kFlooding);

  // Every result of the other channels on the ring, in window order
  SerialLists expected;
  for (const model::Result& result : tb.model.take_results()) expected[result.channel].push_back(result.serial);
  uint64_t other_results = 0;
  uint64_t flood_missing = 0;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    const std::vector<unsigned>& want = expected[channel];
    const std::vector<unsigned>& got = (*seen)[channel];
    if (channel == kFlooding) {
      flood_missing = want.size() - std::min(want.size(), got.size());
      tb.check(got.size() <= want.size() && is_subsequence(got, want),
               "flooding channel %u: %zu results on the ring out of window order among %zu made", channel, got.size(),
               want.size());
      tb.progress("flooding channel %u: %zu results made, %zu on the ring", channel, want.size(), got.size());
      continue;
    }
    other_results += got.size();
    tb.check(got == want, "channel %u: %zu results on the ring, %zu made, or out of window order", channel, got.size(),
             want.size());
    tb.check(want.size() == 2 * kPairs * kRepeats, "channel %u: the model made %zu results for %u windows", channel,
             want.size(), 2 * kPairs * kRepeats);
  }
  tb.check(counts.local_missing == flood_missing, "flood: %llu local results missing, %llu of them of channel %u",
           static_cast<unsigned long long>(counts.local_missing), static_cast<unsigned long long>(flood_missing),
           kFlooding);
  tb.progress("flood: %llu results of the other channels all on the ring in window order",
              static_cast<unsigned long long>(other_results));

  // Check that every acquire of the flood was refused or late, and that the
  // store filled and was then paced
  uint32_t refused = tb.read(krk_readout_reg(kFlooding, KRK_RO_REFUSED_COUNT));
  uint32_t late = tb.read(krk_seq_reg(kFlooding, KRK_SQ_AQ_LATE_COUNT));
  tb.progress("flooding channel %u: REFUSED_COUNT %u, AQ_LATE_COUNT %u of %u acquires", kFlooding, refused, late,
              kFloodAcquires);
  tb.check(refused + late == kFloodAcquires, "flooding channel %u: %u refused and %u late of %u acquires", kFlooding,
           refused, late, kFloodAcquires);
  tb.check(refused > model::kAcqOrderDepth + 1, "flooding channel %u: only %u acquires refused", kFlooding, refused);
  tb.check(tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS) == 0, "flood: a sequencer halted");
  for (unsigned channel = 0; channel < kChannels; ++channel) check_result_count(tb, channel);
  for (unsigned s : {0u, kFlooding, kSequencers - 1}) check_sequencer(tb, s, "flood");
  ring.check_registers("flood");
  check_errors(tb, "flood");
}

}  // namespace krk::tests
