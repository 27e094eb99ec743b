// Acquire pushes next to a chain end or a re-arm

#include <algorithm>
#include <array>
#include <string>
#include <vector>

#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kStreamLength = 8;
constexpr unsigned kStreamDeadline = 700;
constexpr unsigned kStreamSpacing = 60;
constexpr unsigned kSyncMargin = 20;
constexpr unsigned kRearmDeadline = 38;
constexpr unsigned kRearmPeriod = 80;
constexpr unsigned kRearmStreamIssue = 26;
constexpr uint64_t kCancelTs = 243;

constexpr unsigned kChainId = 1;
constexpr unsigned kStreamId = 2;
constexpr unsigned kLateId = 10;
constexpr unsigned kSyncId = 11;
constexpr unsigned kChainSerial = 9;
constexpr unsigned kLateSerial = 10;

// Cycles the stream loses behind the chain end or the re-arm
constexpr unsigned kStall = 1;

constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;

enum class Meet { kChainEnd, kRearm };

// A window expected on the ring, in timestamps from the start
struct Window {
  unsigned serial = 0;
  uint64_t open = 0;
  bool late = false;
};

struct Record {
  unsigned cause = 0;
  unsigned id = 0;
  uint64_t deadline = 0;
};

struct Case {
  std::string name;
  unsigned sequencer = 0;
  Meet meet = Meet::kChainEnd;
  bool late_fire = false;
  unsigned issue = 0;  // the chain's ACQUIRE, or the stream's first beside a re-arm
  uint64_t sync_issue = 0;
  uint32_t cancel_timeout = 0;
  std::vector<Window> windows;
  std::vector<Record> records;
};

unsigned wave_of(unsigned sequencer) { return 0x280 + sequencer; }
unsigned amplitude_of(unsigned sequencer) { return 0x1800 + sequencer; }

as::Acquire window(unsigned serial, unsigned id, unsigned period_reg, unsigned offset) {
  as::Acquire acquire;
  acquire.serial = serial;
  acquire.length = kWindowMin;
  acquire.id = id;
  acquire.period_reg = period_reg;
  acquire.offset = offset;
  return acquire;
}

unsigned stream_deadline(unsigned n) { return kStreamDeadline + kStreamSpacing * n; }

// Pushes the stream, a late ACQUIRE and a CURSOR_SYNC with a PLAY on the
// synced cursor
void stream_and_probes(as::Program& program, const Case& test) {
  for (unsigned n = 0; n < kStreamLength; ++n) {
    program << as::acquire(window(1 + n, kStreamId + n, 0, stream_deadline(n)));
  }
  program << as::acquire(window(kLateSerial, kLateId, 0, 0));
  as::Play play;
  play.wave = wave_of(test.sequencer);
  play.amplitude = amplitude_of(test.sequencer);
  play.id = kSyncId;
  program << as::cursor_sync(kSyncMargin) << as::play(play);
}

// Pushes chain P of period WINDOW_MIN with its deadline at the start, so
// that it is late in its first cycle at the head and its chain ends, and
// follows it at once with the stream
as::Program chain_end(const Case& test) {
  as::Program program;
  program << as::li(2, kWindowMin);
  while (program.words().size() + 3 < test.issue) program << as::nop();
  program << as::acquire(window(kChainSerial, kChainId, 2, 0));
  stream_and_probes(program, test);
  program << as::halt();
  return program;
}

// Pushes chain Q, whose first release at start + 30 places its re-arm while
// the stream goes on. Q is cancelled once a WAIT with no result times out.
as::Program rearm(const Case& test) {
  as::Program program;
  program << as::li(2, kRearmPeriod) << as::acquire(window(kChainSerial, kChainId, 2, kRearmDeadline));
  while (program.words().size() + 3 < test.issue) program << as::nop();
  stream_and_probes(program, test);
  program << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 4, 0, test.cancel_timeout);
  program << as::cancel(kChainId, true, false) << as::halt();
  return program;
}

