// Periodic acquire held at its port by a full order store

#include <algorithm>
#include <array>
#include <string>
#include <vector>

#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kFirstPeriod = 48;
constexpr unsigned kLastPeriod = 59;
constexpr unsigned kLead = 40;
constexpr unsigned kSpacing = 20;
constexpr unsigned kPeriodReg = 6;

constexpr unsigned kLongLength = 700;
constexpr std::array<unsigned, 2> kLongOffsets = {100, 110};
constexpr unsigned kRefused = 6;
constexpr unsigned kRefusedOffset = 120;
constexpr unsigned kRefusedStep = 10;
constexpr unsigned kChainSerial = 12;
constexpr unsigned kChainOffset = 200;
constexpr unsigned kChainId = 20;

constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;

struct Case {
  std::string name;
  unsigned sequencer = 0;
  unsigned period = 0;
  uint64_t cursor = 0;    // after the ADVANCE, as a timestamp
  uint64_t deadline = 0;  // D of the periodic acquire
};

as::Acquire window(unsigned serial, unsigned length, unsigned offset) {
  as::Acquire acquire;
  acquire.serial = serial;
  acquire.length = length;
  acquire.offset = offset;
  return acquire;
}

// Two long windows take both contexts, six short ones behind them are
// refused and fill the order store, and the periodic acquire is due while
// the store is full. The cursor lies kSpacing cycles further on for each
// sequencer, so that their records do not meet in the collector.
as::Program held(const Case& test) {
  as::Program program;
  program << as::li(kPeriodReg, test.period) << as::advance(kLead + kSpacing * test.sequencer);
  for (unsigned n = 0; n < kLongOffsets.size(); ++n) program << as::acquire(window(n, kLongLength, kLongOffsets[n]));
  for (unsigned n = 0; n < kRefused; ++n) {
    program << as::acquire(window(2 + n, kWindowMin, kRefusedOffset + kRefusedStep * n));
  }
  as::Acquire chain = window(kChainSerial, kWindowMin, kChainOffset);
  chain.id = kChainId;
  chain.period_reg = kPeriodReg;
  program << as::acquire(chain) << as::halt();
  return program;
}

// One window of the chain, late, and every other window in order
void check_windows(Harness& tb, const Case& test, const std::vector<ResultRecord>& ring) {
  const char* name = test.name.c_str();
  std::vector<ResultRecord> seen;
  for (const ResultRecord& result : ring) {
    if (result.channel == test.sequencer) seen.push_back(result);
  }
  std::vector<unsigned> serials;
  for (unsigned n = 0; n < 2 + kRefused; ++n) serials.push_back(n);
  serials.push_back(kChainSerial);
  tb.check(seen.size() == serials.size(), "%s: %zu results of channel %u, expected %zu", name, seen.size(),
           test.sequencer, serials.size());

  unsigned chain_windows = 0;
  size_t next = 0;
  for (const ResultRecord& result : seen) {
    bool refused = (result.flags & FLAG_REFUSED) != 0;
    bool late = (result.flags & FLAG_LATE) != 0;
    if (result.serial == kChainSerial) {
      ++chain_windows;
      uint64_t open = result.open_time;
      uint64_t due = test.deadline & kOpenMask;
      tb.check(late && !refused && ((open - due) & kOpenMask) > 0 && ((open - due) & kOpenMask) < 2000,
               "%s: window %u of the chain is %s, expected late, not refused and opened after D = %llu", name,
               chain_windows, result.str().c_str(), static_cast<unsigned long long>(test.deadline));
      tb.progress("%s: chain window %u opened at D + %llu", name, chain_windows,
                  static_cast<unsigned long long>((open - due) & kOpenMask));
      continue;
    }
    size_t n = next++;
    bool ok = n < serials.size() && result.serial == serials[n] && refused == (result.serial >= 2) && !late;
    tb.check(ok, "%s: result %zu is %s, expected serial %u%s", name, n, result.str().c_str(),
             n < serials.size() ? serials[n] : 0, n < serials.size() && serials[n] >= 2 ? " refused" : "");
  }
  tb.check(chain_windows == 1, "%s: %u windows of serial %u, expected one", name, chain_windows, kChainSerial);
}

