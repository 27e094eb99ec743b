// Late triggers that wait beside an event due on time

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kLead = 40;
constexpr unsigned kMeet = 400;
constexpr unsigned kSpacing = 30;
constexpr unsigned kChainBefore = 206;
constexpr unsigned kLateBefore = 205;
constexpr unsigned kWaitBefore = 6;
constexpr unsigned kFirstPeriod = 2;
constexpr unsigned kLastPeriod = 41;
constexpr std::array<int, 3> kShifts = {-1, 0, 1};

constexpr unsigned kPeriodReg = 2;
constexpr unsigned kWaitSlot = 3;
constexpr unsigned kWaitReg = 4;

// A is due on time at D, B is periodic and C one-shot, both pushed late
enum Event : unsigned { kA, kB, kC, kEvents };
constexpr std::array<unsigned, kEvents> kIds = {1, 2, 3};
constexpr std::array<char, kEvents> kNames = {'A', 'B', 'C'};

struct Case {
  std::string setting;
  std::string name;  // setting and sequencer
  unsigned sequencer = 0;
  unsigned period = 0;
  int shift = 0;  // cycles that the WAIT, and so the late pushes, move
  uint64_t meet = 0;  // D, as a timestamp
  uint64_t first_ts = 0;  // timestamps of the case's round
  uint64_t last_ts = 0;
};

unsigned wave_of(unsigned sequencer, Event event) { return 0x100 + 16 * sequencer + kIds[event]; }
unsigned amplitude_of(unsigned sequencer) { return 0x1200 + sequencer; }

uint64_t deadline_of(const Case& test, Event event) {
  if (event == kB) return test.meet - kChainBefore;
  if (event == kC) return test.meet - kLateBefore;
  return test.meet;
}

// Deadline D of a sequencer, from the start
uint64_t meet_offset(unsigned sequencer) { return kLead + kSpacing * sequencer + kMeet; }

as::Play event_play(unsigned sequencer, Event event, unsigned offset) {
  as::Play play;
  play.wave = wave_of(sequencer, event);
  play.amplitude = amplitude_of(sequencer);
  play.id = kIds[event];
  play.period_reg = event == kB ? kPeriodReg : 0;
  play.offset = offset;
  return play;
}

// Pushes A long before D, waits on a slot that is never armed until
// D - 6 + shift, then pushes B and C well after their deadlines. D lies
// kSpacing cycles further on for each sequencer, so that their records do
// not meet in the collector.
as::Program meeting(const Case& test) {
  unsigned s = test.sequencer;
  as::Program program;
  program << as::li(kPeriodReg, test.period) << as::advance(kLead + kSpacing * s);
  program << as::play(event_play(s, kA, kMeet));
  uint32_t timeout = static_cast<uint32_t>(static_cast<int>(kMeet - kWaitBefore) + test.shift);
  program << as::wait(kWaitSlot, kWaitReg, 0, timeout);
  program << as::play(event_play(s, kB, kMeet - kChainBefore)) << as::play(event_play(s, kC, kMeet - kLateBefore));
  program << as::halt();
  return program;
}

std::string offset_str(int64_t offset) {
  if (offset == 0) return "D";
  return offset > 0 ? "D + " + std::to_string(offset) : "D - " + std::to_string(-offset);
}

struct Record {
  unsigned cause = 0;
  uint64_t detail = 0;
  bool operator<(const Record& other) const {
    return cause != other.cause ? cause < other.cause : detail < other.detail;
  }
  bool operator==(const Record& other) const { return cause == other.cause && detail == other.detail; }
};

Record record_of(const Case& test, Event event, unsigned cause) {
  return {cause, (uint64_t{kIds[event]} << 32) | static_cast<uint32_t>(deadline_of(test, event))};
}