// Instruction k issues in start + 3 + k, and an ACQUIRE issued in cycle i
// is taken by the queue in i + 1, decided at the head in i + 3 and offered
// to the integrator in i + 4. The chain's ACQUIRE of cycle c is late at the
// head in c + 3, and the queue keeps c + 4 for its placement although the
// chain ends, because start + 48 is less than two cycles after c + 4. Q
// leaves in start + 29 for its release at start + 30 and is placed again in
// start + 30. Either way the stream's ACQUIRE taken in the cycle before the
// placement waits a cycle, the queue takes nothing in the placement cycle,
// and the ACQUIRE due to issue in the cycle after the placement finds the
// push buffer full and issues a cycle later. A late ACQUIRE fired with
// LATE_FIRE set opens its window on the sample of the cycle it is offered
// in, and the synced PLAY fires 20 cycles after the CURSOR_SYNC.
void expect(Case& test) {
  uint64_t first = test.meet == Meet::kChainEnd ? test.issue + 1 : test.issue;
  uint64_t late_issue = first + kStreamLength + kStall;
  test.sync_issue = late_issue + 1;
  test.windows.clear();
  test.records.clear();

  // Chain and late probe
  if (test.meet == Meet::kChainEnd) {
    if (test.late_fire) test.windows.push_back({kChainSerial, test.issue + 4, true});
    test.records.push_back({CAUSE_LATE, kChainId, 0});
    test.records.push_back({CAUSE_CHAIN_END, kChainId, 0});
  } else {
    test.windows.push_back({kChainSerial, kRearmDeadline, false});
  }
  if (test.late_fire) test.windows.push_back({kLateSerial, late_issue + 4, true});
  test.records.push_back({CAUSE_LATE, kLateId, 0});

  // Re-arms of Q up to the cancel
  if (test.meet == Meet::kRearm) {
    uint64_t cursor = test.sync_issue + kSyncMargin;
    test.cancel_timeout = static_cast<uint32_t>(kCancelTs - 3 - cursor);
    for (uint64_t deadline = kRearmDeadline + kRearmPeriod; deadline - model::kAcqLead < kCancelTs;
         deadline += kRearmPeriod) {
      test.windows.push_back({kChainSerial, deadline, false});
    }
  }

  // Stream on time
  for (unsigned n = 0; n < kStreamLength; ++n) test.windows.push_back({1 + n, stream_deadline(n), false});
}

void check_trigger(Harness& tb, const Case& test, uint64_t start_ts, const std::vector<Trigger>& seen) {
  const char* name = test.name.c_str();
  tb.check(seen.size() == 1, "%s: %zu triggers at port %u, expected 1", name, seen.size(), test.sequencer);
  if (seen.empty()) return;
  uint64_t fire = test.sync_issue + kSyncMargin;
  uint64_t expected = tb.cycle_of_ts(start_ts + fire);
  const Trigger& trigger = seen.front();
  bool ok = trigger.cycle == expected && trigger.wave == wave_of(test.sequencer) &&
            trigger.amplitude == amplitude_of(test.sequencer) && !trigger.late && trigger.fine_delay == 0;
  tb.check(ok, "%s: trigger is %s, expected wave 0x%03x at start + %llu (cycle %llu)", name, trigger.str().c_str(),
           wave_of(test.sequencer), static_cast<unsigned long long>(fire), static_cast<unsigned long long>(expected));
}

void check_windows(Harness& tb, const Case& test, uint64_t start_ts, const std::vector<ResultRecord>& ring) {
  std::vector<ResultRecord> seen;
  for (const ResultRecord& result : ring) {
    if (result.channel == test.sequencer) seen.push_back(result);
  }
  const char* name = test.name.c_str();
  tb.check(seen.size() == test.windows.size(), "%s: %zu results of channel %u, expected %zu", name, seen.size(),
           test.sequencer, test.windows.size());
  size_t count = std::min(seen.size(), test.windows.size());
  for (size_t n = 0; n < count; ++n) {
    const Window& window = test.windows[n];
    uint64_t open = (start_ts + window.open) & kOpenMask;
    bool late = (seen[n].flags & FLAG_LATE) != 0;
    bool ok = seen[n].serial == window.serial && seen[n].open_time == open && late == window.late &&
              (seen[n].flags & FLAG_REFUSED) == 0;
    tb.check(ok, "%s: result %zu is %s, expected serial %u%s opened at start + %llu", name, n, seen[n].str().c_str(),
             window.serial, window.late ? " late" : "", static_cast<unsigned long long>(window.open));
  }
}

