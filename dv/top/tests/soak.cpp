// Robustness soak on the full chip

#include <algorithm>
#include <map>

#include "common.h"

namespace krk::tests {
namespace {

constexpr uint32_t kSyncPeriod = 1500;
constexpr unsigned kSyncWidth = 4;
constexpr int kMaxSyncOffset = 24;
constexpr uint32_t kRoundCycles = 376;
constexpr unsigned kFlipOffset = 100;

// Eight channels share a feedline and read out together, so each tone stays
// at an eighth of full scale to keep the sum off the rails
constexpr double kAmplitude = 200.0;
constexpr uint32_t kNoTrap = 0xffffffffu;
constexpr uint32_t kFlagBits = 0x3ffu << 2;

struct SoakConfig {
  unsigned rounds = 100;
  unsigned broken = 3;  // sequencers given a broken instruction
  FeedlineFaultRates feedline;
  double glitch_rate = 5e-4;  // stray short sync pulses per cycle
};

// Registers of the measure-and-branch loop
enum : unsigned {
  kWord = 1,
  kFlagsSeen = 2,
  kFlagged = 3,
  kClean = 4,
  kFlips = 5,
  kRoundsLeft = 6,
  kTrapRound = 7,
  kRound = 8,
  kTemp = 9,
  kTimeouts = 10,
};

// Measure, count the word as flagged or clean, and flip the qubit only on
// a clean state 1. The trap holds an instruction that is never reached
// unless kTrapRound names a round.
as::Program loop_program(unsigned sequencer, unsigned rounds) {
  as::Program p;
  p << as::li(kRoundsLeft, rounds) << as::li(kRound, 0) << as::li(kFlagsSeen, 0) << as::li(kFlagged, 0)
    << as::li(kClean, 0) << as::li(kFlips, 0) << as::li(kTimeouts, 0);
  p.label("loop") << as::advance(200) << as::play(kWaveReadout, 0x4000)
                  << as::acquire(sequencer & 15, kWindowLength, 0, kWindowOffset, true, 0);
  p.emit(as::branch(as::EQ, kRound, kTrapRound, 0), "trap");
  p << as::advance(kWindowOffset + kWindowLength) << as::wait(0, kWord, 3, 80) << as::alui(as::ADD, kRound, kRound, 1);

  // Count timeouts from the word itself
  p << as::alui(as::AND, kTemp, kWord, FLAG_TIMEOUT << 2) << as::alui(as::SHR, kTemp, kTemp, 10)
    << as::alu(as::ADD, kTimeouts, kTimeouts, kTemp);
  p.emit(as::branch(as::MASK_NE, kWord, 0, 0, kFlagBits, 0), "flagged");
  p << as::alui(as::ADD, kClean, kClean, 1);
  p.emit(as::branch_mask(false, kWord, 3, 1, 0), "next");
  p << as::alui(as::ADD, kFlips, kFlips, 1) << as::play(kWaveX, 0x7fff, 0, kFlipOffset);
  p.emit(as::jump(0), "next");
  p.label("flagged") << as::alu(as::OR, kFlagsSeen, kFlagsSeen, kWord) << as::alui(as::ADD, kFlagged, kFlagged, 1);
  p.label("next");
  p.emit(as::dbnz(kRoundsLeft, 0), "loop");
  p << as::halt();
  p.label("trap") << as::nop();
  return p;
}

// Error records collected and dropped at one periodic read, and the
// model's count before and after it
struct ErrorSample {
  uint64_t cycle;
  uint64_t before;
  uint64_t count;
};

// Error records collected and dropped so far, against the model's count
// before and after the reads; a record takes a few cycles to be collected
void check_error_count(Harness& tb, std::vector<ErrorSample>& samples) {
  constexpr uint64_t kInFlight = 16;
  uint64_t cycle = tb.cycle();
  uint64_t before = tb.model.error_count();
  uint64_t count = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT);
  count += tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint64_t after = tb.model.error_count();
  samples.push_back(ErrorSample{cycle, before, count});
  tb.check(count + kInFlight >= before && count <= after, "%llu error records collected or dropped, expected %llu to %llu",
           static_cast<unsigned long long>(count), static_cast<unsigned long long>(before),
           static_cast<unsigned long long>(after));
}

// List the expected records by cause, and those raised between the last
// periodic read that had collected every record and the read after it,
// where the design fell behind for good
void report_error_shortfall(Harness& tb, const std::vector<ErrorSample>& samples) {
  uint64_t count = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT);
  count += tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  std::vector<model::ExpectedError> expected = tb.model.take_errors();
  if (count == tb.model.error_count()) return;

  std::map<unsigned, unsigned> by_cause;
  for (const model::ExpectedError& record : expected) ++by_cause[record.cause];
  for (const auto& [cause, total] : by_cause) tb.progress("expected error records of cause 0x%02x: %u", cause, total);

