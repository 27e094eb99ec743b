// Pushes next to a chain end

#include <algorithm>
#include <utility>

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kSequencer = 5;
constexpr unsigned kChainIssue = 24;
constexpr unsigned kStreamLength = 8;
constexpr unsigned kStreamDeadline = 700;
constexpr unsigned kSyncMargin = 20;

// Cycles the stream loses behind the chain end
constexpr unsigned kChainEndWait = 1;

unsigned wave_of(unsigned n) { return 0x300 + n; }
constexpr unsigned kAmplitude = 0x1100;

as::Play event(unsigned n, unsigned id, unsigned period_reg, unsigned offset) {
  as::Play play;
  play.wave = wave_of(n);
  play.amplitude = kAmplitude;
  play.id = id;
  play.period_reg = period_reg;
  play.offset = offset;
  return play;
}

// Pushes chain P of period 2 with its deadline at the start, so that it is
// dropped as late in its first cycle at the head and ends its chain, and
// follows it at once with a stream of one-shot PLAYs, a late PLAY and a
// CURSOR_SYNC with a PLAY on the synced cursor
as::Program program() {
  as::Program program;
  program << as::li(2, 2);
  while (program.words().size() + 3 < kChainIssue) program << as::nop();
  program << as::play(event(0, 1, 2, 0));
  for (unsigned n = 0; n < kStreamLength; ++n) program << as::play(event(1 + n, 2 + n, 0, kStreamDeadline + 10 * n));
  program << as::play(event(9, 10, 0, 0));
  program << as::cursor_sync(kSyncMargin) << as::play(event(10, 11, 0, 0)) << as::halt();
  return program;
}

}  // namespace

// Instruction k issues in start + 3 + k. P is taken in start + 25 and
// dropped in its first cycle at the head, and the queue keeps start + 28
// for its placement although the chain ends. The PLAY taken in start + 27
// therefore waits a cycle and the queue takes nothing in start + 28, so the
// PLAY of start + 29 finds the push buffer full and issues a cycle later.
// The PLAY on the synced cursor fires 20 cycles after the CURSOR_SYNC.
KRK_TEST(chain_end_buffer, true) {
  tb.set_watchdog(20000);
  align(tb);
  tb.load_program(kSequencer, program().words());
  set_late_fire(tb, kSequencer, false);

  // Run past the last stream fire
  size_t before = tb.wavegen.triggers().size();
  uint32_t mask = 1u << kSequencer;
  uint64_t start_ts = start(tb, mask);
  tb.progress("sequencer %u started at timestamp %llu", kSequencer, static_cast<unsigned long long>(start_ts));
  wait_stopped(tb, mask, 2000);
  tb.run_until_ts(start_ts + kStreamDeadline + 10 * kStreamLength + 20);
  settle(tb, 100);
  tb.progress("every stream event fired");

  // Expected fires: the synced PLAY, then the stream
  uint64_t sync_issue = kChainIssue + 1 + kStreamLength + 1 + kChainEndWait;
  std::vector<std::pair<uint64_t, unsigned>> fires = {{sync_issue + kSyncMargin, wave_of(10)}};
  for (unsigned n = 0; n < kStreamLength; ++n) fires.push_back({kStreamDeadline + 10 * n, wave_of(1 + n)});

  // Triggers of the port
  std::vector<Trigger> seen;
  const std::vector<Trigger>& all = tb.wavegen.triggers();
  for (size_t n = before; n < all.size(); ++n) {
    if (all[n].port == kSequencer) seen.push_back(all[n]);
  }
  tb.check(seen.size() == fires.size(), "%zu triggers at port %u, expected %zu", seen.size(), kSequencer,
           fires.size());
  for (size_t n = 0; n < std::min(seen.size(), fires.size()); ++n) {
    uint64_t expected = tb.cycle_of_ts(start_ts + fires[n].first);
    bool ok = seen[n].cycle == expected && seen[n].wave == fires[n].second && !seen[n].late;
    tb.check(ok, "trigger %zu is %s, expected wave 0x%03x at start + %llu (cycle %llu)", n, seen[n].str().c_str(),
             fires[n].second, static_cast<unsigned long long>(fires[n].first),
             static_cast<unsigned long long>(expected));
  }
  tb.progress("%zu triggers checked", seen.size());

  // P late and its chain end, and the late PLAY
  uint32_t late = tb.read(krk_seq_reg(kSequencer, KRK_SQ_TQ_LATE_COUNT));
  tb.check(late == 3, "TQ_LATE_COUNT %u, expected 3", late);
  check_sequencer(tb, kSequencer, "chain end beside pushes");
  check_errors(tb, "chain end beside pushes");
}

}  // namespace krk::tests
