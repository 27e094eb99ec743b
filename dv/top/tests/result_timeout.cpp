// Results against timeouts

#include "common.h"

namespace krk::tests {

KRK_TEST(result_timeout, true) {
  tb.set_watchdog(60000);
  setup_readout(tb, 0);
  align(tb);
  tb.qubits.set_state(0, 1);

  // Deadline at L + 17, the cycle the result reaches the wait unit: the
  // result wins. Then L + 16: the timeout, with default state 2.
  as::Program p;
  p << as::advance(100);
  const unsigned timeouts[] = {16, 15};
  for (unsigned round = 0; round < 2; ++round) {
    unsigned rd = round + 1;
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset, true, 0)
      << as::advance(kWindowOffset + kWindowLength) << as::wait(0, rd, 2, timeouts[round])
      << as::play_if(rd, 1, kWaveMark, 0x11, 40) << as::play_if(rd, 2, kWaveMark, 0x22, 41) << as::advance(200);
  }

  // A wait on a cancelled acquire ends by timeout with the default
  p << as::acquire(7, kWindowLength, 0, 300, true, 1, 77) << as::cancel(77, true, false)
    << as::cancel(78, true, true) << as::wait(1, 3, 2, 500) << as::play_if(3, 2, kWaveMark, 0x33, 520)
    << as::halt();
  tb.load_program(0, p.words());

  uint32_t results = tb.result_count(0);
  start(tb, 1);
  wait_stopped(tb, 1, 6000);
  settle(tb, 200);

  uint32_t same_cycle = read_reg(tb, 0, 1);
  uint32_t early = read_reg(tb, 0, 2);
  uint32_t cancelled = read_reg(tb, 0, 3);
  tb.check(same_cycle == 1, "result and timeout in one cycle: word 0x%x, expected the result (state 1, no flags)",
           same_cycle);
  tb.check(early == (2u | (FLAG_TIMEOUT << 2)), "deadline before the result: word 0x%x, expected default 2 and timeout",
           early);
  tb.check(cancelled == (2u | (FLAG_TIMEOUT << 2)), "cancelled acquire: word 0x%x, expected default 2 and timeout",
           cancelled);
  tb.check(tb.result_count(0) == results + 2, "%u results, expected 2 (the cancelled window never opens)",
           tb.result_count(0) - results);
  tb.expect_read(krk_seq_reg(0, KRK_SQ_AQ_CANCEL_MISS), 1, 0xffffffff, "AQ_CANCEL_MISS");
  tb.expect_read(krk_seq_reg(0, KRK_SQ_TQ_CANCEL_MISS), 1, 0xffffffff, "TQ_CANCEL_MISS");

  check_sequencer(tb, 0, "result and timeout");
  check_last_result(tb, 0, "result and timeout");
  check_result_count(tb, 0);
  check_errors(tb, "result and timeout");
}

}  // namespace krk::tests
