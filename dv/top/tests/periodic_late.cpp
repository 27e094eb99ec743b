// Periodic chains that meet late

#include "../ring.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr uint64_t kLead = 100;
constexpr unsigned kMeet = 500;
constexpr unsigned kMeetSpacing = 50;
constexpr unsigned kAcquireSequencer = 12;
constexpr unsigned kRearmSequencer = 14;
constexpr unsigned kAcquireFiredSequencer = 13;
constexpr unsigned kAcquireId = 9;

// A trigger expected at the port, in timestamps from the case's base
struct Fire {
  uint64_t ts = 0;
  unsigned id = 0;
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
  bool late_fire = false;
  uint64_t base = 0;
  std::vector<Fire> fires;
  std::vector<Record> records;
};

unsigned wave_of(unsigned sequencer, unsigned id) { return 0x100 + 16 * sequencer + id; }
unsigned amplitude_of(unsigned sequencer) { return 0x1000 + sequencer; }

as::Play event(unsigned sequencer, unsigned id, unsigned period_reg, unsigned offset) {
  as::Play play;
  play.wave = wave_of(sequencer, id);
  play.amplitude = amplitude_of(sequencer);
  play.id = id;
  play.period_reg = period_reg;
  play.offset = offset;
  return play;
}

// Deadline C of a meeting case, from the cursor after the first ADVANCE. The
// cases meet 50 cycles apart so that their records never wait for one
// another in the error collector.
unsigned meet_offset(unsigned sequencer) { return kMeet + kMeetSpacing * sequencer; }

// One-shot A (id 1) and chain P (id 2, and Q, id 3) meet at C. The one-shots
// B (ids 4 on) meet the chain again at C + stop and end it there.
as::Program meeting(unsigned sequencer, unsigned p, unsigned q, unsigned stoppers, unsigned stop) {
  unsigned meet = meet_offset(sequencer);
  as::Program program;
  program << as::li(2, p) << as::li(3, q) << as::advance(kLead);
  program << as::play(event(sequencer, 1, 0, meet)) << as::play(event(sequencer, 2, 2, meet));
  if (q != 0) program << as::play(event(sequencer, 3, 3, meet));
  for (unsigned n = 0; n < stoppers; ++n) program << as::play(event(sequencer, 4 + n, 0, meet + stop));
  program << as::halt();
  return program;
}

// With 80 turns the late PLAY issues 243 cycles after the start: three to
// the first instruction, two loads, 79 taken turns of three and the last
// turn. Fired late it reaches the port four cycles later, 237 cycles after
// its deadline at start + 10.
constexpr uint64_t kLateFire = 237;

// Spins three cycles a turn with the cursor at the start, then pushes chain
// P with deadline start + 10, which is late. A chain that goes on is
// cancelled near start + cancel, midway between two of its fires.
as::Program pushed_late(unsigned sequencer, unsigned period, unsigned turns, unsigned cancel) {
  as::Program program;
  program << as::li(2, period) << as::li(5, turns);
  program.label("spin");
  program.emit(as::dbnz(5, 0), "spin");
  program << as::play(event(sequencer, 2, 2, 10));
  if (cancel != 0) {
    program << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 4, 0, cancel) << as::cancel(2, false, true);
  }
  program << as::halt();
  return program;
}

// Pushes chain P of period 20 from start + 26, spins 80 turns and pushes the
// one-shot A (id 3) late at start + 244, two cycles before P fires at
// start + 246. A is taken in the cycle before P's re-arm is placed, so it
// waits one cycle behind the re-arm and reaches the port at start + 249,
// five cycles after its issue. P is cancelled near start + 256, midway
// between two of its fires.
as::Program push_meets_rearm(unsigned sequencer) {
  as::Program program;
  program << as::li(2, 20) << as::li(5, 80) << as::play(event(sequencer, 2, 2, 26));
  program.label("spin");
  program.emit(as::dbnz(5, 0), "spin");
  program << as::play(event(sequencer, 3, 0, 10));
  program << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 4, 0, 256) << as::cancel(2, false, true);
  program << as::halt();
  return program;
}

