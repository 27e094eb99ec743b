// Results that have seen three, four and five loads

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kLength = 1024;
constexpr unsigned kSerial = 6;
constexpr unsigned kArmAfter = 800;
constexpr unsigned kFifthLoad = 900;
constexpr uint32_t kTimeoutWord = 2u | (FLAG_TIMEOUT << 2);

// SYNC_ARM load of the value the timestamp would read anyway, so the epoch
// moves on and the count runs without a jump
void in_place_load(Harness& tb, uint64_t edge_ts) {
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(edge_ts));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(edge_ts >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  if (static_cast<int64_t>(edge_ts - tb.ts()) < 4) tb.fail("in-place load at %llu set up too late",
                                                            static_cast<unsigned long long>(edge_ts));
  tb.sync.pulse(tb.cycle_of_ts(edge_ts), 5);
  tb.run_until_ts(edge_ts + 8);
}

// One long window with an early request (armed by the ACQUIRE) and a late
// one (armed after the first four loads), and loads loads during it
void round(Harness& tb, unsigned loads, uint32_t expect_early, uint32_t expect_late) {
  tb.progress("window with %u loads", loads);
  unsigned epoch = tb.model.epoch();
  as::Program p;
  p << as::advance(100) << as::play(kWaveReadout, 0x4000)
    << as::acquire(kSerial, kLength, 0, kWindowOffset, true, 0) << as::advance(kWindowOffset)
    << as::wait(3, 15, 0, kArmAfter) << as::arm(1, as::LOCAL, 0, kSerial, 0)
    << as::wait(0, 1, 2, kLength + 100) << as::wait(1, 2, 2, kLength + 100) << as::halt();
  tb.load_program(0, p.words());
  uint64_t start_ts = start(tb, 1);
  uint64_t window = start_ts + 100 + kWindowOffset;

  // Four loads before the late arm, the fifth after it
  const unsigned offsets[5] = {100, 250, 400, 550, kFifthLoad};
  for (unsigned n = 0; n < loads; ++n) in_place_load(tb, window + offsets[n]);
  wait_stopped(tb, 1, 3000);
  settle(tb, 50);

  tb.check(tb.model.epoch() == ((epoch + loads) & 3), "model epoch %u after %u loads from %u", tb.model.epoch(),
           loads, epoch);
  uint32_t early = read_reg(tb, 0, 1);
  uint32_t late = read_reg(tb, 0, 2);
  tb.check(early == expect_early, "%u loads, request armed before them: word 0x%x, expected 0x%x", loads, early,
           expect_early);
  tb.check(late == expect_late, "%u loads, request armed after four: word 0x%x, expected 0x%x", loads, late,
           expect_late);
  check_sequencer(tb, 0, std::to_string(loads) + " loads");

  // The result is still recorded, with the sync flag once a load was seen
  ResultRecord record = tb.read_last_result(0);
  tb.check(record.type == RECORD_RESULT && record.serial == kSerial && record.epoch == epoch,
           "%u loads: LAST_RESULT %s, expected serial %u of epoch %u", loads, record.str().c_str(), kSerial, epoch);
  tb.check(((record.flags & FLAG_SYNC) != 0) == (loads > 0), "%u loads: LAST_RESULT flags %s", loads,
           flags_str(record.flags).c_str());
  check_last_result(tb, 0, std::to_string(loads) + " loads");
  check_result_count(tb, 0);
}

}  // namespace

KRK_TEST(epoch_loads, true) {
  tb.set_watchdog(60000);
  setup_readout(tb, 0, 300.0, kLength);
  QubitConfig qubit = tb.qubits.config(0);
  qubit.readout_length = 1400;
  tb.qubits.configure(0, qubit);
  tb.qubits.set_state(0, 1);
  align(tb);

  const uint32_t state_one = 1;
  const uint32_t state_one_sync = 1 | (FLAG_SYNC << 2);

  // No load: both requests fill
  round(tb, 0, state_one, state_one);

  // Three loads: the early request still matches the epoch, the late one is
  // kept out by the epoch alone
  round(tb, 3, state_one_sync, kTimeoutWord);

  // Four and five loads: the epoch wraps back, the load count keeps both out
  round(tb, 4, kTimeoutWord, kTimeoutWord);
  round(tb, 5, kTimeoutWord, kTimeoutWord);

  check_errors(tb, "epoch_loads");
  check_irq(tb);
}

}  // namespace krk::tests