  uint64_t first = 0;
  uint64_t last = samples.empty() ? tb.cycle() : samples.front().cycle;
  for (size_t n = 0; n < samples.size(); ++n) {
    if (samples[n].count >= samples[n].before) {
      first = samples[n].cycle;
      last = n + 1 < samples.size() ? samples[n + 1].cycle : tb.cycle();
    }
  }
  tb.progress("the design collected every record up to cycle %llu and fell behind by cycle %llu",
              static_cast<unsigned long long>(first), static_cast<unsigned long long>(last));
  for (const model::ExpectedError& record : expected) {
    if (record.cycle >= first && record.cycle <= last) tb.progress("  expected %s", record.str().c_str());
  }
}

void run_soak(Harness& tb, const SoakConfig& config) {
  uint64_t budget = uint64_t{config.rounds} * kRoundCycles * 2 + 20000;
  tb.set_watchdog(budget + 200000);

  // Readout on every channel, frozen-lane detection on every feedline
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    setup_readout(tb, channel, kAmplitude);
    tb.qubits.set_state(channel, tb.rng()() & 1);
  }
  for (unsigned f = 0; f < kFeedlines; ++f) tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), config.feedline.frozen_run);

  // Programs, and broken instructions in a few sequencers
  std::vector<unsigned> order(kSequencers);
  for (unsigned s = 0; s < kSequencers; ++s) order[s] = s;
  std::shuffle(order.begin(), order.end(), tb.rng());
  uint32_t broken_mask = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    as::Program program = loop_program(s, config.rounds);
    tb.load_program(s, program.words());
    uint32_t trap_round = kNoTrap;
    bool broken = std::find(order.begin(), order.begin() + config.broken, s) != order.begin() + config.broken;
    if (broken) {
      trap_round = 1 + static_cast<uint32_t>(tb.rng()() % (config.rounds - 1));
      unsigned trap = static_cast<unsigned>(program.size() - 1);
      if (s & 1) {
        tb.write(krk_seq_reg(s, KRK_SQ_PARITY_INJECT), 1);
        tb.write_instruction(s, trap, as::nop());
        tb.write(krk_seq_reg(s, KRK_SQ_PARITY_INJECT), 0);
      } else {
        tb.write_instruction(s, trap, as::opcode(0x3f));
      }
      broken_mask |= 1u << s;
      tb.progress("sequencer %u breaks in round %u with %s", s, trap_round,
                  (s & 1) ? "a parity error" : "an illegal opcode");
    }
    tb.write(krk_seq_reg(s, KRK_SQ_REG(kTrapRound)), trap_round);
    set_late_fire(tb, s, s >= 8);
  }

  // Sync with an expected period and realignment
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, kSyncPeriod);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_REALIGN);
  tb.align(kAlignValue, kSyncWidth);

  // Converter faults over the whole run
  uint64_t start_cycle = tb.cycle() + 400;
  FeedlineFaultCounts drawn;
  std::vector<FeedlineFault> faults = draw_feedline_faults(tb, config.feedline, start_cycle, start_cycle + budget,
                                                           &drawn);
  tb.progress("converter faults: %u saturation bursts, %u frozen lanes, %u invalid gaps, %u overrange runs",
              drawn.saturation, drawn.frozen, drawn.gap, drawn.overrange);
  ResultAudit audit(tb, faults);
  start(tb, kSequencerMask, 300);

  // Run until every sequencer has stopped, excite qubits now and then so
  // that the loops have work, and keep sync pulses coming
  SyncStorm sync(tb, config.glitch_rate, kSyncWidth, kMaxSyncOffset);
  auto running = [&] {
    for (unsigned s = 0; s < kSequencers; ++s) {
      unsigned state = tb.model.sequencer(s).state;
      if (state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING) return true;
    }
    return false;
  };
  uint64_t deadline = tb.cycle() + budget;
  uint64_t next_report = tb.cycle() + 20000;
  std::vector<ErrorSample> error_samples;
  while (running()) {
    if (tb.cycle() >= deadline) {
      for (unsigned s = 0; s < kSequencers; ++s) {
        unsigned state = tb.model.sequencer(s).state;
        if (state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING) {
          tb.fail("watchdog: sequencer %u still in state %u after the budget of %llu cycles", s, state,
                  static_cast<unsigned long long>(budget));
        }
      }
      break;
    }
    tb.tick(SyncStorm::kStep);
    sync.step();
    if (tb.rng()() % 24 == 0) tb.qubits.set_state(static_cast<unsigned>(tb.rng()() % kChannels), 1);
    audit.take();
    if (tb.cycle() >= next_report) {
      next_report += 20000;
      check_error_count(tb, error_samples);
      tb.progress("%llu results so far", static_cast<unsigned long long>(audit.results()));
    }
  }

  // The design stops too, and only the broken sequencers halt. The faults
  // were drawn past the end of the loop and the sync pulses stop with it, so
  // clear the converter faults and the expected period first. Otherwise a
  // lane that freezes, or a sync that goes missing, while the counters are
  // read makes the design and the model differ by one.
  tb.converter.clear_impairments();
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  wait_stopped(tb, kSequencerMask, 2000);
  settle(tb, 300);
  uint32_t halted = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS) & kFormatMask;
  tb.check(halted == broken_mask, "SEQ_HALT_STATUS 0x%04x, expected the broken sequencers 0x%04x", halted,
           broken_mask);
  for (unsigned s = 0; s < kSequencers; ++s) check_sequencer_known(tb, s, "soak");
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    check_result_count(tb, channel);
    check_last_result(tb, channel, "soak");
  }
  for (uint32_t offset : {KRK_TB_GLITCH_COUNT, KRK_TB_ALARM_COUNT, KRK_TB_MISSING_COUNT, KRK_TB_SYNC_COUNT}) {
    uint32_t value = tb.read(KRK_WIN_TIMEBASE + offset);
    tb.check(value == tb.model.timebase_counter(offset), "timebase register 0x%03x reads %u, expected %u", offset,
             value, tb.model.timebase_counter(offset));
  }
  for (unsigned f = 0; f < kFeedlines; ++f) {
    uint32_t frozen = tb.read(krk_ingress_reg(f, KRK_IN_FROZEN_COUNT));
    tb.check(frozen == tb.model.ingress_counter(f, KRK_IN_FROZEN_COUNT), "feedline %u: FROZEN_COUNT %u, expected %u", f,
             frozen, tb.model.ingress_counter(f, KRK_IN_FROZEN_COUNT));
  }
  check_errors(tb, "soak");
  check_irq(tb);
  report_error_shortfall(tb, error_samples);

  // Words and branch decisions per sequencer, then flags per kind
  uint64_t flagged = 0;
  uint64_t clean = 0;
  uint64_t timeouts = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    model::SequencerView view = tb.model.sequencer(s);
    flagged += view.regs[kFlagged];
    clean += view.regs[kClean];
    timeouts += view.regs[kTimeouts];
  }
  sync.report();
  tb.progress("%llu results, %llu waits took the flagged branch, %llu the clean one",
              static_cast<unsigned long long>(audit.results()), static_cast<unsigned long long>(flagged),
              static_cast<unsigned long long>(clean));
  const std::array<uint64_t, 8>& kinds = audit.kinds();
  tb.progress("flags: taint %llu, invalid %llu, sync %llu, late %llu, erasure %llu, refused %llu, clip %llu, "
              "timeout %llu",
              static_cast<unsigned long long>(kinds[1]), static_cast<unsigned long long>(kinds[2]),
              static_cast<unsigned long long>(kinds[3]), static_cast<unsigned long long>(kinds[4]),
              static_cast<unsigned long long>(kinds[0]), static_cast<unsigned long long>(kinds[5]),
              static_cast<unsigned long long>(kinds[6]), static_cast<unsigned long long>(timeouts));
  tb.check(audit.unflagged() == 0, "%llu results with bad input carry no flag",
           static_cast<unsigned long long>(audit.unflagged()));
  tb.check(flagged > 0 && clean > 0, "the soak took %llu flagged and %llu clean branches, expected both",
           static_cast<unsigned long long>(flagged), static_cast<unsigned long long>(clean));
}

}  // namespace

