// Path latency from the last sample to a conditional trigger

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kRoundSpacing = 200;

// Rounds with the conditional PLAY at L + 26, L + 32, at L + 29 after a
// BRANCH, then at L + 1 so that it fires late at once and shows the path
as::Program round_program(unsigned state) {
  as::Program p;
  p << as::advance(100);
  const unsigned offsets[] = {25, 31, 28, 0};
  for (unsigned round = 0; round < 4; ++round) {
    unsigned rd = round + 1;
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset, true, 0)
      << as::advance(kWindowOffset + kWindowLength) << as::wait(0, rd, 3, 60);
    if (round == 2) {
      std::string target = "mark" + std::to_string(round);
      p.emit(as::branch_mask(true, rd, 3, state, 0), target);
      p << as::halt();
      p.label(target) << as::play(kWaveMark, 0x100 + round, 0, offsets[round]);
    } else {
      p << as::play_if(rd, state, kWaveMark, 0x100 + round, offsets[round]);
    }
    p << as::advance(kRoundSpacing);
  }
  p << as::halt();
  return p;
}

// Runs the rounds on the sequencers of mask and checks every mark trigger
void run(Harness& tb, uint32_t mask, const std::string& what) {
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((mask >> s) & 1)) continue;
    unsigned state = (tb.rng()() >> 3) & 1;
    tb.qubits.set_state(s, state);
    as::Program program = round_program(state);
    tb.load_program(s, program.words());
    tb.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    set_late_fire(tb, s, true);
  }
  size_t first_trigger = tb.wavegen.triggers().size();
  uint64_t start_ts = start(tb, mask);
  wait_stopped(tb, mask, 8000);
  settle(tb, 100);

  // Last sample of each round, then the mark it must fire
  const unsigned after_last[] = {26, 32, 29};
  unsigned worst = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((mask >> s) & 1)) continue;
    std::vector<Trigger> marks;
    for (size_t n = first_trigger; n < tb.wavegen.triggers().size(); ++n) {
      const Trigger& trigger = tb.wavegen.triggers()[n];
      if (trigger.port == s && trigger.wave == kWaveMark) marks.push_back(trigger);
    }
    if (marks.size() != 4) {
      tb.fail("%s: sequencer %u fired %zu conditional triggers, expected 4", what.c_str(), s, marks.size());
      continue;
    }
    for (unsigned round = 0; round < 4; ++round) {
      uint64_t window = start_ts + 100 + kWindowOffset +
                        round * (kWindowOffset + kWindowLength + kRoundSpacing);
      uint64_t last_sample = tb.cycle_of_ts(window + kWindowLength - 1);
      const Trigger& mark = marks[round];
      if (round < 3) {
        uint64_t expected = last_sample + after_last[round];
        tb.check(mark.cycle == expected && !mark.late, "%s: sequencer %u trigger at L + %lld%s, expected L + %u on time",
                 what.c_str(), s, static_cast<long long>(mark.cycle - last_sample), mark.late ? " late" : "",
                 after_last[round]);
      } else {
        unsigned latency = static_cast<unsigned>(mark.cycle - last_sample);
        worst = std::max(worst, latency);
        tb.check(mark.late, "%s: sequencer %u trigger due at L + 1 was not flagged late", what.c_str(), s);
      }
    }
  }
  tb.progress("%s: path latency from the last sample to a late-fired conditional trigger is %u cycles, "
              "margin %d cycles against 32",
              what.c_str(), worst, 32 - static_cast<int>(worst));

  for (unsigned s = 0; s < kSequencers; ++s) {
    if ((mask >> s) & 1) check_sequencer(tb, s, what);
  }
}

}  // namespace

KRK_TEST(latency, true) {
  tb.set_watchdog(120000);
  for (unsigned channel = 0; channel < kChannels; ++channel) setup_readout(tb, channel, 120.0);
  align(tb);

  run(tb, 0x0001, "one channel");
  run(tb, kSequencerMask, "every channel");

  for (unsigned channel = 0; channel < kChannels; ++channel) {
    check_last_result(tb, channel, "latency");
    check_result_count(tb, channel);
  }
}

}  // namespace krk::tests
