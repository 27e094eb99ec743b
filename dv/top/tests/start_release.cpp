// Masked starts at a software reset release

#include <algorithm>
#include <map>
#include <memory>

#include "common.h"

namespace krk::tests {
namespace {

// A global register write or START in CTRL taken in cycle h acts from h + 3.
// A sequencer takes a start from h + 5 of the write that releases its
// software reset, and its trigger port is idle from h + 5 of the write that
// sets it.
constexpr uint64_t kShows = 3;
constexpr uint64_t kReleaseStarts = 5;
constexpr uint64_t kPortIdle = 5;
constexpr unsigned kSequencer = 5;
// Cycles from the issue of a planned pair of writes, far enough ahead for
// the START_TIME writes before it
constexpr uint64_t kPlanLead = 150;

// Three marks at fixed offsets from the start cursor, so that a start one
// cycle off moves every trigger and the final cursor
constexpr uint64_t kMarksAdvance = 16 + 1 + 40;

as::Program marks(unsigned serial) {
  as::Program p;
  p << as::advance(16) << as::play(kWaveMark, 0x0100 + serial, 0, 0, 1) << as::frame_add(0, 0x1234 + serial)
    << as::advance(1, 3) << as::play(kWaveMark + 1, 0x0200 + serial, 0, 0, 2) << as::advance(40)
    << as::play(kWaveX, 0x0300 + serial, 0, 5, 3) << as::halt();
  return p;
}

// Cycles from the issue to the accept of each write of a pair issued back
// to back from an idle master that never stalls
struct PairTiming {
  uint64_t issued = 0;
  uint64_t first = 0;
  uint64_t second = 0;
  bool ok = true;
};

PairTiming issue_pair(Harness& tb, uint32_t addr0, uint32_t data0, uint32_t addr1, uint32_t data1) {
  tb.wait_until([&] { return tb.axil.idle(); }, 400, "an idle AXI4-Lite master");
  PairTiming timing;
  timing.issued = tb.cycle();
  uint64_t seen = tb.last_write_accept();
  size_t first = tb.axil.issue_write(addr0, data0);
  size_t second = tb.axil.issue_write(addr1, data1);
  std::vector<uint64_t> accepts;
  uint64_t limit = tb.cycle() + 400;
  while (!tb.axil.operation(first).done || !tb.axil.operation(second).done) {
    if (tb.cycle() >= limit) {
      tb.fail("writes to 0x%06x and 0x%06x got no responses", addr0, addr1);
      timing.ok = false;
      return timing;
    }
    tb.tick();
    if (tb.last_write_accept() != seen) {
      seen = tb.last_write_accept();
      accepts.push_back(seen - timing.issued);
    }
  }
  timing.ok = accepts.size() == 2 && tb.axil.operation(first).resp == Resp::Okay &&
              tb.axil.operation(second).resp == Resp::Okay;
  tb.check(timing.ok, "pair of writes to 0x%06x and 0x%06x: %zu accepts, responses %s and %s", addr0, addr1,
           accepts.size(), resp_name(tb.axil.operation(first).resp), resp_name(tb.axil.operation(second).resp));
  if (accepts.size() == 2) {
    timing.first = accepts[0];
    timing.second = accepts[1];
  }
  return timing;
}

// Levels of irq_o by port cycle while recording is on
struct IrqLog {
  bool recording = false;
  std::map<uint64_t, bool> level;
};

}  // namespace

// START_TIME two cycles before, one before, on and one after the first cycle
// that a sequencer can start in after its software reset clears, with the
// mask armed before the release, and one cycle before, on and after the
// cycle that START_MASK is in force when it is the write right behind the
// release. Then START_MASK written after the release's response, a software
// reset that idles the port one cycle before, on and one cycle after a
// trigger, START in CTRL, and IRQ_ENABLE and IRQ_STATUS against irq_o.
KRK_TEST(start_release, true) {
  tb.set_watchdog(200000);
  align(tb);
  tb.axil.set_stall(0.0);
  uint32_t ctrl = krk_seq_reg(kSequencer, KRK_SQ_CTRL);
  uint32_t bit = 1u << kSequencer;
  unsigned serial = 0;

  for (bool behind : {false, true}) {
    for (int delta : {-2, -1, 0, 1}) {
      if (behind && delta < -1) continue;
      tb.load_program(kSequencer, marks(++serial).words());
      tb.write(ctrl, KRK_SQ_CTRL_SOFT_RESET);

      // Time the pair on the same units while the sequencer is held
      PairTiming dry = issue_pair(tb, ctrl, KRK_SQ_CTRL_SOFT_RESET, KRK_WIN_GLOBAL + KRK_SCRATCH, serial);
      if (!dry.ok) return;

      // Plan START_TIME against the first start after the release, or the
      // cycle START_MASK is in force
      uint64_t issue = tb.cycle() + kPlanLead;
      uint64_t shows = issue + (behind ? dry.second + kShows : dry.first + kReleaseStarts);
      uint64_t start_time = tb.model.ts_at(shows) + static_cast<uint64_t>(static_cast<int64_t>(delta));
      tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_LO, static_cast<uint32_t>(start_time));
      tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_HI, static_cast<uint32_t>(start_time >> 32));
      if (!behind) tb.write(KRK_WIN_GLOBAL + KRK_START_MASK, bit);
      tb.check(tb.cycle() < issue, "planned issue cycle %llu passed", static_cast<unsigned long long>(issue));
      while (tb.cycle() < issue) tb.tick();
      PairTiming pair = behind ? issue_pair(tb, ctrl, 0, KRK_WIN_GLOBAL + KRK_START_MASK, bit)
                               : issue_pair(tb, ctrl, 0, KRK_WIN_GLOBAL + KRK_SCRATCH, serial);
      if (!pair.ok) return;
      uint64_t release = pair.issued + pair.first + kReleaseStarts;
      uint64_t armed = pair.issued + pair.second + kShows;
      tb.check(pair.first == dry.first && pair.second == dry.second,
               "the pair was accepted %llu and %llu cycles after its issue, planned %llu and %llu",
               static_cast<unsigned long long>(pair.first), static_cast<unsigned long long>(pair.second),
               static_cast<unsigned long long>(dry.first), static_cast<unsigned long long>(dry.second));

      // Expect the pulse in the first cycle at or after START_TIME once
      // START_MASK is in force. A pulse before the first start cycle of the
      // release is lost and disarms the bit, which an armed bit would show
      // as a start in that first cycle.
      uint64_t pulse = behind ? std::max(armed, tb.cycle_of_ts(start_time)) : tb.cycle_of_ts(start_time);
      bool starts = pulse >= release;
      tb.progress("%s release, first start cycle %llu, START_MASK from %llu, START_TIME at cycle %llu: %s",
                  behind ? "START_MASK behind the" : "armed", static_cast<unsigned long long>(release),
                  static_cast<unsigned long long>(behind ? armed : release),
                  static_cast<unsigned long long>(tb.cycle_of_ts(start_time)),
                  starts ? ("start in cycle " + std::to_string(pulse)).c_str() : "no start");

      // Check the model against that start, and the chip against the model
      tb.tick(200);
      model::SequencerView view = tb.model.sequencer(kSequencer);
      if (starts) {
        uint64_t cursor = tb.model.ts_at(pulse) + kMarksAdvance;
        tb.check(view.state == KRK_SEQ_DONE && view.cursor == cursor,
                 "model: sequencer %u state %u cursor %llu, expected done at cursor %llu", kSequencer, view.state,
                 static_cast<unsigned long long>(view.cursor), static_cast<unsigned long long>(cursor));
      } else {
        tb.check(view.state == KRK_SEQ_IDLE, "model: sequencer %u state %u, expected idle with its bit disarmed",
                 kSequencer, view.state);
      }
      check_sequencer(tb, kSequencer, behind ? "START_MASK behind the release" : "START_MASK before the release");
    }
  }

  // START_MASK written after the response of the releasing write, with
  // START_TIME passed, starts in the cycle it is in force
  tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_LO, 0);
  tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_HI, 0);
  for (uint64_t gap : {0, 1, 3}) {
    tb.load_program(kSequencer, marks(++serial).words());
    tb.write(ctrl, KRK_SQ_CTRL_SOFT_RESET);
    tb.write(ctrl, 0);
    uint64_t released = tb.last_write_accept() + kReleaseStarts;
    tb.tick(gap);
    tb.write(KRK_WIN_GLOBAL + KRK_START_MASK, bit);
    uint64_t started = tb.last_write_accept() + kShows;
    tb.progress("START_MASK %llu cycles after the release response, first start cycle %llu, start in cycle %llu",
                static_cast<unsigned long long>(gap), static_cast<unsigned long long>(released),
                static_cast<unsigned long long>(started));
    tb.check(started >= released, "START_MASK in force in cycle %llu, before the first start cycle %llu",
             static_cast<unsigned long long>(started), static_cast<unsigned long long>(released));
    wait_stopped(tb, bit, 2000);
    uint64_t cursor = tb.model.ts_at(started) + kMarksAdvance;
    model::SequencerView view = tb.model.sequencer(kSequencer);
    tb.check(view.state == KRK_SEQ_DONE && view.cursor == cursor,
             "model: sequencer %u state %u cursor %llu, expected done at cursor %llu", kSequencer, view.state,
             static_cast<unsigned long long>(view.cursor), static_cast<unsigned long long>(cursor));
    check_sequencer(tb, kSequencer, "START_MASK after the release response");
  }

  // Software reset idling the trigger port one cycle before, on and one
  // cycle after the cycle of a trigger
  for (int delta : {-1, 0, 1}) {
    as::Program program;
    program << as::advance(300) << as::play(kWaveMark, 0x0400 + delta + 1, 0, 0, 4) << as::advance(300)
            << as::play(kWaveMark, 0x0500, 0, 0, 5) << as::halt();
    tb.load_program(kSequencer, program.words());
    uint64_t start_ts = start(tb, bit, 60);
    uint64_t trigger = tb.cycle_of_ts(start_ts + 300);
    PairTiming dry = issue_pair(tb, krk_seq_reg(kSequencer, KRK_SQ_START_PC), 0, KRK_WIN_GLOBAL + KRK_SCRATCH, 0);
    if (!dry.ok) return;
    uint64_t issue = trigger + static_cast<uint64_t>(static_cast<int64_t>(delta)) - kPortIdle - dry.first;
    tb.check(tb.cycle() < issue, "planned reset issue cycle %llu passed", static_cast<unsigned long long>(issue));
    while (tb.cycle() < issue) tb.tick();
    size_t triggers = tb.wavegen.triggers().size();
    PairTiming pair = issue_pair(tb, ctrl, KRK_SQ_CTRL_SOFT_RESET, KRK_WIN_GLOBAL + KRK_SCRATCH, 0);
    if (!pair.ok) return;
    uint64_t idle = pair.issued + pair.first + kPortIdle;
    tb.progress("software reset idles the port from cycle %llu, trigger due in cycle %llu",
                static_cast<unsigned long long>(idle), static_cast<unsigned long long>(trigger));
    tb.tick(400);
    size_t fired = tb.wavegen.triggers().size() - triggers;
    size_t expected = idle > trigger ? 1 : 0;
    tb.check(fired == expected, "%zu triggers with the port idle from cycle %llu and one due in %llu, expected %zu",
             fired, static_cast<unsigned long long>(idle), static_cast<unsigned long long>(trigger), expected);
    check_sequencer(tb, kSequencer, "in the software reset");
    tb.write(ctrl, 0);
  }

  // START in CTRL starts the sequencer in the cycle the write shows
  tb.progress("START written to CTRL");
  tb.load_program(kSequencer, marks(++serial).words());
  PairTiming host_start = issue_pair(tb, ctrl, KRK_SQ_CTRL_START, KRK_WIN_GLOBAL + KRK_SCRATCH, 0);
  if (!host_start.ok) return;
  wait_stopped(tb, bit, 2000);
  uint64_t started = host_start.issued + host_start.first + kShows;
  uint64_t cursor = tb.model.ts_at(started) + kMarksAdvance;
  tb.check(tb.model.sequencer(kSequencer).cursor == cursor, "model: START in CTRL ends at cursor %llu, expected %llu",
           static_cast<unsigned long long>(tb.model.sequencer(kSequencer).cursor),
           static_cast<unsigned long long>(cursor));
  tb.progress("START in CTRL shows in cycle %llu", static_cast<unsigned long long>(started));
  check_sequencer(tb, kSequencer, "START in CTRL");

  // irq_o follows IRQ_ENABLE and IRQ_STATUS from the cycle each write shows
  auto log = std::make_shared<IrqLog>();
  tb.on_cycle([log, &tb](uint64_t cycle) {
    if (log->recording) log->level[cycle] = tb.irq();
  });
  tb.load_program(kSequencer, marks(++serial).words());
  start(tb, bit, 60);
  wait_stopped(tb, bit, 2000);
  tb.tick(20);
  tb.check((tb.model.irq_status() & KRK_IRQ_SEQ_DONE) != 0, "model: SEQ_DONE is not pending after HALT");
  auto expect_edge = [&](uint32_t addr, uint32_t data, bool before, const char* what) {
    log->level.clear();
    log->recording = true;
    PairTiming pair = issue_pair(tb, addr, data, KRK_WIN_GLOBAL + KRK_SCRATCH, 0);
    tb.tick(8);
    log->recording = false;
    if (!pair.ok) return;
    uint64_t shows = pair.issued + pair.first + kShows;
    for (uint64_t cycle = shows - 2; cycle <= shows + 2; ++cycle) {
      bool level = cycle < shows ? before : !before;
      auto found = log->level.find(cycle);
      tb.check(found != log->level.end() && found->second == level, "%s: irq_o %d in cycle %llu, expected %d", what,
               found == log->level.end() ? -1 : static_cast<int>(found->second),
               static_cast<unsigned long long>(cycle), level);
    }
    tb.progress("%s shows at irq_o in cycle %llu", what, static_cast<unsigned long long>(shows));
  };
  expect_edge(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE, KRK_IRQ_SEQ_DONE, false, "IRQ_ENABLE write");
  expect_edge(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_SEQ_DONE, true, "IRQ_STATUS clear");
  tb.axil.set_stall(0.3);

  check_irq(tb);
  check_errors(tb, "start at release");
}

}  // namespace krk::tests

