// Record traffic for the ring tests

#include "ring_traffic.h"

#include "ring.h"
#include "tests/common.h"

namespace krk {

namespace as = assembler;

void setup_record_channels(Harness& tb, uint32_t mask, unsigned weights) {
  for (unsigned channel = 0; channel < 16; ++channel) {
    if (!((mask >> channel) & 1)) continue;
    tests::setup_readout(tb, channel, 120.0, weights);
    QubitConfig qubit = tb.qubits.config(channel);
    qubit.readout_length = 5000;
    tb.qubits.configure(channel, qubit);
    tb.qubits.set_state(channel, channel % 3);
  }
}

as::Program window_program(Harness& tb, const WindowPlan& plan) {
  as::Program program;
  program << as::li(1, plan.repeats) << as::advance(100) << as::play(tests::kWaveReadout, 0x4000)
          << as::advance(tests::kWindowOffset);
  program.label("pairs");
  for (unsigned pair = 0; pair < plan.pairs; ++pair) {
    unsigned serial = (2 * pair) & 15;
    program << as::acquire(serial, plan.length, 0, 0) << as::acquire(serial + 1, plan.length, 0, plan.length / 2);
    if (pair == 0 && plan.refused_window) program << as::acquire(15, plan.length, 0, plan.length / 4);
    unsigned step = plan.step + (plan.jitter ? static_cast<unsigned>(tb.rng()() % (plan.jitter + 1)) : 0);
    program << as::advance(step);
  }
  program.emit(as::dbnz(1, 0), "pairs");
  program << as::halt();
  return program;
}

uint64_t start_windows(Harness& tb, uint32_t mask, const WindowPlan& plan) {
  for (unsigned s = 0; s < 16; ++s) {
    if ((mask >> s) & 1) tb.load_program(s, window_program(tb, plan).words());
  }
  if (!tb.aligned()) tests::align(tb);
  return tests::start(tb, mask, 200);
}

void run_until_stopped(Harness& tb, RingReader& ring, uint32_t mask, uint64_t max_cycles) {
  uint64_t limit = tb.cycle() + max_cycles;
  auto running = [&] {
    for (unsigned s = 0; s < 16; ++s) {
      if (!((mask >> s) & 1)) continue;
      model::SequencerView view = tb.model.sequencer(s);
      bool active = view.state == KRK_SEQ_RUNNING || view.state == KRK_SEQ_WAITING || view.state == KRK_SEQ_BARRIER;
      if (active || view.aq_occupancy > 0) return true;
    }
    return false;
  };
  while (running()) {
    if (tb.cycle() >= limit) {
      tb.fail("sequencers 0x%04x still running after %llu cycles", mask, static_cast<unsigned long long>(max_cycles));
      return;
    }
    ring.run(256);
  }
}

}  // namespace krk
