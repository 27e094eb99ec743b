// Parity units and their owners

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 3;
constexpr unsigned kRoundSpacing = 400;

// Sequencer s reads out its own channel once per round
as::Program member_program() {
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset)
      << as::advance(kRoundSpacing);
  }
  p << as::halt();
  return p;
}

// The owner arms unit 0 over channels 1 and 2 for every round
as::Program owner_program() {
  as::Program p;
  p << as::li(15, 0x6) << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    unsigned rd = round + 1;
    p << as::arm_parity(0, 0, 15, 0, static_cast<int16_t>(kWindowOffset)) << as::wait(0, rd, 3, 300)
      << as::play_if(rd, 1, kWaveMark, 0x100 + round, 320) << as::play_if(rd, 0, kWaveMark, 0x200 + round, 320)
      << as::advance(kRoundSpacing);
  }
  p << as::halt();
  return p;
}

}  // namespace

KRK_TEST(parity_owner, true) {
  tb.set_watchdog(80000);
  setup_readout(tb, 1, 300.0);
  setup_readout(tb, 2, 300.0);
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(0), KRK_RT_PARITY_OWNER_ENABLE | 0);
  tb.expect_read(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(0), KRK_RT_PARITY_OWNER_ENABLE, 0xffffffff, "PARITY_OWNER(0)");
  tb.expect_read(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(1), 0, 0xffffffff, "PARITY_OWNER(1) after reset");

  // Rounds: (1, 0) gives 1, (1, 1) gives 0, (2, 1) gives 1 with erasure
  const unsigned states[kRounds][2] = {{1, 0}, {1, 1}, {2, 1}};
  tb.load_program(0, owner_program().words());
  tb.load_program(1, member_program().words());
  tb.load_program(2, member_program().words());
  tb.qubits.set_state(1, states[0][0]);
  tb.qubits.set_state(2, states[0][1]);
  uint64_t start_ts = start(tb, 0x7);
  for (unsigned round = 1; round < kRounds; ++round) {
    tb.run_until_ts(start_ts + 100 + round * kRoundSpacing - 100);
    tb.qubits.set_state(1, states[round][0]);
    tb.qubits.set_state(2, states[round][1]);
  }
  wait_stopped(tb, 0x7, 6000);
  settle(tb, 400);

  const uint32_t expected[kRounds] = {1, 0, 1 | (FLAG_ERASURE << 2)};
  for (unsigned round = 0; round < kRounds; ++round) {
    uint32_t word = read_reg(tb, 0, round + 1);
    tb.check(word == expected[round], "round %u: parity word 0x%x, expected 0x%x", round, word, expected[round]);
  }
  check_sequencer(tb, 0, "parity owner");
  for (unsigned channel = 1; channel < 3; ++channel) {
    check_last_result(tb, channel, "parity member");
    check_result_count(tb, channel);
  }

  // Another sequencer's ARM_PARITY, and one of an unbound unit, halt it
  const unsigned intruders[][2] = {{3, 0}, {4, 2}};
  for (const auto& [sequencer, unit] : intruders) {
    tb.progress("ARM_PARITY of unit %u by sequencer %u", unit, sequencer);
    as::Program p;
    p << as::li(15, 0x2) << as::advance(100) << as::play(kWaveMark, 0x300, 0, 200) << as::arm_parity(unit, 0, 15, 0, 0)
      << as::halt();
    tb.load_program(sequencer, p.words());
    start(tb, 1u << sequencer);
    wait_stopped(tb, 1u << sequencer, 1000);
    settle(tb, 300);
    uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
    tb.check((status & 7) == KRK_SEQ_HALTED && ((status >> 8) & 0xff) == CAUSE_NOT_OWNER,
             "intruder %u: STATUS 0x%08x, expected halted as not owner", sequencer, status);
    ErrorRecord record = tb.read_last_error();
    tb.check(record.source == SOURCE_SEQUENCER + sequencer && record.cause == CAUSE_NOT_OWNER &&
                 record.detail == ((uint64_t{as::OP_ARM_PARITY} << 12) | 3),
             "intruder %u: LAST_ERROR %s", sequencer, record.str().c_str());
    check_sequencer(tb, sequencer, "intruder");
  }
  check_errors(tb, "parity owner");
  check_irq(tb);
}

}  // namespace krk::tests