namespace krk::tests {
namespace {

// The timestamp shows LOAD_VALUE in the fourth cycle after the LOAD_NOW write
constexpr uint64_t kLoadNowShows = 4;
constexpr uint64_t kHalfRange = uint64_t{1} << 32;

// Writes LOAD_VALUE and LOAD_NOW and returns the cycle that shows the value
uint64_t load_now(Harness& tb, uint64_t value) {
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW);
  uint64_t shows = tb.last_write_accept() + kLoadNowShows;
  tb.check(tb.model.last_load_cycle() == shows, "model: LOAD_NOW shows in cycle %llu, expected %llu",
           static_cast<unsigned long long>(tb.model.last_load_cycle()), static_cast<unsigned long long>(shows));
  return shows;
}

// Checks that the sequencer ran the marks from a start in cycle started
void expect_marks_from(Harness& tb, uint64_t started, const std::string& what) {
  wait_stopped(tb, 1u << kSequencer, 2000);
  settle(tb, 60);
  uint64_t cursor = tb.model.ts_at(started) + kMarksAdvance;
  model::SequencerView view = tb.model.sequencer(kSequencer);
  tb.check(view.state == KRK_SEQ_DONE && view.cursor == cursor,
           "model, %s: sequencer %u state %u cursor %llu, expected done at cursor %llu", what.c_str(), kSequencer,
           view.state, static_cast<unsigned long long>(view.cursor), static_cast<unsigned long long>(cursor));
  check_sequencer(tb, kSequencer, what);
}

}  // namespace