void check_records(Harness& tb, const Case& test, const std::vector<ErrorRecord>& ring) {
  const char* name = test.name.c_str();
  std::vector<ErrorRecord> seen;
  for (const ErrorRecord& record : ring) {
    if (record.source == SOURCE_ACQUIRE_QUEUE + test.sequencer) seen.push_back(record);
  }
  uint64_t detail = (uint64_t{kChainId} << 32) | static_cast<uint32_t>(test.deadline);
  const std::array<unsigned, 2> causes = {CAUSE_LATE, CAUSE_CHAIN_END};
  tb.check(seen.size() == causes.size(), "%s: %zu acquire queue records, expected %zu", name, seen.size(),
           causes.size());
  for (size_t n = 0; n < seen.size(); ++n) {
    bool ok = n < causes.size() && seen[n].cause == causes[n] && seen[n].detail == detail;
    tb.check(ok, "%s: record %zu is %s, expected cause 0x%02x with detail 0x%llx", name, n, seen[n].str().c_str(),
             n < causes.size() ? causes[n] : 0, static_cast<unsigned long long>(detail));
  }
}

}  // namespace

// The periodic acquire is late at its release and waits at the port until a
// long window ends and frees the store, about 600 cycles later. It leaves
// its queue only when the integrator takes it, so its next deadline D + P
// is then far behind and the chain ends. Periods 48 to 59, one a sequencer.
KRK_TEST(acquire_held_chain_end, true) {
  tb.set_watchdog(200000);
  std::vector<Case> cases;
  for (unsigned period = kFirstPeriod; period <= kLastPeriod && cases.size() < kSequencers; ++period) {
    Case test;
    test.sequencer = static_cast<unsigned>(cases.size());
    test.period = period;
    test.name = "period " + std::to_string(period) + ", sequencer " + std::to_string(test.sequencer);
    cases.push_back(test);
  }
  for (const Case& test : cases) setup_readout(tb, test.sequencer);
  align(tb);

  // Collect the error and result records of the default ring
  std::vector<ErrorRecord> errors;
  std::vector<ResultRecord> results;
  collect_ring_records(tb, errors, results);

  // Load and start every case together
  uint32_t mask = 0;
  for (const Case& test : cases) {
    tb.load_program(test.sequencer, held(test).words());
    set_late_fire(tb, test.sequencer, true);
    mask |= 1u << test.sequencer;
  }
  uint64_t start_ts = start(tb, mask);
  for (Case& test : cases) {
    test.cursor = start_ts + kLead + kSpacing * test.sequencer;
    test.deadline = test.cursor + kChainOffset;
  }
  tb.progress("sequencers started at timestamp %llu, D from %llu to %llu", static_cast<unsigned long long>(start_ts),
              static_cast<unsigned long long>(cases.front().deadline),
              static_cast<unsigned long long>(cases.back().deadline));

  // Run past the release of the held acquires and their windows
  tb.run_until_ts(cases.back().deadline + 100);
  tb.progress("every periodic acquire is past its release");
  wait_stopped(tb, mask, 2000);
  tb.run_until_ts(cases.back().cursor + kLongOffsets.back() + kLongLength + 400);
  settle(tb, 200);
  tb.progress("every long window has ended and every held acquire has been taken");

  // Windows and records of each case, once the ring is closed and matched
  // to the model, then its counters and registers
  tb.close_default_ring();
  tb.progress("ring closed with %zu results and %zu error records", results.size(), errors.size());
  for (const Case& test : cases) {
    check_windows(tb, test, results);
    check_records(tb, test, errors);
    uint32_t late = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_AQ_LATE_COUNT));
    uint32_t refused = tb.read(krk_readout_reg(test.sequencer, KRK_RO_REFUSED_COUNT));
    tb.check(late == 2, "%s: AQ_LATE_COUNT %u, expected 2", test.name.c_str(), late);
    tb.check(refused == kRefused, "%s: REFUSED_COUNT %u, expected %u", test.name.c_str(), refused, kRefused);
    check_sequencer(tb, test.sequencer, "period " + std::to_string(test.period));
    check_result_count(tb, test.sequencer);
    tb.progress("%s: windows, records and counters checked", test.name.c_str());
  }
  check_errors(tb, "held periodic acquires");
}

}  // namespace krk::tests
