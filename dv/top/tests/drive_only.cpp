// Drive-only build: timed triggers, and ACQUIRE halts

#include "common.h"

namespace krk::tests {

KRK_TEST(drive_only, false) {
  tb.set_watchdog(100000);
  tb.check(!kFullBuild, "drive_only runs on the drive-only build");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_BUILD, 0, KRK_BUILD_FULL, "BUILD of the drive-only chip");
  align(tb);

  // Several sequencers play timed triggers with phases and periods
  uint32_t players = 0x00f0;
  for (unsigned s = 4; s < 8; ++s) {
    as::Program program;
    program << as::li(1, 20) << as::li(2, 90 + 10 * s) << as::advance(100 + s, s % 6);
    program.label("loop") << as::frame_add(s % 4, 0x1000 * s) << as::play(0x100 + s, 0x1000 * s, s % 4, s) << as::advance(37, 5);
    program.emit(as::dbnz(1, 0), "loop");
    as::Play periodic;
    periodic.wave = 0x200 + s;
    periodic.amplitude = 0xabc;
    periodic.period_reg = 2;
    periodic.id = 3;
    periodic.offset = 50;
    program << as::play(periodic) << as::advance(600) << as::cancel(3, false, true) << as::halt();
    tb.load_program(s, program.words());
  }

  // ACQUIRE is illegal here
  as::Program acquire;
  acquire << as::advance(100) << as::play(0x300, 1, 0, 200) << as::acquire(1, 64, 0, 50, true, 0) << as::halt();
  tb.load_program(9, acquire.words());

  start(tb, players | (1u << 9));
  wait_stopped(tb, players | (1u << 9), 20000);

  // The players ran ahead by their whole loop
  settle(tb, 1000);

  uint32_t status = tb.read(krk_seq_reg(9, KRK_SQ_STATUS));
  tb.check((status & 7) == KRK_SEQ_HALTED && ((status >> 8) & 0xff) == CAUSE_ACQUIRE_ILLEGAL,
           "ACQUIRE: STATUS 0x%08x, expected halted with cause 0x06", status);
  ErrorRecord record = tb.read_last_error();
  tb.check(record.source == SOURCE_SEQUENCER + 9 && record.cause == CAUSE_ACQUIRE_ILLEGAL &&
               record.detail == ((uint64_t{0x19} << 12) | 2),
           "ACQUIRE: LAST_ERROR %s", record.str().c_str());
  for (unsigned s = 4; s < 8; ++s) {
    tb.check(tb.wavegen.count(s) == 20, "sequencer %u fired %zu triggers, expected 20", s, tb.wavegen.count(s));
    check_sequencer(tb, s, "drive-only player");
  }
  check_sequencer(tb, 9, "drive-only ACQUIRE");
  check_errors(tb, "drive only");
  check_irq(tb);
}

}  // namespace krk::tests