// Each event fires once, on time or flagged late, and the port carries a
// trigger in D: A on time, or another event that makes A late. Returns the
// late records that the fires owe.
std::vector<Record> check_fires(Harness& tb, const Case& test, const std::vector<Trigger>& seen) {
  const char* name = test.name.c_str();
  uint64_t meet_cycle = tb.cycle_of_ts(test.meet);
  std::array<const Trigger*, kEvents> fired{};
  std::string order;

  // Fires of each event
  for (const Trigger& trigger : seen) {
    int64_t offset = static_cast<int64_t>(trigger.cycle) - static_cast<int64_t>(meet_cycle);
    bool known = false;
    for (unsigned e = 0; e < kEvents; ++e) {
      if (trigger.wave != wave_of(test.sequencer, static_cast<Event>(e))) continue;
      known = true;
      tb.check(fired[e] == nullptr, "%s: %c fires again in %s, %s", name, kNames[e], offset_str(offset).c_str(),
               trigger.str().c_str());
      if (fired[e] == nullptr) fired[e] = &trigger;
      order += std::string(order.empty() ? "" : ", ") + kNames[e] + (trigger.late ? " late" : "") + " in " +
               offset_str(offset);
    }
    tb.check(known, "%s: unexpected trigger %s", name, trigger.str().c_str());
  }
  for (size_t n = 1; n < seen.size(); ++n) {
    tb.check(seen[n].cycle != seen[n - 1].cycle, "%s: two triggers in cycle %llu", name,
             static_cast<unsigned long long>(seen[n].cycle));
  }
  tb.progress("%s: %s", name, order.c_str());

  // B and C owe their late records, and B its chain end
  std::vector<Record> records = {record_of(test, kB, CAUSE_LATE), record_of(test, kB, CAUSE_CHAIN_END),
                                 record_of(test, kC, CAUSE_LATE)};
  for (unsigned e = 0; e < kEvents; ++e) {
    tb.check(fired[e] != nullptr, "%s: %c never fires", name, kNames[e]);
    if (fired[e] == nullptr) continue;
    tb.check(fired[e]->amplitude == amplitude_of(test.sequencer) && fired[e]->fine_delay == 0,
             "%s: %c fires as %s", name, kNames[e], fired[e]->str().c_str());
  }
  for (Event e : {kB, kC}) {
    if (fired[e] != nullptr) tb.check(fired[e]->late, "%s: %c was pushed late and fires unflagged", name, kNames[e]);
  }

  // The port in D
  const Trigger* at_meet = nullptr;
  for (const Trigger& trigger : seen) {
    if (trigger.cycle == meet_cycle) at_meet = &trigger;
  }
  tb.check(at_meet != nullptr, "%s: port %u is idle in D (cycle %llu), where A is due and nothing else fires", name,
           test.sequencer, static_cast<unsigned long long>(meet_cycle));
  const Trigger* a = fired[kA];
  if (a != nullptr) {
    bool on_time = a->cycle == meet_cycle && !a->late;
    bool taken = at_meet != nullptr && at_meet != a;
    int64_t offset = static_cast<int64_t>(a->cycle) - static_cast<int64_t>(meet_cycle);
    tb.check(on_time || (taken && a->late && offset > 0),
             "%s: A fires %sin %s, expected on time in D or late after another event fired in D", name,
             a->late ? "late " : "", offset_str(offset).c_str());
    if (a->late) records.push_back(record_of(test, kA, CAUSE_LATE));
  }
  std::sort(records.begin(), records.end());
  return records;
}

void check_records(Harness& tb, const Case& test, const std::vector<Record>& expected,
                   const std::vector<ErrorRecord>& ring) {
  std::vector<Record> seen;
  for (const ErrorRecord& record : ring) {
    bool ours = record.source == SOURCE_TRIGGER_QUEUE + test.sequencer && record.timestamp >= test.first_ts &&
                record.timestamp <= test.last_ts;
    if (ours) seen.push_back({record.cause, record.detail});
  }
  std::sort(seen.begin(), seen.end());
  bool same = seen == expected;
  std::string text;
  for (const Record& record : seen) {
    char item[48];
    std::snprintf(item, sizeof item, " 0x%02x:0x%llx", record.cause, static_cast<unsigned long long>(record.detail));
    text += item;
  }
  tb.check(same, "%s: %zu records from the trigger queue,%s, expected %zu", test.name.c_str(), seen.size(),
           text.c_str(), expected.size());
}

}  // namespace

