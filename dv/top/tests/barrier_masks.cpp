// Barrier masks taken from a sequencer register

#include "format.h"

namespace krk::tests {
namespace {

constexpr unsigned kReleased = 0x0a0;
constexpr unsigned kBroken = 0x0b0;
constexpr unsigned kMarkOffset = 400;
constexpr unsigned kLeadStep = 23;
constexpr unsigned kBarrierUnit = SOURCE_BARRIER >> 5;

// Lead of each sequencer, so that the latest cursor is not that of the
// highest index
unsigned lead_of(unsigned sequencer) { return 100 + kLeadStep * ((3 * sequencer + 1) % kSequencers); }

// Lead-in, the mask into r2 unless the host placed it there, BARRIER, then
// a trigger that shows whether it was released. A delay holds the sequencer
// back with a WAIT on a slot that was never armed.
as::Program member(unsigned lead, std::optional<uint32_t> mask, uint32_t timeout, unsigned delay = 0) {
  as::Program p;
  p << as::advance(lead);
  if (delay > 0) p << as::wait(3, 8, 0, delay);
  if (mask) p << as::li(2, *mask);
  p << as::barrier(2, 1, timeout) << as::play_if(1, 0, kReleased, 0x100, kMarkOffset)
    << as::play_if(1, 1, kBroken, 0x200, kMarkOffset) << as::halt();
  return p;
}

// One illegal mask on its own sequencer
struct IllegalCase {
  const char* name;
  unsigned sequencer;
  uint32_t mask;
};
constexpr unsigned kIllegalPc = 3;

// A barrier error record that the test expects, in ring order
struct Expected {
  unsigned sequencer;
  unsigned cause;
  uint32_t mask;
};

}  // namespace

KRK_TEST(barrier_masks, false) {
  tb.set_watchdog(200000);
  align(tb);

  // Every sequencer of the build in one barrier. Odd sequencers find the
  // mask left in r2 by the host, even ones load it just before the BARRIER.
  tb.progress("barrier of all %u sequencers, mask 0x%08x", kSequencers, kSequencerMask);
  unsigned latest = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    bool host_loaded = s % 2 == 1;
    tb.load_program(s, member(lead_of(s), host_loaded ? std::nullopt : std::optional<uint32_t>(kSequencerMask), 5000)
                           .words());
    if (host_loaded) tb.write(krk_seq_reg(s, KRK_SQ_REG(2)), kSequencerMask);
    latest = std::max(latest, lead_of(s));
  }
  uint64_t start_ts = start(tb, kSequencerMask);
  wait_stopped(tb, kSequencerMask, 8000);

  // Run past the release marks, which lie ahead of the timeline by the
  // latest lead
  uint64_t release_ts = start_ts + latest + kMarkOffset;
  run_to(tb, release_ts + 200);
  uint64_t release_cycle = tb.cycle_of_ts(release_ts);
  for (unsigned s = 0; s < kSequencers; ++s) {
    std::vector<Trigger> seen = tb.wavegen.on_port(s);
    bool ok = seen.size() == 1 && seen[0].wave == kReleased && seen[0].cycle == release_cycle;
    tb.check(ok, "release: sequencer %u fired %zu triggers, expected one release mark in cycle %llu", s, seen.size(),
             static_cast<unsigned long long>(release_cycle));
    tb.check(read_reg(tb, s, 1) == 0, "release: sequencer %u rd = %u, expected 0", s, read_reg(tb, s, 1));
    check_sequencer(tb, s, "release");
  }
  tb.progress("all sequencers left with the cursor of lead %u", latest);

