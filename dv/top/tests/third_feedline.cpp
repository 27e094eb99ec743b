// The highest feedline: ingress, NCO select and raw capture

#include <memory>

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kFeedline = kFeedlines - 1;
constexpr unsigned kChannel = kChannels - 1;
constexpr unsigned kFrozenRun = 20;
constexpr double kOffset = 37.0;
constexpr int32_t kWrittenDc = -(11 << 15);
constexpr unsigned kEntries = KRK_CAP_ENTRIES;
constexpr unsigned kStride = 3;
constexpr unsigned kSourceThree = 3;

static_assert(kChannel % kFeedlines == kFeedline, "the tone of the channel must be on the highest feedline");

// What a write of 3 to the NCO select leaves, and what a raw capture of
// source 3 reads: with two feedlines only bit 0 counts, with three the
// select keeps its value and the capture reads zeros
constexpr unsigned kSelectAfterThree = kFeedlines > 2 ? kFeedline : (kSourceThree & 1);
constexpr bool kSourceThreeZero = kFeedlines > 2;

int32_t dc_value(Harness& tb, unsigned feedline) {
  return static_cast<int32_t>(tb.read(krk_ingress_reg(feedline, KRK_IN_DC_VALUE)));
}

// One readout of the channel, its wait word in r1
as::Program readout_program() {
  as::Program p;
  p << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset, true, 0)
    << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 3, 60) << as::halt();
  return p;
}

uint32_t run_readout(Harness& tb, unsigned state, const std::string& what) {
  tb.qubits.set_state(kChannel, state);
  tb.load_program(kChannel, readout_program().words());
  start(tb, 1u << kChannel);
  wait_stopped(tb, 1u << kChannel, 4000);
  settle(tb, 100);
  uint32_t word = read_reg(tb, kChannel, 1);
  tb.progress("%s: wait word 0x%x", what.c_str(), word);
  check_sequencer(tb, kChannel, what);
  check_last_result(tb, kChannel, what);
  return word;
}

using Entry = std::array<uint32_t, 3>;

// Raw entry of one converter cycle, zero when the cycle is invalid
Entry raw_entry(const AdcCycle& adc) {
  Entry entry{};
  if (!adc.valid) return entry;
  unsigned __int128 bits = 0;
  for (unsigned k = 0; k < kLanes; ++k) {
    bits |= static_cast<unsigned __int128>(static_cast<uint16_t>(adc.sample[k]) & 0xfff) << (12 * k);
    bits |= static_cast<unsigned __int128>((adc.overrange >> k) & 1) << (72 + k);
  }
  for (unsigned w = 0; w < 3; ++w) entry[w] = static_cast<uint32_t>(bits >> (32 * w));
  return entry;
}

// Starts a raw capture of a source, waits for done and returns the port
// cycle of entry 0
uint64_t capture(Harness& tb, unsigned source, const std::string& what) {
  uint32_t control = source << KRK_CAP_CTRL_SELECT_LSB;
  tb.write(KRK_WIN_CAPTURE + KRK_CAP_CTRL, control);
  tb.write(KRK_WIN_CAPTURE + KRK_CAP_CTRL, control | KRK_CAP_CTRL_START);
  tb.wait_until([&] { return (tb.read(KRK_WIN_CAPTURE + KRK_CAP_STATUS) & KRK_CAP_STATUS_DONE) != 0; }, 8000,
                what + ": capture done");
  uint64_t start_ts = tb.read(KRK_WIN_CAPTURE + KRK_CAP_START_TIME_LO);
  start_ts |= uint64_t{tb.read(KRK_WIN_CAPTURE + KRK_CAP_START_TIME_HI)} << 32;
  tb.expect_read(KRK_WIN_CAPTURE + KRK_CAP_COUNT, kEntries, KRK_CAP_COUNT_MASK, what + ": COUNT");
  return tb.cycle_of_ts(start_ts);
}

