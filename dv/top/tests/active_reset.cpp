// Active reset through every unit

#include "common.h"

namespace krk::tests {
namespace {

// Measure, then X when the result is state 1; the second round checks that
// the qubit is in the ground state
as::Program predicated_program(unsigned origin) {
  as::Program p(origin);
  p << as::advance(100);
  for (unsigned round = 0; round < 2; ++round) {
    unsigned rd = 1 + round;
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset, true, 0)
      << as::advance(kWindowOffset + kWindowLength) << as::wait(0, rd, 0, 40)
      << as::play_if(rd, 1, kWaveX, 0x7fff, 30) << as::advance(100);
  }
  p << as::halt();
  return p;
}

// The same with a BRANCH on the result and the X at the branch target
as::Program branch_program(unsigned origin) {
  as::Program p(origin);
  p << as::advance(100);
  for (unsigned round = 0; round < 2; ++round) {
    unsigned rd = 3 + round;
    std::string flip = "flip" + std::to_string(round);
    std::string after = "after" + std::to_string(round);
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 5, kWindowLength, 0, kWindowOffset, true, 1)
      << as::advance(kWindowOffset + kWindowLength) << as::wait(1, rd, 0, 40);
    p.emit(as::branch_mask(true, rd, 3, 1, 0), flip);
    p.emit(as::jump(0), after);
    p.label(flip) << as::play(kWaveX, 0x7fff, 0, 32);
    p.label(after) << as::advance(100);
  }
  p << as::halt();
  return p;
}

void run_form(Harness& tb, const as::Program& program, const std::string& form, unsigned first_rd) {
  tb.qubits.set_state(0, 1);
  tb.load_program(0, program.words(), program.origin());
  tb.write(krk_seq_reg(0, KRK_SQ_START_PC), program.origin());
  size_t readouts = tb.qubits.readouts().size();
  size_t flips = tb.wavegen.count(0);

  start(tb, 1);
  wait_stopped(tb, 1, 4000);
  settle(tb, 100);

  // The loop must have reset the qubit
  tb.check(tb.qubits.state(0) == 0, "%s: qubit ends in state %u", form.c_str(), tb.qubits.state(0));
  uint32_t first = read_reg(tb, 0, first_rd);
  uint32_t second = read_reg(tb, 0, first_rd + 1);
  tb.check(first == 1, "%s: first measurement word 0x%x, expected state 1 with no flags", form.c_str(), first);
  tb.check(second == 0, "%s: second measurement word 0x%x, expected state 0 with no flags", form.c_str(), second);
  tb.check(tb.qubits.readouts().size() == readouts + 2, "%s: %zu readouts taken, expected 2", form.c_str(),
           tb.qubits.readouts().size() - readouts);
  tb.check(tb.wavegen.count(0) == flips + 3, "%s: %zu triggers, expected two readouts and one X", form.c_str(),
           tb.wavegen.count(0) - flips);

  check_sequencer(tb, 0, form);
  check_last_result(tb, 0, form);
  check_result_count(tb, 0);
  tb.progress("%s form: measured 1, flipped, measured 0", form.c_str());
}

}  // namespace

KRK_TEST(active_reset, true) {
  tb.set_watchdog(60000);
  setup_readout(tb, 0);
  align(tb);
  tb.qubits.set_state(0, 1);

  run_form(tb, predicated_program(0), "predicated PLAY", 1);
  run_form(tb, branch_program(64), "BRANCH", 3);

  check_errors(tb, "active reset");
  check_irq(tb);
}

}  // namespace krk::tests