void check_records(Harness& tb, const Case& test, uint64_t start_ts, const std::vector<ErrorRecord>& ring) {
  std::vector<ErrorRecord> seen;
  for (const ErrorRecord& record : ring) {
    if (record.source == SOURCE_ACQUIRE_QUEUE + test.sequencer) seen.push_back(record);
  }
  const char* name = test.name.c_str();
  tb.check(seen.size() == test.records.size(), "%s: %zu acquire queue records, expected %zu", name, seen.size(),
           test.records.size());
  size_t count = std::min(seen.size(), test.records.size());
  for (size_t n = 0; n < count; ++n) {
    const Record& expected = test.records[n];
    uint64_t detail = (uint64_t{expected.id} << 32) | static_cast<uint32_t>(start_ts + expected.deadline);
    tb.check(seen[n].cause == expected.cause && seen[n].detail == detail,
             "%s: record %zu is %s, expected cause 0x%02x with detail 0x%llx", name, n, seen[n].str().c_str(),
             expected.cause, static_cast<unsigned long long>(detail));
  }
}

}  // namespace

// A periodic ACQUIRE whose chain ends, dropped or fired late, and one that
// re-arms, each beside a stream of back-to-back ACQUIREs of its sequencer
KRK_TEST(chain_end_acquire, true) {
  tb.set_watchdog(40000);

  std::vector<Case> cases = {
      {"chain end dropped", 4, Meet::kChainEnd, false, 60, 0, 0, {}, {}},
      {"chain end fired late", 9, Meet::kChainEnd, true, 90, 0, 0, {}, {}},
      {"re-arm", 14, Meet::kRearm, true, kRearmStreamIssue, 0, 0, {}, {}},
  };
  for (const Case& test : cases) setup_readout(tb, test.sequencer);
  align(tb);

  // Collect the error and result records of the default ring
  std::vector<ErrorRecord> errors;
  std::vector<ResultRecord> results;
  collect_ring_records(tb, errors, results);

  // Load the programs
  uint32_t mask = 0;
  for (Case& test : cases) {
    expect(test);
    as::Program program = test.meet == Meet::kChainEnd ? chain_end(test) : rearm(test);
    tb.load_program(test.sequencer, program.words());
    set_late_fire(tb, test.sequencer, test.late_fire);
    mask |= 1u << test.sequencer;
  }

  // Start together and run past the last stream window
  size_t before = tb.wavegen.triggers().size();
  uint64_t start_ts = start(tb, mask);
  tb.progress("sequencers started at timestamp %llu", static_cast<unsigned long long>(start_ts));
  tb.run_until_ts(start_ts + 140);
  tb.progress("streams pushed, probes due by start + 140");
  wait_stopped(tb, mask, 2000);
  tb.run_until_ts(start_ts + stream_deadline(kStreamLength - 1) + kWindowMin + 40);
  settle(tb, 100);
  tb.progress("every stream window has closed");

  // Synced PLAYs against the rules
  std::vector<std::vector<Trigger>> ports(kTriggerPorts);
  const std::vector<Trigger>& all = tb.wavegen.triggers();
  for (size_t n = before; n < all.size(); ++n) {
    if (all[n].port < kTriggerPorts) ports[all[n].port].push_back(all[n]);
  }
  for (const Case& test : cases) {
    check_trigger(tb, test, start_ts, ports[test.sequencer]);
    tb.progress("%s: synced PLAY checked at port %u", test.name.c_str(), test.sequencer);
  }

  // Counters and registers against the rules and the model
  for (const Case& test : cases) {
    const char* name = test.name.c_str();
    uint32_t late = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_AQ_LATE_COUNT));
    uint32_t miss = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_AQ_CANCEL_MISS));
    uint32_t trigger_late = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_TQ_LATE_COUNT));
    tb.check(late == test.records.size(), "%s: AQ_LATE_COUNT %u, expected %zu", name, late, test.records.size());
    tb.check(miss == 0, "%s: AQ_CANCEL_MISS %u, expected 0", name, miss);
    tb.check(trigger_late == 0, "%s: TQ_LATE_COUNT %u, expected 0", name, trigger_late);
    check_sequencer(tb, test.sequencer, test.name);
    check_result_count(tb, test.sequencer);
  }
  check_errors(tb, "acquire pushes beside chain ends and re-arms");

  // Records on the ring, once it is closed and matched to the model
  tb.close_default_ring();
  tb.progress("ring closed with %zu results and %zu error records", results.size(), errors.size());
  for (const Case& test : cases) {
    check_windows(tb, test, start_ts, results);
    check_records(tb, test, start_ts, errors);
    tb.progress("%s: %zu windows and %zu records checked", test.name.c_str(), test.windows.size(),
                test.records.size());
  }
}

}  // namespace krk::tests