// Two lanes of one feedline that freeze in the same cycle, as the long soak
// met them: each run writes its record or counts a drop
KRK_TEST(soak_frozen_pair, true) {
  tb.set_watchdog(20000);
  constexpr unsigned kShortRun = 8;
  align(tb);
  tb.write(krk_ingress_reg(1, KRK_IN_FROZEN_RUN), kShortRun);
  uint64_t first = tb.cycle() + 20;
  tb.converter.add_frozen(1, 0, -175, first, 40);
  tb.converter.add_frozen(1, 3, 387, first, 40);
  tb.progress("lanes 0 and 3 of feedline 1 repeat one code from cycle %llu", static_cast<unsigned long long>(first));
  tb.tick(100);
  uint32_t frozen = tb.read(krk_ingress_reg(1, KRK_IN_FROZEN_COUNT));
  tb.check(frozen == 2 && tb.model.ingress_counter(1, KRK_IN_FROZEN_COUNT) == 2, "FROZEN_COUNT %u, expected 2",
           frozen);
  check_errors(tb, "two frozen lanes");
  check_irq(tb);
}

KRK_TEST(soak, true) {
  SoakConfig config;
  run_soak(tb, config);
}

KRK_TEST(soak_long, true) {
  SoakConfig config;
  config.rounds = 2000;
  run_soak(tb, config);
}

}  // namespace krk::tests
