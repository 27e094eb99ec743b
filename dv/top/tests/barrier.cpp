// Cross-sequencer barrier: release and every way it breaks

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kReleased = 0x0a0;
constexpr unsigned kBroken = 0x0b0;

// Lead-in, BARRIER, then a trigger that shows whether it was released. A
// delay holds the sequencer back with a WAIT that can only time out.
as::Program member(unsigned lead, uint32_t mask, uint32_t timeout, unsigned delay = 0, unsigned offset = 400) {
  as::Program p;
  p << as::li(2, mask) << as::advance(lead);
  if (delay > 0) p << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 8, 0, delay);
  p << as::barrier(2, 1, timeout) << as::play_if(1, 0, kReleased, 0x100, offset)
    << as::play_if(1, 1, kBroken, 0x200, offset) << as::halt();
  return p;
}

void expect_broken(Harness& tb, const std::vector<unsigned>& members, unsigned cause, const std::string& what) {
  for (unsigned s : members) {
    tb.check(read_reg(tb, s, 1) == 1, "%s: sequencer %u left with rd = %u, expected 1", what.c_str(), s,
             read_reg(tb, s, 1));
    check_sequencer(tb, s, what);
  }
  ErrorRecord record = tb.read_last_error();
  tb.check(record.type == RECORD_ERROR && record.unit() == SOURCE_BARRIER >> SOURCE_UNIT_SHIFT && record.cause == cause,
           "%s: LAST_ERROR %s, expected a barrier record with cause 0x%02x", what.c_str(), record.str().c_str(), cause);
  tb.check(tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_BARRIER, "%s: BARRIER cause not raised", what.c_str());
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_BARRIER);
}

}  // namespace

KRK_TEST(barrier, false) {
  tb.set_watchdog(120000);
  align(tb);

  // Normal release: everyone leaves with the latest cursor
  tb.progress("release with the latest cursor");
  const unsigned leads[] = {100, 300, 200};
  for (unsigned s = 0; s < 3; ++s) tb.load_program(s, member(leads[s], 0x7, 5000).words());
  uint64_t start_ts = start(tb, 0x7);
  wait_stopped(tb, 0x7, 4000);
  settle(tb, 800);
  for (unsigned s = 0; s < 3; ++s) {
    std::vector<Trigger> seen = tb.wavegen.on_port(s);
    bool ok = seen.size() == 1 && seen[0].wave == kReleased && seen[0].cycle == tb.cycle_of_ts(start_ts + 300 + 400);
    tb.check(ok, "release: sequencer %u should fire once at the latest cursor plus 400", s);
    tb.check(read_reg(tb, s, 1) == 0, "release: sequencer %u rd = %u", s, read_reg(tb, s, 1));
    check_sequencer(tb, s, "release");
  }

  // A member that was never started
  tb.progress("member never started");
  tb.load_program(3, member(100, 0x18, 5000).words());
  start(tb, 1u << 3);
  wait_stopped(tb, 1u << 3, 4000);
  settle(tb, 500);
  expect_broken(tb, {3}, CAUSE_BARRIER_BROKEN, "never started");

  // A member that halted before the other arrived
  tb.progress("member halted first");
  as::Program halting;
  halting << (uint64_t{0x3f} << 58);
  tb.load_program(5, halting.words());
  start(tb, 1u << 5);
  wait_stopped(tb, 1u << 5, 1000);
  tb.load_program(6, member(100, 0x60, 5000).words());
  start(tb, 1u << 6);
  wait_stopped(tb, 1u << 6, 4000);
  settle(tb, 500);
  expect_broken(tb, {6}, CAUSE_BARRIER_BROKEN, "halted member");

  // Three sequencers waiting with mismatched masks in a cycle
  tb.progress("cyclic mismatched masks");
  tb.load_program(7, member(100, 0x180, 5000).words());
  tb.load_program(8, member(100, 0x300, 5000).words());
  tb.load_program(9, member(100, 0x280, 5000).words());
  start(tb, 0x380);
  wait_stopped(tb, 0x380, 4000);
  settle(tb, 500);
  expect_broken(tb, {7, 8, 9}, CAUSE_BARRIER_BROKEN, "mismatched masks");

  // Timeout while the other member is still busy; it then finds the first
  // one done and breaks too
  tb.progress("timeout");
  tb.load_program(10, member(100, 0xc00, 300).words());
  tb.load_program(11, member(100, 0xc00, 300, 600, 1000).words());
  start(tb, 0xc00);
  wait_stopped(tb, 1u << 10, 4000);
  tb.tick(20);
  ErrorRecord record = tb.read_last_error();
  tb.check(record.source == SOURCE_BARRIER + 10 && record.cause == CAUSE_BARRIER_TIMEOUT,
           "timeout: LAST_ERROR %s, expected the barrier of sequencer 10 with cause 0x41", record.str().c_str());
  wait_stopped(tb, 1u << 11, 8000);
  settle(tb, 1100);
  expect_broken(tb, {10, 11}, CAUSE_BARRIER_BROKEN, "timeout");

  check_irq(tb);
}

}  // namespace krk::tests
