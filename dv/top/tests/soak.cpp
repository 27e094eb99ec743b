// Robustness soak on the full chip

#include <algorithm>
#include <map>

#include "common.h"

namespace krk::tests {
namespace {

constexpr uint32_t kSyncPeriod = 1500;
constexpr unsigned kSyncWidth = 4;
constexpr unsigned kFrozenRun = 32;
constexpr int kMaxSyncOffset = 24;
constexpr uint32_t kRoundCycles = 376;
constexpr unsigned kFlipOffset = 100;

// Eight channels share a feedline and read out together, so each tone stays
// at an eighth of full scale to keep the sum off the rails
constexpr double kAmplitude = 200.0;
constexpr uint32_t kNoTrap = 0xffffffffu;
constexpr uint32_t kFlagBits = 0x3ffu << 2;
constexpr uint64_t kTakeMargin = 3;

struct SoakConfig {
  unsigned rounds = 100;
  unsigned broken = 3;          // sequencers given a broken instruction
  double saturation_rate = 1e-3;  // bursts per feedline per cycle
  double frozen_rate = 3e-4;
  double gap_rate = 3e-4;
  double overrange_rate = 3e-4;
  double glitch_rate = 5e-4;      // stray short sync pulses per cycle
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

// Model state against the design, leaving out register bits that came
// from results whose state or flags the model cannot fix
void compare_sequencer(Harness& tb, unsigned sequencer) {
  model::SequencerView view = tb.model.sequencer(sequencer);
  uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
  tb.check((status & KRK_SQ_STATUS_STATE_MASK) == view.state, "sequencer %u: state %u, expected %u", sequencer,
           status & KRK_SQ_STATUS_STATE_MASK, view.state);
  if (view.state == KRK_SEQ_HALTED) {
    unsigned cause = (status >> KRK_SQ_STATUS_CAUSE_LSB) & 0xff;
    tb.check(cause == view.cause, "sequencer %u: halt cause 0x%02x, expected 0x%02x", sequencer, cause, view.cause);
  }
  for (unsigned r = 1; r < 16; ++r) {
    uint32_t value = read_reg(tb, sequencer, r);
    uint32_t known = ~view.regs_unknown[r];
    tb.check(((value ^ view.regs[r]) & known) == 0, "sequencer %u: r%u = 0x%08x, expected 0x%08x (bits 0x%08x open)",
             sequencer, r, value, view.regs[r], view.regs_unknown[r]);
  }
  uint32_t tq_late = tb.read(krk_seq_reg(sequencer, KRK_SQ_TQ_LATE_COUNT));
  uint32_t aq_late = tb.read(krk_seq_reg(sequencer, KRK_SQ_AQ_LATE_COUNT));
  tb.check(tq_late == view.tq_late && aq_late == view.aq_late,
           "sequencer %u: late counts %u and %u, expected %u and %u", sequencer, tq_late, aq_late, view.tq_late,
           view.aq_late);
}

// Sync source: mostly on time, sometimes off by a few cycles (an alarm and
// a realignment), sometimes only a glitch (a missing sync), and stray
// glitches between
class SyncDriver {
 public:
  SyncDriver(Harness& tb, const SoakConfig& config) : tb_(tb), config_(config) {}

  void step() {
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    uint64_t expected = tb_.model.expected_edge();
    int64_t lead = static_cast<int64_t>(expected - tb_.ts());

    if (expected != handled_ && lead < 80 && lead > kMaxSyncOffset + 8) {
      handled_ = expected;
      double choice = uniform(tb_.rng());
      if (choice < 0.1) {
        tb_.sync.pulse(tb_.cycle_of_ts(expected), kSyncWidth - 2);
        ++glitches_;
        ++missing_;
        return;
      }
      if (choice < 0.6) {
        // Try a few offsets for one whose load is clear of the windows
        for (unsigned attempt = 0; attempt < 8; ++attempt) {
          int offset = static_cast<int>(tb_.rng()() % kMaxSyncOffset) + 1;
          if (tb_.rng()() & 1) offset = -offset;
          uint64_t edge = tb_.cycle_of_ts(expected + offset);
          if (tb_.model.load_hazard(edge + kSyncWidth + 1)) continue;
          tb_.sync.pulse(edge, kSyncWidth + 2);
          ++(offset < 0 ? early_ : late_);
          quiet_until_ = edge + 40;
          return;
        }
        ++moved_;
      }
      tb_.sync.pulse(tb_.cycle_of_ts(expected), kSyncWidth + 2);
      ++on_time_;
      quiet_until_ = tb_.cycle_of_ts(expected) + 40;
      return;
    }

    // Stray glitches, clear of the pulses above
    bool clear = (lead > 150 || lead < -150) && tb_.cycle() > quiet_until_;
    if (clear && uniform(tb_.rng()) < config_.glitch_rate * kStep) {
      tb_.sync.pulse(tb_.cycle() + 2, 1 + static_cast<unsigned>(tb_.rng()() % (kSyncWidth - 1)));
      quiet_until_ = tb_.cycle() + 20;
      ++glitches_;
    }
  }