// Spins about 300 cycles, then pushes a periodic acquire of period 200 with
// its deadline at the start, and a readout pulse ahead of the window that a
// re-arm at start + 400 would open. Both are cancelled near start + 700.
as::Program acquire_late() {
  as::Program program;
  program << as::li(2, 200) << as::li(5, 100);
  program.label("spin");
  program.emit(as::dbnz(5, 0), "spin");
  as::Acquire window;
  window.serial = 1;
  window.length = kWindowLength;
  window.id = kAcquireId;
  window.period_reg = 2;
  program << as::acquire(window);
  as::Play readout;
  readout.wave = kWaveReadout;
  readout.amplitude = 0x4000;
  readout.id = kAcquireId;
  readout.period_reg = 2;
  readout.offset = 400 - kWindowOffset;
  program << as::play(readout);
  program << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 4, 0, 700) << as::cancel(kAcquireId, true, true);
  program << as::halt();
  return program;
}

// The late acquire below issues 364 cycles after the start: three to the
// first instruction, three before the loop, 119 taken turns of three and the
// last turn. It leaves its queue three cycles later and the integrator takes
// it in the fourth, so its window opens on the sample of start + 368.
constexpr uint64_t kLateTake = 368;
// The readout pulse reaches the converter 16 cycles into that window, so a
// window that opens a cycle early or late sums a different part of it
constexpr unsigned kLatePulse = kLateTake + 16 - kTimeOfFlight;

// Plays a readout pulse, spins about 360 cycles, then pushes a periodic
// acquire of period 150 and length 48 with its deadline at the start, to be
// fired late. It is cancelled near start + 700, midway between two releases.
as::Program acquire_fired_late() {
  as::Program program;
  as::Play readout;
  readout.wave = kWaveReadout;
  readout.amplitude = 0x4000;
  readout.id = kAcquireId + 1;
  readout.offset = kLatePulse;
  program << as::play(readout) << as::li(2, 150) << as::li(5, 120);
  program.label("spin");
  program.emit(as::dbnz(5, 0), "spin");
  as::Acquire window;
  window.serial = 2;
  window.length = 48;
  window.id = kAcquireId;
  window.period_reg = 2;
  program << as::acquire(window);
  program << as::arm(3, as::LOCAL, 15, 15, 0) << as::wait(3, 4, 0, 700) << as::cancel(kAcquireId, true, false);
  program << as::halt();
  return program;
}

void check_fires(Harness& tb, const Case& test, const std::vector<Trigger>& seen) {
  const std::string& name = test.name;
  tb.check(seen.size() == test.fires.size(), "%s: %zu triggers at port %u, expected %zu", name.c_str(), seen.size(),
           test.sequencer, test.fires.size());
  size_t count = std::min(seen.size(), test.fires.size());
  for (size_t n = 0; n < count; ++n) {
    const Fire& fire = test.fires[n];
    const Trigger& trigger = seen[n];
    uint64_t first = tb.cycle_of_ts(test.base + fire.ts);
    bool ok = trigger.cycle == first && trigger.wave == wave_of(test.sequencer, fire.id) &&
              trigger.amplitude == amplitude_of(test.sequencer) && trigger.late == fire.late &&
              trigger.fine_delay == 0;
    tb.check(ok, "%s: trigger %zu is %s, expected id %u%s in cycle %llu (timestamp %llu)", name.c_str(), n,
             trigger.str().c_str(), fire.id, fire.late ? " late" : "", static_cast<unsigned long long>(first),
             static_cast<unsigned long long>(test.base + fire.ts));
  }
}

void check_records(Harness& tb, const Case& test, unsigned source, const std::vector<ErrorRecord>& ring) {
  std::vector<ErrorRecord> seen;
  for (const ErrorRecord& record : ring) {
    if (record.source == source) seen.push_back(record);
  }
  const std::string& name = test.name;
  tb.check(seen.size() == test.records.size(), "%s: %zu records from source 0x%02x, expected %zu", name.c_str(),
           seen.size(), source, test.records.size());
  size_t count = std::min(seen.size(), test.records.size());
  for (size_t n = 0; n < count; ++n) {
    const Record& expected = test.records[n];
    uint64_t detail = (uint64_t{expected.id} << 32) | static_cast<uint32_t>(test.base + expected.deadline);
    tb.check(seen[n].cause == expected.cause && seen[n].detail == detail,
             "%s: record %zu is %s, expected cause 0x%02x with detail 0x%llx", name.c_str(), n, seen[n].str().c_str(),
             expected.cause, static_cast<unsigned long long>(detail));
  }
}

}  // namespace

