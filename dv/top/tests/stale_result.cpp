// Stale results never satisfy a later request

#include "common.h"

namespace krk::tests {
namespace {

// Arms SYNC_ARM so that the pulse at edge_ts loads the value the timestamp
// would have had anyway: the epoch moves on and the count does not jump
void arm_in_place_load(Harness& tb, uint64_t edge_ts, unsigned width = 4) {
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(edge_ts));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(edge_ts >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, width);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  tb.sync.pulse(tb.cycle_of_ts(edge_ts), width + 1);
}

}  // namespace

KRK_TEST(stale_result, true) {
  tb.set_watchdog(80000);
  setup_readout(tb, 0);
  align(tb);
  tb.qubits.set_state(0, 1);

  // Same tag, later not-before: the kept result must not fill the slot
  as::Program a(0);
  a << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(3, kWindowLength, 0, kWindowOffset, true, 0)
    << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 2, 60) << as::advance(100)
    << as::arm(1, as::LOCAL, 0, 3, 0) << as::wait(1, 2, 2, 100) << as::advance(200)
    << as::play(kWaveReadout, 0x4000) << as::acquire(3, kWindowLength, 0, kWindowOffset, true, 2)
    << as::advance(kWindowOffset + kWindowLength) << as::wait(2, 3, 2, 60) << as::halt();
  tb.load_program(0, a.words(), a.origin());
  tb.progress("same tag, later not-before");
  start(tb, 1);
  wait_stopped(tb, 1, 4000);
  settle(tb, 50);
  tb.check(read_reg(tb, 0, 1) == 1, "first round: word 0x%x, expected state 1", read_reg(tb, 0, 1));
  tb.check(read_reg(tb, 0, 2) == (2u | (FLAG_TIMEOUT << 2)), "later not-before: word 0x%x, expected a timeout",
           read_reg(tb, 0, 2));
  tb.check(read_reg(tb, 0, 3) == 1, "fresh round: word 0x%x, expected state 1", read_reg(tb, 0, 3));
  check_sequencer(tb, 0, "later not-before");

  // A load clears the kept result, and the epoch keeps it out anyway
  tb.progress("request armed after a timestamp load");
  arm_in_place_load(tb, tb.ts() + 200);
  tb.run_until_ts(tb.ts() + 220);
  tb.check(tb.model.epoch() == 2, "model epoch %u after the second load", tb.model.epoch());
  check_last_result(tb, 0, "after the load");
  as::Program b(64);
  b << as::arm(0, as::LOCAL, 0, 3, -100000) << as::wait(0, 4, 2, 200) << as::halt();
  tb.load_program(0, b.words(), b.origin());
  tb.write(krk_seq_reg(0, KRK_SQ_START_PC), b.origin());
  start(tb, 1);
  wait_stopped(tb, 1, 2000);
  tb.check(read_reg(tb, 0, 4) == (2u | (FLAG_TIMEOUT << 2)), "after a load: word 0x%x, expected a timeout",
           read_reg(tb, 0, 4));

  // A window open across the load delivers its result after it: the slot
  // armed before the load takes it, a request armed after does not
  tb.progress("result of the previous epoch arriving after the load");
  as::Program c(96);
  c << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(3, kWindowLength, 0, kWindowOffset, true, 0)
    << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 5, 2, 60) << as::arm(1, as::LOCAL, 0, 3, -100000)
    << as::wait(1, 6, 2, 100) << as::halt();
  tb.load_program(0, c.words(), c.origin());
  tb.write(krk_seq_reg(0, KRK_SQ_START_PC), c.origin());
  uint64_t start_ts = tb.ts() + 300;
  uint64_t window = start_ts + 100 + kWindowOffset;
  arm_in_place_load(tb, window + 40);
  tb.start_at(1, start_ts);
  tb.run_until_ts(start_ts + 1);
  wait_stopped(tb, 1, 4000);
  settle(tb, 50);
  tb.check(read_reg(tb, 0, 5) == (1u | (FLAG_SYNC << 2)), "window across the load: word 0x%x, expected state 1 "
           "with the sync flag", read_reg(tb, 0, 5));
  tb.check(read_reg(tb, 0, 6) == (2u | (FLAG_TIMEOUT << 2)), "request after the load: word 0x%x, expected a timeout",
           read_reg(tb, 0, 6));

  check_sequencer(tb, 0, "stale result");
  check_last_result(tb, 0, "stale result");
  check_result_count(tb, 0);
  check_errors(tb, "stale result");
}

}  // namespace krk::tests