// Every stride-th entry against the converter's record of a feedline, or
// against zero
void check_capture(Harness& tb, uint64_t start_cycle, std::optional<unsigned> feedline, const std::string& what) {
  const auto& history = tb.converter.history();
  uint64_t first = tb.converter.history_first_cycle();
  unsigned wrong = 0;
  unsigned checked = 0;
  unsigned nonzero = 0;
  for (unsigned n = 0; n < kEntries; n += kStride) {
    uint64_t cycle = start_cycle + n;
    if (cycle < first || cycle - first >= history.size()) {
      tb.fail("%s: port cycle %llu of entry %u was not recorded", what.c_str(), static_cast<unsigned long long>(cycle),
              n);
      return;
    }
    Entry expected = feedline ? raw_entry(history[cycle - first][*feedline]) : Entry{};
    Entry got{};
    for (unsigned w = 0; w < 3; ++w) got[w] = tb.read(KRK_CAPTURE_ADDR(n, w));
    uint32_t top = tb.read(KRK_CAPTURE_ADDR(n, 3));
    nonzero += (got[0] | got[1] | got[2]) != 0;
    ++checked;
    if ((got != expected || top != 0) && ++wrong <= 6) {
      tb.fail("%s: entry %u (port cycle %llu) reads %08x_%08x_%08x_%08x, expected %08x_%08x_%08x", what.c_str(), n,
              static_cast<unsigned long long>(cycle), top, got[2], got[1], got[0], expected[2], expected[1],
              expected[0]);
    }
  }
  tb.check(wrong == 0, "%s: %u of %u entries differ", what.c_str(), wrong, checked);
  tb.progress("%s: %u entries checked, %u non-zero, %u differ", what.c_str(), checked, nonzero, wrong);
}

}  // namespace

