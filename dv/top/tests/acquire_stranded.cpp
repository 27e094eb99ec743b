// An acquire held at its queue's port by a full order store, across a
// backward load

#include "common.h"

namespace krk::tests {

namespace {

constexpr uint64_t kJumpBack = 1000000;
constexpr double kAmplitude = 400.0;
constexpr unsigned kLong = 1024;
constexpr unsigned kRefused = 6;

// Acquire with a slot for its result, opening offset cycles after the cursor
uint64_t acquire_at(unsigned serial, unsigned length, unsigned offset, int slot = -1) {
  as::Acquire a;
  a.serial = serial;
  a.length = length;
  a.offset = offset;
  a.arm_enable = slot >= 0;
  a.arm_slot = slot < 0 ? 0 : static_cast<unsigned>(slot);
  return as::acquire(a);
}

}  // namespace

KRK_TEST(acquire_stranded, true) {
  tb.set_watchdog(300000);
  setup_readout(tb, 0, kAmplitude, kLong);
  QubitConfig qubit = tb.qubits.config(0);
  qubit.readout_length = 2400;
  tb.qubits.configure(0, qubit);
  double scale = 96.0 * kAmplitude * kWindowLength / 128.0;
  tb.write(krk_readout_reg(0, KRK_RO_MARGIN), static_cast<uint32_t>(0.1 * scale));
  tb.write(krk_readout_reg(0, KRK_RO_COMMIT), 1);
  tb.qubits.set_state(0, 1);
  set_late_fire(tb, 0, true);
  align(tb, 10 * kJumpBack);

  // Two long windows, six refused acquires behind them, which fill the
  // order store, and a ninth acquire that waits at the queue's port. All
  // are pushed from the start cursor, and the load comes at X.
  uint64_t start_ts = tb.ts() + 400;
  unsigned x = 1500;
  as::Program p;
  p << as::play(kWaveReadout, 0x4000, 0, x - 560) << acquire_at(1, kLong, x - 520) << acquire_at(2, kLong, x - 510);
  for (unsigned k = 0; k < kRefused; ++k) p << acquire_at(3 + k, 48, x - 480 + 4 * k);
  p << acquire_at(9, 48, x - 300) << as::halt();
  tb.load_program(0, p.words());
  tb.start_at(1, start_ts);
  tb.progress("store filled from %llu, acquire 9 due at %llu, load at %llu",
              static_cast<unsigned long long>(start_ts + x - 520),
              static_cast<unsigned long long>(start_ts + x - 300), static_cast<unsigned long long>(start_ts + x));

  // Backward load while the ninth acquire waits at the port
  tb.run_until_ts(start_ts + x - 200);
  tb.model.take_errors();
  uint64_t back = sync_load_at(tb, start_ts + x - kJumpBack, start_ts + x);
  tb.tick(20);
  uint64_t retired = 0;
  for (const model::ExpectedError& record : tb.model.take_errors()) {
    if (record.source == SOURCE_INTEGRATOR && record.cause == 0x61) ++retired;
  }
  tb.check(retired == 1, "model retired %llu acquires, the plan strands one", static_cast<unsigned long long>(retired));

  // The long windows end, then every result behind them leaves
  tb.wait_until([&] { return tb.cycle() > back + 600; }, 1000, "the long windows to end");
  wait_stopped(tb, 0x1, 200);
  check_result_count(tb, 0);
  check_errors(tb, "after the backward load");
  check_sequencer(tb, 0, "after the backward load");

  // A later window completes at its normal latency: its WAIT gives up 60
  // cycles after the last sample
  tb.progress("window after the load");
  as::Program later(256);
  later << as::advance(100) << as::play(kWaveReadout, 0x4000) << acquire_at(10, kWindowLength, kWindowOffset, 1)
        << as::advance(kWindowOffset + kWindowLength) << as::wait(1, 10, 3, 60) << as::halt();
  tb.load_program(0, later.words(), later.origin());
  tb.write(krk_seq_reg(0, KRK_SQ_START_PC), later.origin());
  start(tb, 0x1);
  wait_stopped(tb, 0x1, 4000);
  settle(tb, 100);
  uint32_t word = read_reg(tb, 0, 10);
  tb.check(word == 1, "window after the load: word 0x%x, expected state 1 with no flags", word);
  check_last_result(tb, 0, "after the load");
  check_result_count(tb, 0);
  check_errors(tb, "after the later window");
  tb.check(tb.model.last_result(0) && tb.model.result_count(0) == 2 + kRefused + 2,
           "the model made %u results, expected %u", tb.model.result_count(0), 2 + kRefused + 2);
}

}  // namespace krk::tests