  void report() const {
    tb_.progress("sync pulses: %u on time, %u early, %u late, %u off-cycle kept on time near a window, %u glitches, "
                 "%u left missing", on_time_, early_, late_, moved_, glitches_, missing_);
  }

  static constexpr unsigned kStep = 16;

 private:
  Harness& tb_;
  SoakConfig config_;
  uint64_t handled_ = 0;
  uint64_t quiet_until_ = 0;
  unsigned on_time_ = 0;
  unsigned early_ = 0;
  unsigned late_ = 0;
  unsigned moved_ = 0;
  unsigned glitches_ = 0;
  unsigned missing_ = 0;
};

// Port cycles of bad input on a feedline and the flag it must raise
struct BadInput {
  unsigned feedline;
  uint64_t first;
  uint64_t last;
  uint32_t flag;
};

// Converter impairments over the whole run, drawn up front. A frozen lane
// taints only from the sample that completes its run, and only while no
// other impairment of its feedline breaks the run.
std::vector<BadInput> plan_impairments(Harness& tb, const SoakConfig& config, uint64_t first, uint64_t last) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<BadInput> bad;
  std::vector<BadInput> frozen;
  unsigned counts[4] = {};
  for (uint64_t cycle = first; cycle < last; ++cycle) {
    for (unsigned f = 0; f < 2; ++f) {
      double draw = uniform(tb.rng());
      double frozen_edge = config.saturation_rate + config.frozen_rate;
      double gap_edge = frozen_edge + config.gap_rate;
      if (draw < config.saturation_rate) {
        uint64_t length = 1 + tb.rng()() % 20;
        tb.converter.add_saturation(f, cycle, length);
        bad.push_back(BadInput{f, cycle, cycle + length - 1, FLAG_TAINT});
        ++counts[0];
      } else if (draw < frozen_edge) {
        int16_t code = static_cast<int16_t>(static_cast<int>(tb.rng()() % 1600) - 800);
        uint64_t length = 40 + tb.rng()() % 300;
        tb.converter.add_frozen(f, static_cast<unsigned>(tb.rng()() % 6), code, cycle, length);
        frozen.push_back(BadInput{f, cycle, cycle + length - 1, FLAG_TAINT});
        ++counts[1];
      } else if (draw < gap_edge) {
        uint64_t length = 1 + tb.rng()() % 4;
        tb.converter.add_valid_gap(f, cycle, length);
        bad.push_back(BadInput{f, cycle, cycle + length - 1, FLAG_INVALID});
        ++counts[2];
      } else if (draw < gap_edge + config.overrange_rate) {
        uint64_t length = 1 + tb.rng()() % 8;
        tb.converter.add_overrange(f, static_cast<uint8_t>(1u << (tb.rng()() % 6)), cycle, length);
        bad.push_back(BadInput{f, cycle, cycle + length - 1, FLAG_TAINT});
        ++counts[3];
      }
    }
  }
  std::vector<BadInput> others = bad;
  for (const BadInput& run : frozen) {
    bool broken = false;
    for (const BadInput& other : others) broken |= other.feedline == run.feedline && other.first <= run.last && other.last >= run.first;
    for (const BadInput& other : frozen) broken |= &other != &run && other.feedline == run.feedline && other.first <= run.last && other.last >= run.first;
    if (!broken) bad.push_back(BadInput{run.feedline, run.first + kFrozenRun - 1, run.last, FLAG_TAINT});
  }
  tb.progress("converter impairments: %u saturation bursts, %u frozen lanes, %u invalid gaps, %u overrange runs",
              counts[0], counts[1], counts[2], counts[3]);
  return bad;
}

// Flags that the requirement asks of a window, from the test's own record of
// the bad input and the loads, independent of the reference model. The last
// sample reaches the discriminator output 15 cycles after the port, and the
// soak's windows on one channel never overlap.
uint32_t required_flags(const model::Result& result, const std::vector<BadInput>& bad,
                        const std::vector<uint64_t>& loads) {
  if (result.flags & FLAG_REFUSED) return 0;
  uint64_t last = result.cycle - model::kDiscriminatorOut;
  uint64_t first = last - kWindowLength + 1;
  uint32_t flags = 0;
  for (const BadInput& input : bad) {
    if (input.feedline == (result.channel & 1) && input.first <= last && input.last >= first) flags |= input.flag;
  }
  for (uint64_t load : loads) {
    if (load + kTakeMargin >= first && load <= last) flags |= FLAG_SYNC;
  }
  return flags;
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

  // Readout on every channel, frozen-lane detection on both feedlines
  for (unsigned channel = 0; channel < 16; ++channel) {
    setup_readout(tb, channel, kAmplitude);
    tb.qubits.set_state(channel, tb.rng()() & 1);
  }
  for (unsigned f = 0; f < 2; ++f) tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), kFrozenRun);