  // Masks with an absent sequencer are illegal, with another sequencer
  // running on
  const unsigned background = kSequencers - 1;
  constexpr unsigned kBackgroundRounds = 150;
  size_t background_before = tb.wavegen.count(background);
  tb.load_program(background, background_program(kBackgroundRounds, kReleased, 0x55).words());
  start(tb, 1u << background);
  const IllegalCase cases[] = {
      {"mask with the lowest absent sequencer", 0, 0x1u | (uint32_t{1} << kSequencers)},
      {"mask with bit 31", 1, 0x2u | (uint32_t{1} << kMaskTopBit)},
  };
  for (const IllegalCase& c : cases) {
    tb.progress("%s (0x%08x) on sequencer %u", c.name, c.mask, c.sequencer);
    as::Program p;
    p << as::advance(100) << as::play(kWaveMark, 0x300 + c.sequencer, 0, 300) << as::li(2, c.mask)
      << as::barrier(2, 1, 1000) << as::halt();
    tb.load_program(c.sequencer, p.words());
    size_t fired = tb.wavegen.count(c.sequencer);
    start(tb, 1u << c.sequencer);
    wait_stopped(tb, 1u << c.sequencer, 2000);
    settle(tb, 420);
    expect_halt(tb, c.sequencer, CAUSE_ILLEGAL, as::OP_BARRIER, kIllegalPc, c.name);
    tb.check(tb.wavegen.count(c.sequencer) == fired + 1, "%s: the trigger pushed before the halt did not fire", c.name);
    tb.check(tb.sequencer_state(background) == KRK_SEQ_RUNNING, "%s: background sequencer stopped", c.name);
    check_sequencer(tb, c.sequencer, c.name);
    check_errors(tb, c.name);
  }
  wait_stopped(tb, 1u << background, 20000);
  wait_triggers_fired(tb, background, 4000);
  settle(tb, 400);
  size_t background_fired = tb.wavegen.count(background) - background_before;
  tb.check(background_fired == kBackgroundRounds, "background fired %zu triggers, expected %u", background_fired,
           kBackgroundRounds);
  check_sequencer(tb, background, "background");

  // Broken barriers: a member that halted, and a timeout while the other
  // member is held back. Sequencer 0 is halted from the illegal mask.
  std::vector<Expected> expected;
  const unsigned highest = kSequencers - 1;
  const unsigned alone = kSequencers - 2;
  const uint32_t halted_mask = (1u << alone) | 1u;
  tb.progress("member halted, mask 0x%08x on sequencer %u", halted_mask, alone);
  tb.load_program(alone, member(100, halted_mask, 5000).words());
  start(tb, 1u << alone);
  wait_stopped(tb, 1u << alone, 4000);
  settle(tb, kMarkOffset + 100);
  tb.check(read_reg(tb, alone, 1) == 1, "member halted: rd = %u, expected 1", read_reg(tb, alone, 1));
  check_sequencer(tb, alone, "member halted");
  expected.push_back(Expected{alone, CAUSE_BARRIER_BROKEN, halted_mask});

  const unsigned late = 1;
  const uint32_t pair_mask = (1u << highest) | (1u << late);
  tb.progress("timeout, mask 0x%08x on sequencers %u and %u", pair_mask, highest, late);
  tb.load_program(highest, member(100, pair_mask, 300).words());
  tb.load_program(late, member(100, pair_mask, 300, 600).words());
  reset_sequencer(tb, late);
  start(tb, pair_mask);
  wait_stopped(tb, pair_mask, 8000);
  settle(tb, kMarkOffset + 100);
  for (unsigned s : {highest, late}) {
    tb.check(read_reg(tb, s, 1) == 1, "timeout: sequencer %u rd = %u, expected 1", s, read_reg(tb, s, 1));
    check_sequencer(tb, s, "timeout");
  }
  expected.push_back(Expected{highest, CAUSE_BARRIER_TIMEOUT, pair_mask});
  expected.push_back(Expected{late, CAUSE_BARRIER_BROKEN, pair_mask});
  tb.check((tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_BARRIER) != 0, "BARRIER cause not raised");

  // Barrier records on the ring carry the whole mask
  settle(tb, 200);
  std::vector<ErrorRecord> found = ring_unit_errors(tb, kBarrierUnit);
  tb.check(found.size() == expected.size(), "%zu barrier records on the ring, expected %zu", found.size(),
           expected.size());
  for (size_t n = 0; n < std::min(found.size(), expected.size()); ++n) {
    const Expected& e = expected[n];
    bool ok = found[n].source == SOURCE_BARRIER + e.sequencer && found[n].cause == e.cause &&
              (found[n].detail & 0xffffffffu) == e.mask;
    tb.check(ok, "barrier record %zu: %s, expected source 0x%03x cause 0x%02x mask 0x%08x", n, found[n].str().c_str(),
             SOURCE_BARRIER + e.sequencer, e.cause, e.mask);
    tb.progress("barrier record %zu: %s", n, found[n].str().c_str());
  }
  check_errors(tb, "barrier masks");
  check_irq(tb);
}

}  // namespace krk::tests
