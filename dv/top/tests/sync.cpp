// Sync alignment, glitches, alarms and realignment under traffic

#include "common.h"

namespace krk::tests {
namespace {

constexpr uint32_t kPeriod = 2000;
constexpr unsigned kJump = 40;

// A trigger at start + 20 shows that the timestamp is exact
void probe(Harness& tb, const std::string& what) {
  as::Program p;
  p << as::play(kWaveMark, 0x0abc, 0, 20) << as::halt();
  tb.load_program(15, p.words());
  uint64_t start_ts = start(tb, 1u << 15);
  tb.run_until_ts(start_ts + 40);
  std::vector<Trigger> seen = tb.wavegen.on_port(15);
  tb.check(!seen.empty() && seen.back().cycle == tb.cycle_of_ts(start_ts + 20),
           "%s: probe trigger not at the cycle of timestamp %llu", what.c_str(),
           static_cast<unsigned long long>(start_ts + 20));
}

// Periodic, one-shot and acquire events around a forward realignment at E
as::Program around_jump(unsigned sequencer, uint64_t start_ts, uint64_t edge) {
  uint64_t cursor = start_ts + 100;
  as::Program p;
  p << as::li(2, 16) << as::li(3, 300) << as::advance(100);
  as::Play fast;
  fast.wave = 0x110 + sequencer;
  fast.amplitude = 0x1111;
  fast.id = 1;
  fast.period_reg = 2;
  p << as::play(fast) << as::advance(0, 3);
  as::Play slow;
  slow.wave = 0x120 + sequencer;
  slow.amplitude = 0x2222;
  slow.id = 2;
  slow.period_reg = 3;
  slow.offset = static_cast<unsigned>(edge - 20 - cursor);
  as::Play once;
  once.wave = 0x130 + sequencer;
  once.amplitude = 0x3333;
  once.id = 3;
  once.offset = static_cast<unsigned>(edge - 10 - cursor);
  p << as::play(slow) << as::play(once);
  if (sequencer != 1) {
    // Window across the load (sequencer 0), or whose first sample the load
    // jumps over after the acquire left its queue (sequencer 2)
    uint64_t window = sequencer == 0 ? edge - 100 : edge - 30;
    p << as::acquire(1, kWindowLength, 0, static_cast<unsigned>(window - cursor) - 1);
  }
  p << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 4, 0, static_cast<uint32_t>(edge + 450 - cursor))
    << as::cancel(2, false, true) << as::halt();
  return p;
}

}  // namespace

KRK_TEST(sync, true) {
  tb.set_watchdog(120000);
  setup_readout(tb, 0);
  setup_readout(tb, 2);

  // Alignment with several widths
  const unsigned widths[] = {1, 4, 9};
  for (unsigned n = 0; n < 3; ++n) {
    tb.align(kAlignValue + 100000 * n, widths[n]);
    check_timebase(tb, "alignment of width " + std::to_string(widths[n]));
    probe(tb, "alignment of width " + std::to_string(widths[n]));
  }

  // A glitch shorter than SYNC_WIDTH neither aligns nor counts as a sync
  tb.progress("glitch");
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, 4);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  tb.sync.pulse(tb.cycle() + 5, 3);
  tb.tick(30);
  check_timebase(tb, "glitch");
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, 0);
  probe(tb, "glitch");

  // Expected period without realignment: on time, then late by five
  tb.progress("alarm without realignment");
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, kPeriod);
  check_timebase(tb, "period written before the alignment");
  uint64_t value = tb.ts() + 150;
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  tb.sync.pulse(tb.cycle_of_ts(value), 6);
  tb.run_until_ts(value + 10);
  check_timebase(tb, "alignment with a period");
  uint64_t expected = value + kPeriod;
  tb.sync.pulse(tb.cycle_of_ts(expected), 6);
  tb.run_until_ts(expected + 20);
  check_timebase(tb, "sync on time");
  tb.sync.pulse(tb.cycle_of_ts(expected + kPeriod + 5), 6);
  tb.run_until_ts(expected + kPeriod + 40);
  check_timebase(tb, "late sync");
  ErrorRecord record = tb.read_last_error();
  tb.check(record.source == SOURCE_TIMEBASE && record.cause == CAUSE_SYNC_ALARM &&
               record.detail == ((expected + kPeriod + 5) & kErrorDetailMask),
           "late sync: LAST_ERROR %s", record.str().c_str());
  tb.check(tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_SYNC_ALARM, "late sync: SYNC_ALARM cause not raised");
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_STATUS, KRK_TB_STATUS_ALARM);
  check_timebase(tb, "alarm cleared");
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  probe(tb, "after the alarm");
  check_errors(tb, "alarm");

  // Realignment forty cycles early, with periodic, one-shot and acquire
  // events queued around it; sequencer 1 fires late events, 0 and 2 drop them
  tb.progress("realignment under traffic");
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, kPeriod);
  value = tb.ts() + 300;
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM | KRK_TB_CTRL_REALIGN);
  tb.sync.pulse(tb.cycle_of_ts(value), 6);
  tb.run_until_ts(value + 10);
  uint64_t edge = value + kPeriod;
  uint64_t start_ts = edge - 700;
  tb.qubits.set_state(0, 0);
  tb.qubits.set_state(2, 1);
  for (unsigned s = 0; s < 3; ++s) {
    tb.load_program(s, around_jump(s, start_ts, edge).words());
    set_late_fire(tb, s, s == 1);
  }
  tb.start_at(0x7, start_ts);
  tb.sync.pulse(tb.cycle_of_ts(edge - kJump), 6);
  tb.run_until_ts(edge + 100);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  wait_stopped(tb, 0x7, 4000);
  settle(tb, 300);

  check_timebase(tb, "realignment");
  for (unsigned s = 0; s < 3; ++s) check_sequencer(tb, s, "realignment");
  check_last_result(tb, 0, "window across the load");
  check_last_result(tb, 2, "window whose first sample was jumped over");
  check_result_count(tb, 0);
  check_result_count(tb, 2);
  uint32_t count = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT) + tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.check(count == tb.model.error_count(), "realignment: %u error records, expected %llu", count,
           static_cast<unsigned long long>(tb.model.error_count()));
  check_irq(tb);
}

}  // namespace krk::tests