KRK_TEST(periodic_late, true) {
  tb.set_watchdog(60000);
  setup_readout(tb, kAcquireSequencer);
  align(tb);

  // Collect every error record of the default ring
  std::vector<ErrorRecord> ring;
  tb.default_ring()->on_record([&ring](const std::array<uint32_t, 4>& words) {
    ErrorRecord record = decode_error(words.data());
    if (record.type == RECORD_ERROR) ring.push_back(record);
  });

  // Expected fires and records, in timestamps from each case's C or deadline
  constexpr unsigned L = CAUSE_LATE;
  constexpr unsigned E = CAUSE_CHAIN_END;
  std::vector<Case> cases = {
      {"period 2 dropped", 0, false, 0, {{0, 1}}, {{L, 2, 0}, {E, 2, 0}}},
      {"period 3 dropped",
       1,
       false,
       0,
       {{0, 1}, {3, 2}, {6, 2}, {9, 2}, {12, 4}},
       {{L, 2, 0}, {L, 5, 12}, {L, 2, 12}, {E, 2, 12}}},
      {"period 7 dropped",
       2,
       false,
       0,
       {{0, 1}, {7, 2}, {14, 2}, {21, 4}},
       {{L, 2, 0}, {L, 5, 21}, {L, 6, 21}, {L, 7, 21}, {L, 8, 21}, {L, 9, 21}, {L, 2, 21}, {E, 2, 21}}},
      {"periods 2 and 5 dropped",
       3,
       false,
       0,
       {{0, 1}, {5, 3}, {10, 3}, {15, 4}},
       {{L, 2, 0}, {E, 2, 0}, {L, 3, 0}, {L, 5, 15}, {L, 6, 15}, {L, 7, 15}, {L, 3, 15}, {E, 3, 15}}},
      {"periods 3 and 4 dropped",
       4,
       false,
       0,
       {{0, 1}, {3, 2}, {4, 3}, {6, 2}, {8, 3}, {9, 2}, {12, 4}},
       {{L, 2, 0}, {L, 3, 0}, {L, 5, 12}, {L, 6, 12}, {L, 3, 12}, {E, 3, 12}, {L, 2, 12}, {E, 2, 12}}},
      {"period 2 fired late", 5, true, 0, {{0, 1}, {1, 2, true}}, {{L, 2, 0}, {E, 2, 0}}},
      {"period 3 fired late",
       6,
       true,
       0,
       {{0, 1}, {1, 2, true}, {3, 2}, {6, 2}, {9, 2}, {12, 4}, {13, 5, true}, {14, 2, true}},
       {{L, 2, 0}, {L, 5, 12}, {L, 2, 12}, {E, 2, 12}}},
      {"period 4 fired late",
       7,
       true,
       0,
       {{0, 1}, {1, 2, true}, {4, 2}, {8, 2}, {12, 4}, {13, 5, true}, {14, 6, true}, {15, 2, true}},
       {{L, 2, 0}, {L, 5, 12}, {L, 6, 12}, {L, 2, 12}, {E, 2, 12}}},
      {"periods 2 and 5 fired late",
       8,
       true,
       0,
       {{0, 1},
        {1, 2, true},
        {3, 3, true},
        {5, 3},
        {10, 3},
        {15, 4},
        {16, 5, true},
        {17, 6, true},
        {18, 7, true},
        {19, 3, true}},
       {{L, 2, 0}, {E, 2, 0}, {L, 3, 0}, {L, 5, 15}, {L, 6, 15}, {L, 7, 15}, {L, 3, 15}, {E, 3, 15}}},
      {"period 200 pushed late and dropped", 9, false, 0, {{200, 2}, {400, 2}}, {{L, 2, 0}}},
      {"period 60 pushed late and dropped", 10, false, 0, {}, {{L, 2, 0}, {E, 2, 0}}},
      {"period 300 pushed late and fired late",
       11,
       true,
       0,
       {{kLateFire, 2, true}, {300, 2}, {600, 2}},
       {{L, 2, 0}}},
      {"push taken behind a re-arm and fired late",
       kRearmSequencer,
       true,
       0,
       {{16, 2}, {36, 2}, {56, 2}, {76, 2}, {96, 2}, {116, 2}, {136, 2}, {156, 2}, {176, 2}, {196, 2}, {216, 2},
        {236, 2}, {kLateFire + 2, 3, true}},
       {{L, 3, 0}}},
  };

  // Load the programs, the meeting cases with C from start + 600 on and the
  // pushed-late ones 60 cycles apart from start + 120 on
  for (const Case& test : cases) {
    unsigned s = test.sequencer;
    as::Program program;
    switch (s) {
      case 0: program = meeting(s, 2, 0, 0, 0); break;
      case 1: program = meeting(s, 3, 0, 2, 12); break;
      case 2: program = meeting(s, 7, 0, 6, 21); break;
      case 3: program = meeting(s, 2, 5, 4, 15); break;
      case 4: program = meeting(s, 3, 4, 3, 12); break;
      case 5: program = meeting(s, 2, 0, 0, 0); break;
      case 6: program = meeting(s, 3, 0, 2, 12); break;
      case 7: program = meeting(s, 4, 0, 3, 12); break;
      case 8: program = meeting(s, 2, 5, 4, 15); break;
      case 9: program = pushed_late(s, 200, 40, 500); break;
      case 10: program = pushed_late(s, 60, 60, 0); break;
      case 11: program = pushed_late(s, 300, 80, 700); break;
      case kRearmSequencer: program = push_meets_rearm(s); break;
      default: break;
    }
    tb.load_program(s, program.words());
    set_late_fire(tb, s, test.late_fire);
  }
  tb.load_program(kAcquireSequencer, acquire_late().words());
  set_late_fire(tb, kAcquireSequencer, false);

  // Start fourteen sequencers together
  uint32_t mask = ((1u << (kAcquireSequencer + 1)) - 1) | (1u << kRearmSequencer);
  size_t before = tb.wavegen.triggers().size();
  uint64_t start_ts = start(tb, mask);
  for (Case& test : cases) {
    test.base = test.sequencer <= 8 ? start_ts + kLead + meet_offset(test.sequencer) : start_ts + 10;
  }
  tb.progress("meeting cases from C = %llu, pushed-late deadlines at %llu",
              static_cast<unsigned long long>(cases.front().base), static_cast<unsigned long long>(start_ts + 10));

  tb.run_until_ts(cases[8].base + 40);
  tb.progress("every meeting case has passed C + 40");
  wait_stopped(tb, mask, 4000);
  tb.run_until_ts(start_ts + 1300);
  settle(tb, 200);
  tb.progress("every sequencer has stopped and every chain has ended");

  // Triggers at each port
  std::vector<std::vector<Trigger>> ports(16);
  const std::vector<Trigger>& all = tb.wavegen.triggers();
  for (size_t n = before; n < all.size(); ++n) ports[all[n].port & 15].push_back(all[n]);
  for (const Case& test : cases) {
    check_fires(tb, test, ports[test.sequencer]);
    tb.progress("%s: %zu triggers checked", test.name.c_str(), ports[test.sequencer].size());
  }

  // Late counts against the cases and the model
  for (const Case& test : cases) {
    uint32_t late = tb.read(krk_seq_reg(test.sequencer, KRK_SQ_TQ_LATE_COUNT));
    tb.check(late == test.records.size(), "%s: TQ_LATE_COUNT %u, expected %zu", test.name.c_str(), late,
             test.records.size());
    check_sequencer(tb, test.sequencer, test.name);
  }
  check_sequencer(tb, kAcquireSequencer, "periodic acquire pushed late");
  check_result_count(tb, kAcquireSequencer);
  check_errors(tb, "periodic chains");

  // Records on the ring, once the ring is closed and matched to the model
  tb.close_default_ring();
  tb.progress("ring closed with %zu error records", ring.size());
  for (const Case& test : cases) check_records(tb, test, SOURCE_TRIGGER_QUEUE + test.sequencer, ring);

  // The dropped acquire measures its next deadline, start + 200, from the
  // cycle after it left, near start + 303, so its chain ends and no window
  // opens
  Case acquire;
  acquire.name = "period 200 acquire pushed late and dropped";
  acquire.sequencer = kAcquireSequencer;
  acquire.base = start_ts;
  acquire.records = {{L, kAcquireId, 0}, {E, kAcquireId, 0}};
  check_records(tb, acquire, SOURCE_ACQUIRE_QUEUE + kAcquireSequencer, ring);
  uint32_t acquire_late_count = tb.read(krk_seq_reg(kAcquireSequencer, KRK_SQ_AQ_LATE_COUNT));
  tb.check(acquire_late_count == 2, "%s: AQ_LATE_COUNT %u, expected 2", acquire.name.c_str(), acquire_late_count);
  uint32_t results = tb.result_count(kAcquireSequencer);
  tb.check(results == 0, "%s: %u results, expected none", acquire.name.c_str(), results);
  tb.progress("periodic acquire dropped: %u late records, %u results", acquire_late_count, results);
}

