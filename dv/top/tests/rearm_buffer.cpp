// Pushes held back by a periodic re-arm

#include <algorithm>

#include "common.h"

namespace krk::tests {
namespace {

// The stream of one-shot PLAYs starts 26 cycles after the start, so that
// the first periodic fire at start + 30 places its re-arm while the PLAY
// issued at start + 28 waits in the stage. The queue then refuses the PLAY
// of start + 29 for one cycle per re-arm, and the push buffer holds two
// events until it catches up.
constexpr unsigned kStreamIssue = 26;
constexpr unsigned kStreamLength = 8;
constexpr unsigned kFirstFire = 30;
constexpr unsigned kStreamDeadline = 700;
constexpr unsigned kSyncMargin = 20;
constexpr unsigned kChainId = 1;
constexpr unsigned kStreamId = 2;
constexpr unsigned kLateId = 10;
constexpr unsigned kSyncId = 11;

// A trigger expected at the port, in timestamps from the start
struct Fire {
  uint64_t ts = 0;
  unsigned wave = 0;
  bool late = false;
};

struct Case {
  std::string name;
  unsigned sequencer = 0;
  unsigned chains = 0;  // periodic events due in consecutive cycles
  unsigned period = 0;
  unsigned stall = 0;   // cycles the PLAY behind the refused one waits
  uint32_t cancel_deadline = 0;
  std::vector<Fire> fires;
};

unsigned wave_of(unsigned sequencer, unsigned n) { return 0x200 + 16 * sequencer + n; }
unsigned amplitude_of(unsigned sequencer) { return 0x2000 + sequencer; }

as::Play event(unsigned sequencer, unsigned n, unsigned id, unsigned period_reg, unsigned offset) {
  as::Play play;
  play.wave = wave_of(sequencer, n);
  play.amplitude = amplitude_of(sequencer);
  play.id = id;
  play.period_reg = period_reg;
  play.offset = offset;
  return play;
}

// Pushes the chains, waits with NOPs, then issues the stream, a late PLAY
// and a CURSOR_SYNC with a PLAY on the synced cursor. The chains are
// cancelled once a WAIT with no result times out. With LATE_FIRE set the
// late PLAY reaches the port four cycles after its issue, so both probes
// show the issue cycles behind the stream.
as::Program program(const Case& test) {
  unsigned s = test.sequencer;
  as::Program program;
  program << as::li(2, test.period);
  for (unsigned n = 0; n < test.chains; ++n) program << as::play(event(s, n, kChainId, 2, kFirstFire + n));
  while (program.words().size() + 3 < kStreamIssue) program << as::nop();
  for (unsigned n = 0; n < kStreamLength; ++n) {
    program << as::play(event(s, 4 + n, kStreamId + n, 0, kStreamDeadline + 10 * n));
  }
  program << as::play(event(s, 12, kLateId, 0, 0));
  program << as::cursor_sync(kSyncMargin) << as::play(event(s, 13, kSyncId, 0, 0));
  program << as::arm(3, as::LOCAL, 0, 15, 0) << as::wait(3, 4, 0, test.cancel_deadline);
  program << as::cancel(kChainId, false, true) << as::halt();
  return program;
}

// Expected fires from the rules of the queue and the sequencer. Instruction
// k issues in start + 3 + k. The PLAY taken in start + 29 waits one cycle
// behind each re-arm, the queue takes nothing meanwhile, and the PLAY that
// finds the push buffer full at the start of its cycle waits until the
// buffer gave an event to the queue.
void expect_fires(Case& test, uint64_t cancel_ts) {
  unsigned s = test.sequencer;
  uint64_t stream_end = kStreamIssue + kStreamLength + test.stall;
  uint64_t late_issue = stream_end;
  uint64_t sync_issue = late_issue + 1;
  std::vector<Fire> fires;
  for (unsigned n = 0; n < test.chains; ++n) {
    for (uint64_t ts = kFirstFire + n; ts < cancel_ts; ts += test.period) fires.push_back({ts, wave_of(s, n)});
  }
  fires.push_back({late_issue + 4, wave_of(s, 12), true});
  fires.push_back({sync_issue + kSyncMargin, wave_of(s, 13)});
  for (unsigned n = 0; n < kStreamLength; ++n) fires.push_back({kStreamDeadline + 10 * n, wave_of(s, 4 + n)});
  std::sort(fires.begin(), fires.end(), [](const Fire& a, const Fire& b) { return a.ts < b.ts; });
  test.fires = fires;
}

void check_fires(Harness& tb, const Case& test, uint64_t start_ts, const std::vector<Trigger>& seen) {
  const std::string& name = test.name;
  tb.check(seen.size() == test.fires.size(), "%s: %zu triggers at port %u, expected %zu", name.c_str(), seen.size(),
           test.sequencer, test.fires.size());
  size_t count = std::min(seen.size(), test.fires.size());
  for (size_t n = 0; n < count; ++n) {
    const Fire& fire = test.fires[n];
    const Trigger& trigger = seen[n];
    uint64_t expected = tb.cycle_of_ts(start_ts + fire.ts);
    bool ok = trigger.cycle == expected && trigger.wave == fire.wave &&
              trigger.amplitude == amplitude_of(test.sequencer) && trigger.late == fire.late &&
              trigger.fine_delay == 0;
    tb.check(ok, "%s: trigger %zu is %s, expected wave 0x%03x%s at start + %llu (cycle %llu)", name.c_str(), n,
             trigger.str().c_str(), fire.wave, fire.late ? " late" : "", static_cast<unsigned long long>(fire.ts),
             static_cast<unsigned long long>(expected));
  }
}

}  // namespace

// One chain re-arms in the cycle in which the stream's PLAY of start + 29
// would be taken, and two chains due a cycle apart refuse it for two cycles
KRK_TEST(rearm_buffer, true) {
  tb.set_watchdog(20000);
  align(tb);

  std::vector<Case> cases = {
      {"one re-arm", 2, 1, 10, 1, 0, {}},
      {"two re-arms in a row", kSequencers - 1, 2, 20, 2, 0, {}},
  };

  // The WAIT deadline comes from the synced cursor, which puts the CANCEL
  // a few cycles after it and clear of the cycle before a fire
  constexpr uint64_t kCancelTs = 243;
  uint32_t mask = 0;
  for (Case& test : cases) {
    uint64_t sync_issue = kStreamIssue + kStreamLength + test.stall + 1;
    test.cancel_deadline = static_cast<uint32_t>(kCancelTs - 3 - (sync_issue + kSyncMargin));
    expect_fires(test, kCancelTs);
    tb.load_program(test.sequencer, program(test).words());
    set_late_fire(tb, test.sequencer, true);
    mask |= 1u << test.sequencer;
  }

  // Start both and run past the last stream fire
  size_t before = tb.wavegen.triggers().size();
  uint64_t start_ts = start(tb, mask);
  tb.progress("sequencers started at timestamp %llu", static_cast<unsigned long long>(start_ts));
  tb.run_until_ts(start_ts + 100);
  tb.progress("streams pushed, probes due by start + 100");
  wait_stopped(tb, mask, 2000);
  tb.run_until_ts(start_ts + kStreamDeadline + 10 * kStreamLength + 20);
  settle(tb, 100);
  tb.progress("chains cancelled and every stream event fired");

  // Triggers of each port against the rules
  std::vector<std::vector<Trigger>> ports(kTriggerPorts);
  const std::vector<Trigger>& all = tb.wavegen.triggers();
  for (size_t n = before; n < all.size(); ++n) {
    if (all[n].port < kTriggerPorts) ports[all[n].port].push_back(all[n]);
  }
  for (const Case& test : cases) {
    check_fires(tb, test, start_ts, ports[test.sequencer]);
    uint32_t late = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_TQ_LATE_COUNT));
    uint32_t miss = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_TQ_CANCEL_MISS));
    tb.check(late == 1, "%s: TQ_LATE_COUNT %u, expected 1", test.name.c_str(), late);
    tb.check(miss == 0, "%s: TQ_CANCEL_MISS %u, expected 0", test.name.c_str(), miss);
    check_sequencer(tb, test.sequencer, test.name);
    tb.progress("%s: %zu triggers checked at port %u", test.name.c_str(), ports[test.sequencer].size(),
                test.sequencer);
  }
  check_errors(tb, "re-arm meets the push buffer");
}

}  // namespace krk::tests