// Periodic B and one-shot C pushed late reach the queue a few cycles before
// one-shot A is due at D. B's chain ends as it fires, and its chain-end
// record is written as C comes to the head. Periods 2 to 41, with the late
// pushes one cycle earlier, on time and one cycle later.
KRK_TEST(late_behind_record, true) {
  std::vector<Case> cases;
  for (unsigned period = kFirstPeriod; period <= kLastPeriod; ++period) {
    for (int shift : kShifts) {
      Case test;
      test.period = period;
      test.shift = shift;
      test.setting = "period " + std::to_string(period) + ", pushes " +
                     (shift == 0 ? "as found" : shift < 0 ? "a cycle earlier" : "a cycle later");
      cases.push_back(test);
    }
  }
  tb.set_watchdog(20000 * (cases.size() / kSequencers + 1));
  align(tb);

  // Collect every error record of the default ring
  std::vector<ErrorRecord> ring;
  tb.default_ring()->on_record([&ring](const std::array<uint32_t, 4>& words) {
    ErrorRecord record = decode_error(words.data());
    if (record.type == RECORD_ERROR) ring.push_back(record);
  });
  for (unsigned s = 0; s < kSequencers; ++s) set_late_fire(tb, s, true);

  // Rounds of one case per sequencer
  std::vector<std::vector<Record>> owed(cases.size());
  for (size_t first = 0; first < cases.size(); first += kSequencers) {
    size_t last = std::min(cases.size(), first + kSequencers);
    uint32_t mask = 0;
    for (size_t n = first; n < last; ++n) {
      Case& test = cases[n];
      test.sequencer = static_cast<unsigned>(n - first);
      test.name = test.setting + ", sequencer " + std::to_string(test.sequencer);
      tb.load_program(test.sequencer, meeting(test).words());
      tb.write(krk_seq_reg(test.sequencer, KRK_SQ_TQ_LATE_COUNT), 0);
      mask |= 1u << test.sequencer;
    }

    size_t before = tb.wavegen.triggers().size();
    uint64_t start_ts = start(tb, mask);
    for (size_t n = first; n < last; ++n) cases[n].meet = start_ts + meet_offset(cases[n].sequencer);
    tb.progress("cases %zu to %zu started, D from %llu to %llu", first, last - 1,
                static_cast<unsigned long long>(cases[first].meet),
                static_cast<unsigned long long>(cases[last - 1].meet));
    tb.run_until_ts(cases[last - 1].meet + 20);
    wait_stopped(tb, mask, 2000);
    settle(tb, 100);
    for (size_t n = first; n < last; ++n) {
      cases[n].first_ts = start_ts;
      cases[n].last_ts = tb.ts();
    }

    // Fires, counters and registers of each case
    std::vector<std::vector<Trigger>> ports(kTriggerPorts);
    const std::vector<Trigger>& all = tb.wavegen.triggers();
    for (size_t n = before; n < all.size(); ++n) {
      if (all[n].port < kTriggerPorts) ports[all[n].port].push_back(all[n]);
    }
    for (size_t n = first; n < last; ++n) {
      const Case& test = cases[n];
      owed[n] = check_fires(tb, test, ports[test.sequencer]);
      uint32_t late = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_TQ_LATE_COUNT));
      tb.check(late == owed[n].size(), "%s: TQ_LATE_COUNT %u, expected %zu for the fires seen", test.name.c_str(),
               late, owed[n].size());
      check_sequencer(tb, test.sequencer, test.setting);
    }
    check_errors(tb, "late pushes beside a due event");
  }

  // Records on the ring, once it is closed and matched to the model
  tb.close_default_ring();
  tb.progress("ring closed with %zu error records", ring.size());
  for (size_t n = 0; n < cases.size(); ++n) check_records(tb, cases[n], owed[n], ring);
  tb.progress("%zu cases checked", cases.size());
}

}  // namespace krk::tests
