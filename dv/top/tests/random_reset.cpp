// Random closed-loop active reset with decay and leakage

#include "common.h"

namespace krk::tests {

KRK_TEST(random_reset, true) {
  tb.set_watchdog(150000);
  constexpr unsigned kQubits = 4;
  constexpr unsigned kRounds = 12;
  for (unsigned q = 0; q < kQubits; ++q) {
    setup_readout(tb, q, 250.0);
    QubitConfig config = tb.qubits.config(q);
    config.decay = 0.1;
    config.leakage = 0.05;
    config.return_wave = kWaveMark;
    tb.qubits.configure(q, config);
    tb.qubits.set_state(q, tb.rng()() % 3);
  }
  align(tb);

  // Each round: prepare with X on odd rounds, measure, X on state 1, and
  // a return pulse after a branch on state 2, so both forms run
  for (unsigned q = 0; q < kQubits; ++q) {
    as::Program p;
    p << as::li(9, kRounds) << as::advance(100);
    p.label("loop") << as::alui(as::AND, 4, 9, 1) << as::play_if(4, 1, kWaveX, 0x7fff, 0)
                    << as::advance(10) << as::play(kWaveReadout, 0x4000) << as::acquire(q, kWindowLength, 0, kWindowOffset, true, q % 4)
                    << as::advance(kWindowOffset + kWindowLength) << as::wait(q % 4, 1, 0, 40)
                    << as::play_if(1, 1, kWaveX, 0x7fff, 30) << as::alu(as::ADD, 2 + (q % 2), 2 + (q % 2), 1);
    p.emit(as::branch_mask(false, 1, 3, 2, 0), "next");
    p << as::play(kWaveMark, 0x0222, 0, 40);
    p.label("next") << as::advance(120);
    p.emit(as::dbnz(9, 0), "loop");
    p << as::halt();
    tb.load_program(q, p.words());
  }
  start(tb, (1u << kQubits) - 1);
  wait_stopped(tb, (1u << kQubits) - 1, 20000);
  settle(tb, 100);

  // Every trigger has been compared; count what the qubits went through
  unsigned leaked = 0;
  unsigned flips = 0;
  for (const auto& readout : tb.qubits.readouts()) leaked += readout.state == 2;
  for (const Trigger& trigger : tb.wavegen.triggers()) flips += trigger.wave == kWaveX;
  tb.progress("%zu readouts, %u showed state 2, %u X pulses", tb.qubits.readouts().size(), leaked, flips);
  tb.check(tb.qubits.readouts().size() == kQubits * kRounds, "%zu readouts, expected %u",
           tb.qubits.readouts().size(), kQubits * kRounds);
  for (unsigned q = 0; q < kQubits; ++q) {
    check_sequencer(tb, q, "random reset");
    check_last_result(tb, q, "random reset");
    check_result_count(tb, q);
  }
  check_errors(tb, "random reset");
}

}  // namespace krk::tests
