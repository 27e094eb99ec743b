// A barrier of every sequencer

#include <set>

#include "format.h"

namespace krk::tests {
namespace {

constexpr unsigned kReleased = 0x0a0;
constexpr unsigned kBroken = 0x0b0;
constexpr unsigned kMarkOffset = 400;
constexpr uint32_t kBarrierTimeout = 5000;
constexpr unsigned kBarrierUnit = SOURCE_BARRIER >> SOURCE_UNIT_SHIFT;

// The latest cursor belongs to sequencer kSequencers - 4, an upper one at
// 24 qubits, and the arrivals are spread so that the last to arrive is
// another one
unsigned lead_of(unsigned sequencer) { return 100 + 11 * ((sequencer + 3) % kSequencers); }
unsigned delay_of(unsigned sequencer) { return 20 + 6 * ((7 * sequencer + 2) % kSequencers); }

// The upper half finds the mask in r2 from the host, the rest loads it
bool host_loaded(unsigned sequencer) { return sequencer >= kSequencers / 2; }

// A wait on a slot never armed holds the sequencer back before the BARRIER
as::Program member(unsigned sequencer) {
  as::Program p;
  p << as::advance(lead_of(sequencer)) << as::wait(3, 8, 0, delay_of(sequencer));
  if (!host_loaded(sequencer)) p << as::li(2, kSequencerMask);
  p << as::barrier(2, 1, kBarrierTimeout) << as::play_if(1, 0, kReleased, 0x100, kMarkOffset)
    << as::play_if(1, 1, kBroken, 0x200, kMarkOffset) << as::halt();
  return p;
}

void load_members(Harness& tb) {
  for (unsigned s = 0; s < kSequencers; ++s) {
    tb.load_program(s, member(s).words());
    if (host_loaded(s)) tb.write(krk_seq_reg(s, KRK_SQ_REG(2)), kSequencerMask);
  }
}

void clear_status(Harness& tb) {
  tb.write(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, kFormatMask);
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_ALL);
}

}  // namespace

KRK_TEST(wide_barrier, false) {
  tb.set_watchdog(200000);
  align(tb);
  unsigned latest = 0;
  unsigned last_arrival = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (lead_of(s) > lead_of(latest)) latest = s;
    if (lead_of(s) + delay_of(s) > lead_of(last_arrival) + delay_of(last_arrival)) last_arrival = s;
  }

  // Every sequencer in one barrier, released together at the latest cursor
  tb.progress("barrier of all %u sequencers, mask 0x%08x, latest cursor of sequencer %u, last arrival sequencer %u",
              kSequencers, kSequencerMask, latest, last_arrival);
  load_members(tb);
  clear_status(tb);
  uint64_t start_ts = start(tb, kSequencerMask);
  wait_stopped(tb, kSequencerMask, 8000);
  settle(tb, kMarkOffset + 200);
  uint64_t release_cycle = tb.cycle_of_ts(start_ts + lead_of(latest) + kMarkOffset);
  unsigned released = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    std::vector<Trigger> seen = tb.wavegen.on_port(s);
    bool ok = seen.size() == 1 && seen[0].wave == kReleased && seen[0].cycle == release_cycle && !seen[0].late;
    released += ok;
    tb.check(ok, "release: sequencer %u fired %zu triggers, expected one release mark in cycle %llu", s, seen.size(),
             static_cast<unsigned long long>(release_cycle));
    tb.check(read_reg(tb, s, 1) == 0, "release: sequencer %u rd = %u, expected 0", s, read_reg(tb, s, 1));
    check_sequencer(tb, s, "release");
  }
  tb.progress("release: %u of %u sequencers marked in cycle %llu", released, kSequencers,
              static_cast<unsigned long long>(release_cycle));
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, kSequencerMask, kFormatMask, "release: SEQ_DONE_STATUS");
  tb.check((tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_BARRIER) == 0, "release: BARRIER cause raised");
  tb.check(ring_unit_errors(tb, kBarrierUnit).empty(), "release: barrier records on the ring");
  check_irq(tb);

  // The same barrier with the highest sequencer never started
  const unsigned absent = kSequencers - 1;
  const uint32_t started = kSequencerMask & ~(1u << absent);
  tb.progress("the same barrier with sequencer %u never started", absent);
  for (unsigned s = 0; s < kSequencers; ++s) reset_sequencer(tb, s);
  load_members(tb);
  clear_status(tb);
  tb.wavegen.clear();
  start_ts = start(tb, started);
  wait_stopped(tb, started, 8000);
  settle(tb, kMarkOffset + 200);
  unsigned broken = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    std::vector<Trigger> seen = tb.wavegen.on_port(s);
    if (s == absent) {
      tb.check(seen.empty() && tb.sequencer_state(s) == KRK_SEQ_IDLE, "broken: sequencer %u fired %zu triggers",
               s, seen.size());
      continue;
    }
    uint64_t own_cycle = tb.cycle_of_ts(start_ts + lead_of(s) + kMarkOffset);
    bool ok = seen.size() == 1 && seen[0].wave == kBroken && seen[0].cycle == own_cycle && !seen[0].late;
    broken += ok;
    tb.check(ok, "broken: sequencer %u fired %zu triggers, expected one broken mark at its own cursor (cycle %llu)",
             s, seen.size(), static_cast<unsigned long long>(own_cycle));
    tb.check(read_reg(tb, s, 1) == 1, "broken: sequencer %u rd = %u, expected 1", s, read_reg(tb, s, 1));
    check_sequencer(tb, s, "broken");
  }
  tb.progress("broken: %u of %u started sequencers left at their own cursors", broken, kSequencers - 1);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, started, kFormatMask, "broken: SEQ_DONE_STATUS");
  tb.check((tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_BARRIER) != 0, "broken: BARRIER cause not raised");

  // One record per started member, each with the whole mask
  settle(tb, 200);
  std::set<unsigned> instances;
  for (const ErrorRecord& record : ring_unit_errors(tb, kBarrierUnit)) {
    bool ok = record.cause == CAUSE_BARRIER_BROKEN && (record.detail & 0xffffffffu) == kSequencerMask &&
              ((started >> record.instance()) & 1) && instances.insert(record.instance()).second;
    tb.check(ok, "broken: barrier record %s, expected cause 0x%02x and mask 0x%08x from a new member",
             record.str().c_str(), CAUSE_BARRIER_BROKEN, kSequencerMask);
  }
  tb.check(instances.size() == kSequencers - 1, "broken: barrier records from %zu members, expected %u",
           instances.size(), kSequencers - 1);
  tb.progress("broken: barrier records from %zu members", instances.size());
  check_errors(tb, "wide barrier");
  check_irq(tb);
}

}  // namespace krk::tests