// START_TIME against the timestamp as an unsigned 64-bit compare: a load
// that lands one cycle short of, on and one cycle past START_TIME, and times
// that a 32-bit serial compare would read the other way round
KRK_TEST(start_time_compare, true) {
  tb.set_watchdog(100000);
  align(tb);
  uint32_t bit = 1u << kSequencer;
  unsigned serial = 0;

  // Load the timestamp around an armed START_TIME
  for (int delta : {-1, 0, 1}) {
    tb.load_program(kSequencer, marks(++serial).words());
    uint64_t start_time = tb.ts() + 100000;
    tb.start_at(bit, start_time);
    uint64_t value = start_time + static_cast<uint64_t>(static_cast<int64_t>(delta));
    uint64_t shows = load_now(tb, value);
    uint64_t started = delta < 0 ? shows + 1 : shows;
    tb.progress("load of START_TIME %+d shows in cycle %llu, start in cycle %llu", delta,
                static_cast<unsigned long long>(shows), static_cast<unsigned long long>(started));
    expect_marks_from(tb, started, "load of START_TIME " + std::to_string(delta));
  }

  // Set START_TIME 2^32 cycles behind and ahead, beyond the low word
  load_now(tb, 5 * kHalfRange + 1000);
  tb.load_program(kSequencer, marks(++serial).words());
  uint64_t behind = tb.ts() + 200 - kHalfRange;
  tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_LO, static_cast<uint32_t>(behind));
  tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_HI, static_cast<uint32_t>(behind >> 32));
  tb.write(KRK_WIN_GLOBAL + KRK_START_MASK, bit);
  uint64_t started = tb.last_write_accept() + kShows;
  tb.progress("START_TIME 2^32 - 200 cycles behind, start in cycle %llu", static_cast<unsigned long long>(started));
  expect_marks_from(tb, started, "START_TIME 2^32 cycles behind");

  uint64_t ahead = tb.ts() - 200 + kHalfRange;
  tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_LO, static_cast<uint32_t>(ahead));
  tb.write(KRK_WIN_GLOBAL + KRK_START_TIME_HI, static_cast<uint32_t>(ahead >> 32));
  tb.write(KRK_WIN_GLOBAL + KRK_START_MASK, bit);
  tb.progress("START_TIME 2^32 - 200 cycles ahead, no start");
  tb.tick(600);
  tb.write(KRK_WIN_GLOBAL + KRK_START_MASK, 0);
  tb.check(tb.model.sequencer(kSequencer).state == KRK_SEQ_DONE, "model: sequencer %u started on a time 2^32 ahead",
           kSequencer);
  check_sequencer(tb, kSequencer, "START_TIME 2^32 cycles ahead");

  check_irq(tb);
  check_errors(tb, "START_TIME compare");
}

}  // namespace krk::tests