// A taken acquire measures its next deadline from the cycle after it leaves,
// so a chain fired late near start + 368 ends at once, because start + 150
// is behind the timestamp. Its window opens on the sample of the take cycle.
KRK_TEST(periodic_late_acquire, true) {
  tb.set_watchdog(30000);
  setup_readout(tb, kAcquireFiredSequencer);
  align(tb);

  // Collect every error and result record of the default ring
  std::vector<ErrorRecord> ring;
  std::vector<ResultRecord> results_seen;
  tb.default_ring()->on_record([&](const std::array<uint32_t, 4>& words) {
    ErrorRecord record = decode_error(words.data());
    if (record.type == RECORD_ERROR) ring.push_back(record);
    ResultRecord result = decode_result(words.data());
    if (result.type == RECORD_RESULT) results_seen.push_back(result);
  });

  // Start the acquire chain with LATE_FIRE set
  tb.load_program(kAcquireFiredSequencer, acquire_fired_late().words());
  set_late_fire(tb, kAcquireFiredSequencer, true);
  uint32_t mask = 1u << kAcquireFiredSequencer;
  uint64_t start_ts = start(tb, mask);
  tb.run_until_ts(start_ts + 400);
  tb.progress("the late window is taken by timestamp %llu", static_cast<unsigned long long>(start_ts + 400));
  wait_stopped(tb, mask, 4000);
  tb.run_until_ts(start_ts + 900);
  settle(tb, 200);
  tb.progress("the sequencer has stopped and the chain is cancelled");

  // Late counts, results and records
  Case fired;
  fired.name = "period 150 acquire pushed late and fired late";
  fired.sequencer = kAcquireFiredSequencer;
  fired.base = start_ts;
  fired.records = {{CAUSE_LATE, kAcquireId, 0}, {CAUSE_CHAIN_END, kAcquireId, 0}};
  uint32_t late = tb.read(krk_seq_reg(kAcquireFiredSequencer, KRK_SQ_AQ_LATE_COUNT));
  tb.check(late == 2, "%s: AQ_LATE_COUNT %u, expected 2", fired.name.c_str(), late);
  check_sequencer(tb, kAcquireFiredSequencer, fired.name);
  check_result_count(tb, kAcquireFiredSequencer);
  check_errors(tb, fired.name);
  tb.close_default_ring();
  tb.progress("ring closed with %zu error records", ring.size());
  check_records(tb, fired, SOURCE_ACQUIRE_QUEUE + kAcquireFiredSequencer, ring);

  // One late window, opened on the sample of the take cycle
  tb.check(results_seen.size() == 1, "%s: %zu results on the ring, expected 1", fired.name.c_str(),
           results_seen.size());
  for (const ResultRecord& result : results_seen) {
    uint64_t open = (start_ts + kLateTake) & ((uint64_t{1} << 40) - 1);
    bool ok = result.channel == kAcquireFiredSequencer && result.serial == 2 && (result.flags & FLAG_LATE) &&
              result.open_time == open;
    tb.check(ok, "%s: result %s, expected tag %u.2 late and opened at %llu", fired.name.c_str(),
             result.str().c_str(), kAcquireFiredSequencer, static_cast<unsigned long long>(open));
  }
  tb.progress("periodic acquire fired late: %u late records, %u results, window opened at %llu", late,
              tb.result_count(kAcquireFiredSequencer),
              static_cast<unsigned long long>(results_seen.empty() ? 0 : results_seen.front().open_time));
}

}  // namespace krk::tests