  // Programs, and broken instructions in a few sequencers
  std::vector<unsigned> order(16);
  for (unsigned s = 0; s < 16; ++s) order[s] = s;
  std::shuffle(order.begin(), order.end(), tb.rng());
  uint32_t broken_mask = 0;
  for (unsigned s = 0; s < 16; ++s) {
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

  uint64_t start_cycle = tb.cycle() + 400;
  std::vector<BadInput> bad = plan_impairments(tb, config, start_cycle, start_cycle + budget);
  std::vector<uint64_t> loads;
  uint64_t last_load = tb.model.last_load_cycle();
  tb.model.take_results();
  start(tb, 0xffff, 300);

  // Run until every sequencer has stopped, excite qubits now and then so
  // that the loops have work, and keep sync pulses coming
  SyncDriver sync(tb, config);
  std::array<unsigned, 8> kinds{};
  uint64_t results = 0;
  uint64_t unflagged_bad = 0;
  auto running = [&] {
    for (unsigned s = 0; s < 16; ++s) {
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
      for (unsigned s = 0; s < 16; ++s) {
        unsigned state = tb.model.sequencer(s).state;
        if (state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING) {
          tb.fail("watchdog: sequencer %u still in state %u after the budget of %llu cycles", s, state,
                  static_cast<unsigned long long>(budget));
        }
      }
      break;
    }
    tb.tick(SyncDriver::kStep);
    sync.step();
    if (tb.rng()() % 24 == 0) tb.qubits.set_state(static_cast<unsigned>(tb.rng()() % 16), 1);
    if (tb.model.last_load_cycle() != last_load) {
      last_load = tb.model.last_load_cycle();
      loads.push_back(last_load);
    }
    for (const model::Result& result : tb.model.take_results()) {
      ++results;
      for (unsigned bit = 0; bit < 8; ++bit) kinds[bit] += (result.flags >> bit) & 1;
      uint32_t required = required_flags(result, bad, loads);
      if ((required & ~result.flags & ~result.flags_uncertain) != 0) {
        ++unflagged_bad;
        tb.fail("result %s lacks the flags %s of its bad input", result.str().c_str(),
                flags_str(required & ~result.flags).c_str());
      }
    }
    if (tb.cycle() >= next_report) {
      next_report += 20000;
      check_error_count(tb, error_samples);
      tb.progress("%llu results so far", static_cast<unsigned long long>(results));
    }
  }

  // The design stops too, and only the broken sequencers halt
  wait_stopped(tb, 0xffff, 2000);
  settle(tb, 300);
  uint32_t halted = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS) & 0xffff;
  tb.check(halted == broken_mask, "SEQ_HALT_STATUS 0x%04x, expected the broken sequencers 0x%04x", halted,
           broken_mask);
  for (unsigned s = 0; s < 16; ++s) compare_sequencer(tb, s);
  for (unsigned channel = 0; channel < 16; ++channel) {
    check_result_count(tb, channel);
    check_last_result(tb, channel, "soak");
  }
  for (uint32_t offset : {KRK_TB_GLITCH_COUNT, KRK_TB_ALARM_COUNT, KRK_TB_MISSING_COUNT, KRK_TB_SYNC_COUNT}) {
    uint32_t value = tb.read(KRK_WIN_TIMEBASE + offset);
    tb.check(value == tb.model.timebase_counter(offset), "timebase register 0x%03x reads %u, expected %u", offset,
             value, tb.model.timebase_counter(offset));
  }
  for (unsigned f = 0; f < 2; ++f) {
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
  for (unsigned s = 0; s < 16; ++s) {
    model::SequencerView view = tb.model.sequencer(s);
    flagged += view.regs[kFlagged];
    clean += view.regs[kClean];
    timeouts += view.regs[kTimeouts];
  }
  sync.report();
  tb.progress("%llu results, %llu waits took the flagged branch, %llu the clean one",
              static_cast<unsigned long long>(results), static_cast<unsigned long long>(flagged),
              static_cast<unsigned long long>(clean));
  tb.progress("flags: taint %u, invalid %u, sync %u, late %u, erasure %u, refused %u, clip %u, timeout %llu",
              kinds[1], kinds[2], kinds[3], kinds[4], kinds[0], kinds[5], kinds[6],
              static_cast<unsigned long long>(timeouts));
  tb.check(unflagged_bad == 0, "%llu results with bad input carry no flag",
           static_cast<unsigned long long>(unflagged_bad));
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
