// Converter impairments through ingress to the result flags

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 5;
constexpr unsigned kRoundSpacing = 400;
constexpr unsigned kFrozenRun = 20;

}  // namespace

KRK_TEST(ingress, true) {
  tb.set_watchdog(80000);
  setup_readout(tb, 0);
  setup_readout(tb, 1);
  tb.converter.set_offset(0, 37.0);
  tb.write(krk_ingress_reg(0, KRK_IN_FROZEN_RUN), kFrozenRun);
  tb.write(krk_ingress_reg(0, KRK_IN_DC_CTRL), KRK_IN_DC_CTRL_RUN | (10u << KRK_IN_DC_CTRL_SHIFT_LSB));
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE, KRK_IRQ_INGRESS);
  align(tb);

  // Let the model's and the design's DC estimates forget the few cycles by
  // which the start of the estimator differs between them
  tb.tick(4000);

  // Rounds on channels 0 and 1; each WAIT word lands in r(round + 1)
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset, true, 0)
      << as::advance(kWindowOffset + kWindowLength) << as::wait(0, round + 1, 3, 60)
      << as::advance(kRoundSpacing - kWindowOffset - kWindowLength);
  }
  p << as::halt();
  tb.load_program(0, p.words());
  tb.load_program(1, p.words());
  tb.qubits.set_state(0, 1);
  tb.qubits.set_state(1, 0);
  uint64_t start_ts = start(tb, 0x3);

  // Impairments on feedline 0, inside the windows of rounds 1 to 4
  auto window_cycle = [&](unsigned round, unsigned offset) {
    return tb.cycle_of_ts(start_ts + 100 + round * kRoundSpacing + kWindowOffset + offset);
  };
  tb.converter.add_valid_gap(0, window_cycle(1, 50), 3);
  tb.converter.add_overrange(0, 0x04, window_cycle(2, 50), 5);
  tb.converter.add_saturation(0, window_cycle(3, 50), 4);
  tb.converter.add_frozen(0, 4, 123, window_cycle(4, 20), kFrozenRun + 10);

  tb.run_until_ts(start_ts + 100 + 4 * kRoundSpacing + kWindowOffset + 20 + kFrozenRun + 5);
  tb.expect_read(krk_ingress_reg(0, KRK_IN_FROZEN_LANES), 0x10, 0x3f, "FROZEN_LANES while lane 4 is frozen");
  wait_stopped(tb, 0x3, 6000);
  settle(tb, 100);

  // Flags in every round, independent of the model
  const uint32_t flags[kRounds] = {0, FLAG_INVALID, FLAG_TAINT, FLAG_TAINT, FLAG_TAINT};
  for (unsigned round = 0; round < kRounds; ++round) {
    uint32_t word = read_reg(tb, 0, round + 1);
    tb.check((word >> 2) == flags[round] && (word & 3) == 1, "round %u: channel 0 word 0x%x, expected state 1 with flags %s",
             round, word, flags_str(flags[round]).c_str());
    uint32_t clean = read_reg(tb, 1, round + 1);
    tb.check(clean == 0, "round %u: channel 1 word 0x%x, expected state 0 with no flags", round, clean);
  }

  // Counters
  const std::pair<uint32_t, const char*> counters[] = {{KRK_IN_OVERRANGE_COUNT, "OVERRANGE_COUNT"},
                                                       {KRK_IN_FULLSCALE_COUNT, "FULLSCALE_COUNT"},
                                                       {KRK_IN_FROZEN_COUNT, "FROZEN_COUNT"},
                                                       {KRK_IN_INVALID_COUNT, "INVALID_COUNT"}};
  const uint32_t expected[] = {5, 24, 1, 3};
  for (unsigned n = 0; n < 4; ++n) {
    uint32_t value = tb.read(krk_ingress_reg(0, counters[n].first));
    tb.check(value == expected[n], "feedline 0 %s is %u, expected %u", counters[n].second, value, expected[n]);
    tb.check(value == tb.model.ingress_counter(0, counters[n].first), "feedline 0 %s is %u, model %u",
             counters[n].second, value, tb.model.ingress_counter(0, counters[n].first));
    tb.expect_read(krk_ingress_reg(1, counters[n].first), 0, 0xffffffff, std::string("feedline 1 ") + counters[n].second);
  }

  // A counter write clears it
  tb.write(krk_ingress_reg(0, KRK_IN_OVERRANGE_COUNT), 0x1234);
  tb.expect_read(krk_ingress_reg(0, KRK_IN_OVERRANGE_COUNT), 0, 0xffffffff, "OVERRANGE_COUNT after a write");

  ErrorRecord record = tb.read_last_error();
  tb.check(record.source == SOURCE_INGRESS && record.cause == CAUSE_FROZEN && record.detail == ((4u << 12) | 123),
           "frozen lane: LAST_ERROR %s", record.str().c_str());
  for (unsigned s = 0; s < 2; ++s) check_sequencer(tb, s, "ingress");
  for (unsigned c = 0; c < 2; ++c) {
    check_last_result(tb, c, "ingress");
    check_result_count(tb, c);
  }
  check_errors(tb, "ingress");
  check_irq(tb);
}

// Counter clears against the increments of the samples next to h + 2
KRK_TEST(ingress_clear_cycle, true) {
  constexpr unsigned kFeedline = 1;
  constexpr uint64_t kBurst = 24;
  constexpr uint64_t kClearMeets = 2;
  tb.set_watchdog(20000);
  tb.axil.set_stall(0.0);
  uint32_t counter = krk_ingress_reg(kFeedline, KRK_IN_OVERRANGE_COUNT);
  uint64_t latency = write_latency(tb, counter, 0);

  // Clear in mid-burst and on the first overranged sample. A clear
  // performed in h + 3 wipes the increment of the sample of port cycle h + 2,
  // which the ingress counts in h + 3, and keeps those after it.
  const struct {
    const char* name;
    uint64_t lost;
    uint32_t expected;
  } cases[] = {{"clear in the middle of a burst", 11, 12}, {"clear on the first overranged sample", 0, kBurst - 1}};
  for (const auto& c : cases) {
    uint64_t burst = tb.cycle() + 200;
    tb.converter.add_overrange(kFeedline, 0x01, burst, kBurst);
    uint64_t h = burst + c.lost - kClearMeets;
    tb.tick(h - latency - tb.cycle());
    tb.write(counter, 0x1234);
    tb.check(tb.last_write_accept() == h, "%s: write accepted in cycle %llu, planned for %llu", c.name,
             static_cast<unsigned long long>(tb.last_write_accept()), static_cast<unsigned long long>(h));
    tb.tick(kBurst + 20);
    uint32_t value = tb.read(counter);
    uint32_t model = tb.model.ingress_counter(kFeedline, KRK_IN_OVERRANGE_COUNT);
    tb.check(value == c.expected && value == model, "%s: OVERRANGE_COUNT %u, model %u, expected %u", c.name, value,
             model, c.expected);
    tb.progress("%s: overrange in cycles %llu to %llu, clear accepted in %llu, count %u", c.name,
                static_cast<unsigned long long>(burst), static_cast<unsigned long long>(burst + kBurst - 1),
                static_cast<unsigned long long>(h), value);
    tb.write(counter, 0);
  }
  check_errors(tb, "ingress_clear_cycle");
}

}  // namespace krk::tests