KRK_TEST(third_feedline, true) {
  tb.set_watchdog(600000);
  tb.progress("feedline %u of %u, channel %u", kFeedline, kFeedlines, kChannel);

  // A written DC estimate reads back sign-extended
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_DC_VALUE), static_cast<uint32_t>(kWrittenDc) & KRK_IN_DC_VALUE_MASK);
  int32_t written = dc_value(tb, kFeedline);
  tb.check(written == kWrittenDc, "feedline %u: DC_VALUE reads 0x%08x after a write of %d", kFeedline,
           static_cast<uint32_t>(written), kWrittenDc);

  // The channel's tone, an offset and the estimate on the highest feedline
  setup_readout(tb, kChannel);
  tb.write(krk_nco_reg(kChannel, KRK_NCO_CTRL), kFeedline);
  tb.expect_read(krk_nco_reg(kChannel, KRK_NCO_CTRL), kFeedline, 0xffffffff, "NCO CTRL");
  tb.converter.set_offset(kFeedline, kOffset);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), kFrozenRun);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_DC_CTRL), KRK_IN_DC_CTRL_RUN | (10u << KRK_IN_DC_CTRL_SHIFT_LSB));
  align(tb);
  tb.tick(4000);

  // The estimate settles on the offset, and the other feedlines keep zero
  int32_t dc = dc_value(tb, kFeedline);
  double codes = dc / 65536.0;
  tb.progress("feedline %u: DC estimate %.3f codes for an offset of %.1f", kFeedline, codes, kOffset);
  tb.check(codes > kOffset - 1.0 && codes < kOffset + 1.0, "feedline %u: DC estimate %.3f codes, expected %.1f +- 1",
           kFeedline, codes, kOffset);
  for (unsigned f = 0; f < kFeedline; ++f) {
    tb.check(dc_value(tb, f) == 0, "feedline %u: DC_VALUE 0x%08x, expected zero", f,
             static_cast<uint32_t>(dc_value(tb, f)));
  }

  // Impairments on the highest feedline, between readouts
  uint64_t base = tb.cycle() + 100;
  tb.converter.add_valid_gap(kFeedline, base, 3);
  tb.converter.add_overrange(kFeedline, 0x04, base + 100, 5);
  tb.converter.add_saturation(kFeedline, base + 200, 4);
  tb.converter.add_frozen(kFeedline, 4, 123, base + 300, kFrozenRun + 10);
  while (tb.cycle() < base + 300 + kFrozenRun + 4) tb.tick();
  tb.expect_read(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_LANES), 0x10, KRK_IN_FROZEN_LANES_MASK,
                 "FROZEN_LANES while lane 4 is frozen");
  tb.tick(200);
  const std::pair<uint32_t, const char*> counters[] = {{KRK_IN_OVERRANGE_COUNT, "OVERRANGE_COUNT"},
                                                       {KRK_IN_FULLSCALE_COUNT, "FULLSCALE_COUNT"},
                                                       {KRK_IN_FROZEN_COUNT, "FROZEN_COUNT"},
                                                       {KRK_IN_INVALID_COUNT, "INVALID_COUNT"}};
  const uint32_t expected[] = {5, 24, 1, 3};
  for (unsigned n = 0; n < 4; ++n) {
    uint32_t value = tb.read(krk_ingress_reg(kFeedline, counters[n].first));
    uint32_t model = tb.model.ingress_counter(kFeedline, counters[n].first);
    tb.check(value == expected[n] && value == model, "feedline %u %s is %u, expected %u, model %u", kFeedline,
             counters[n].second, value, expected[n], model);
    for (unsigned f = 0; f < kFeedline; ++f) {
      tb.expect_read(krk_ingress_reg(f, counters[n].first), 0, 0xffffffff,
                     "feedline " + std::to_string(f) + " " + counters[n].second);
    }
  }
  ErrorRecord record = tb.read_last_error();
  tb.check(record.source == SOURCE_INGRESS + kFeedline && record.cause == CAUSE_FROZEN &&
               record.detail == ((4u << 12) | 123),
           "frozen lane: LAST_ERROR %s, expected source 0x%03x", record.str().c_str(), SOURCE_INGRESS + kFeedline);
  tb.progress("feedline %u: counters 5, 24, 1 and 3, frozen-lane record %s", kFeedline, record.str().c_str());

  // The channel integrates its tone on the selected feedline
  uint32_t word = run_readout(tb, 1, "select " + std::to_string(kFeedline));
  tb.check(word == 1, "select %u: wait word 0x%x, expected state 1 with no flags", kFeedline, word);

  // A write of 3 leaves the select on the highest feedline
  tb.write(krk_nco_reg(kChannel, KRK_NCO_CTRL), 3);
  tb.expect_read(krk_nco_reg(kChannel, KRK_NCO_CTRL), kSelectAfterThree, 0xffffffff, "NCO CTRL after a write of 3");
  word = run_readout(tb, 2, "after a write of 3");
  tb.check(word == 2, "after a write of 3: wait word 0x%x, expected state 2 with no flags", word);

  // Feedline 0 carries no tone of the channel, so its point is an erasure
  tb.write(krk_nco_reg(kChannel, KRK_NCO_CTRL), 0);
  word = run_readout(tb, 1, "select 0");
  tb.check((word >> 2) & FLAG_ERASURE, "select 0: wait word 0x%x, expected an erasure", word);
  tb.write(krk_nco_reg(kChannel, KRK_NCO_CTRL), kFeedline);
  check_result_count(tb, kChannel);

  // Raw captures from a random source with invalid and overranged cycles
  auto rng = std::make_shared<std::mt19937_64>(tb.rng()());
  tb.converter.set_source([rng](uint64_t, unsigned, AdcCycle& adc) {
    for (auto& sample : adc.sample) sample = static_cast<int16_t>(static_cast<int>((*rng)() % 4096) - 2048);
    adc.overrange = 0;
    for (unsigned k = 0; k < kLanes; ++k) adc.overrange |= ((*rng)() % 24 == 0) << k;
    adc.valid = (*rng)() % 97 != 0;
  });
  tb.converter.set_recording(true);
  tb.tick(50);
  uint64_t start_cycle = capture(tb, kFeedline, "raw feedline " + std::to_string(kFeedline));
  check_capture(tb, start_cycle, kFeedline, "raw feedline " + std::to_string(kFeedline));
  start_cycle = capture(tb, kSourceThree, "raw source 3");
  check_capture(tb, start_cycle, kSourceThreeZero ? std::nullopt : std::optional<unsigned>(kSourceThree & 1),
                "raw source 3");
  check_errors(tb, "third feedline");
}

}  // namespace krk::tests
