// Backward timestamp load with windows open, held and queued

#include "common.h"

namespace krk::tests {
namespace {

constexpr uint64_t kJumpBack = 1000000;
constexpr uint64_t kLoadNowShows = 4;
constexpr double kAmplitude = 400.0;
constexpr uint32_t kRetiredWord = FLAG_ERASURE | FLAG_REFUSED | FLAG_SYNC;

// Builds a program against absolute timestamps by tracking the cursor
class Timeline {
 public:
  Timeline(uint64_t start, unsigned origin = 0) : program(origin), cursor_(start) {}

  Timeline& at(uint64_t time) {
    if (time < cursor_) throw std::runtime_error("timeline runs backward");
    if (time > cursor_) program << as::advance(static_cast<uint32_t>(time - cursor_));
    cursor_ = time;
    return *this;
  }
  uint64_t cursor() const { return cursor_; }
  uint32_t until(uint64_t time) const { return static_cast<uint32_t>(time - cursor_); }

  // Window opening at deadline, pushed from the current cursor
  Timeline& acquire(unsigned serial, unsigned length, uint64_t deadline, unsigned id = 0, int slot = -1) {
    as::Acquire a;
    a.serial = serial;
    a.length = length;
    a.id = id;
    a.offset = static_cast<unsigned>(deadline - cursor_);
    a.arm_enable = slot >= 0;
    a.arm_slot = slot < 0 ? 0 : static_cast<unsigned>(slot);
    program << as::acquire(a);
    return *this;
  }

  as::Program program;

 private:
  uint64_t cursor_;
};

// The design's timestamp against the model's, bracketed by the read and
// widened by slack
void check_time(Harness& tb, const std::string& what, uint64_t slack = 0) {
  uint64_t before = tb.ts() - slack;
  uint64_t value = tb.read(KRK_WIN_TIMEBASE + KRK_TB_TIME_LO);
  value |= uint64_t{tb.read(KRK_WIN_TIMEBASE + KRK_TB_TIME_HI)} << 32;
  uint64_t after = tb.ts() + slack;
  tb.check(value >= before && value <= after, "%s: TIME reads %llu, expected %llu to %llu", what.c_str(),
           static_cast<unsigned long long>(value), static_cast<unsigned long long>(before),
           static_cast<unsigned long long>(after));
}

// Error records against the model. After the forward load the latest
// record carries a timestamp of the backward timeline, so only its fields
// are compared then.
void check_counts(Harness& tb, const std::string& what, bool recent = true) {
  for (unsigned channel = 0; channel < 4; ++channel) check_result_count(tb, channel);
  if (recent) {
    check_errors(tb, what);
    return;
  }
  uint32_t count = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT) + tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.check(count == tb.model.error_count(), "%s: %u error records, expected %llu", what.c_str(), count,
           static_cast<unsigned long long>(tb.model.error_count()));
  std::vector<model::ExpectedError> candidates = tb.model.last_error_candidates();
  if (candidates.empty()) return;
  ErrorRecord observed = tb.read_last_error();
  bool same = false;
  for (const model::ExpectedError& expected : candidates) {
    same |= observed.source == expected.source && observed.cause == expected.cause &&
            ((observed.detail ^ expected.detail) & expected.detail_mask & kErrorDetailMask) == 0;
  }
  tb.check(same, "%s: LAST_ERROR is %s, expected %s", what.c_str(), observed.str().c_str(),
           candidates.back().str().c_str());
}

// Measure with the qubit in state 1 on every channel of mask and expect a
// clean state 1, to show the channels work after the loads
void measure_clean(Harness& tb, uint32_t mask) {
  for (unsigned channel = 0; channel < 4; ++channel) {
    if (!((mask >> channel) & 1)) continue;
    tb.qubits.set_state(channel, 1);
    as::Program p(256);
    p << as::advance(100) << as::play(kWaveReadout, 0x4000)
      << as::acquire(9, kWindowLength, 0, kWindowOffset, true, 0) << as::advance(kWindowOffset + kWindowLength)
      << as::wait(0, 10, 3, 60) << as::halt();
    tb.load_program(channel, p.words(), p.origin());
    tb.write(krk_seq_reg(channel, KRK_SQ_START_PC), p.origin());
  }
  start(tb, mask);
  wait_stopped(tb, mask, 4000);
  settle(tb, 100);
  for (unsigned channel = 0; channel < 4; ++channel) {
    if (!((mask >> channel) & 1)) continue;
    uint32_t word = read_reg(tb, channel, 10);
    tb.check(word == 1, "channel %u after the loads: word 0x%x, expected state 1 with no flags", channel, word);
    check_last_result(tb, channel, "after the loads");
  }
}

}  // namespace

KRK_TEST(load_backward, true) {
  tb.set_watchdog(400000);
  const unsigned weights[4] = {1024, 512, 640, 128};
  for (unsigned channel = 0; channel < 4; ++channel) {
    setup_readout(tb, channel, kAmplitude, weights[channel]);
    QubitConfig qubit = tb.qubits.config(channel);
    qubit.readout_length = 2400;
    tb.qubits.configure(channel, qubit);

    // Margin for the short final windows
    double scale = 96.0 * kAmplitude * kWindowLength / 128.0;
    tb.write(krk_readout_reg(channel, KRK_RO_MARGIN), static_cast<uint32_t>(0.1 * scale));
    tb.write(krk_readout_reg(channel, KRK_RO_COMMIT), 1);
    tb.qubits.set_state(channel, 1);
  }
  align(tb);

  // Plan around timestamp X, where the load will come
  uint64_t start_ts = tb.ts() + 2500;
  uint64_t x = start_ts + 1200;
  uint64_t forward_value = x + 50;

  // Channel 0: a 1,024-cycle window open at the load, one held in the idle
  // context B and one still queued, which the host flushes
  Timeline s0(start_ts);
  s0.at(x - 560).program << as::play(kWaveReadout, 0x4000);
  s0.acquire(1, 1024, x - 520);
  s0.at(x - 400).acquire(2, 64, x + 5, 0, 1).acquire(3, 64, x + 704, 30);
  s0.program << as::wait(1, 2, 3, s0.until(x + 2000)) << as::halt();

  // Channel 1: two windows open, a third booked behind the first, a fourth
  // queued that leaves after both loads
  Timeline s1(start_ts);
  s1.at(x - 360).program << as::play(kWaveReadout, 0x4000);
  s1.acquire(1, 302, x - 300).acquire(2, 500, x - 200).acquire(3, 100, x + 5, 0, 2).acquire(4, 100, x + 600, 44, 3);
  s1.program << as::wait(2, 3, 3, s1.until(x + 2000)) << as::wait(3, 4, 3, s1.until(x + 1000)) << as::halt();

  // Channel 2: a window open at the load, and a trigger and an acquire
  // queued that the host cancels by identifier
  Timeline s2(start_ts);
  s2.at(x - 360).program << as::play(kWaveReadout, 0x4000);
  s2.acquire(1, 600, x - 300).acquire(2, 64, x + 660, 8, 1);
  s2.program << as::play(0x222, 0x1234, 0, static_cast<unsigned>(x + 650 - s2.cursor()), 7)
             << as::wait(1, 2, 3, s2.until(x + 1500)) << as::halt();

  // Channel 3: a periodic trigger chain that spans the load and is cancelled
  // after it, and a one-shot trigger that fires after the forward load
  Timeline s3(start_ts);
  s3.program << as::li(5, 96);
  s3.at(x - 300);
  as::Play chain;
  chain.wave = 0x230;
  chain.amplitude = 0x0f0f;
  chain.id = 20;
  chain.period_reg = 5;
  chain.offset = 10;
  s3.program << as::play(chain) << as::play(0x231, 0x0e0e, 0, 800, 21);
  s3.program << as::wait(0, 1, 0, s3.until(x + 300)) << as::cancel(20, false, true) << as::halt();

  const Timeline* programs[4] = {&s0, &s1, &s2, &s3};
  for (unsigned s = 0; s < 4; ++s) tb.load_program(s, programs[s]->program.words());
  tb.progress("four sequencers start at %llu, load planned at %llu", static_cast<unsigned long long>(start_ts),
              static_cast<unsigned long long>(x));
  tb.start_at(0xf, start_ts);

  // Backward load of a million cycles while the windows integrate
  tb.run_until_ts(start_ts + 1);
  tb.model.take_errors();
  uint64_t back = sync_load_at(tb, x - kJumpBack, x);
  tb.tick(20);
  uint64_t retired = 0;
  for (const model::ExpectedError& record : tb.model.take_errors()) {
    if (record.source >= SOURCE_INTEGRATOR && record.cause == 0x61) ++retired;
  }
  tb.check(retired == 2, "model retired %llu acquires, the plan retires two", static_cast<unsigned long long>(retired));

  // Flush channel 0's queued acquire and cancel channel 2's events
  tb.write(krk_seq_reg(0, KRK_SQ_QUEUE_FLUSH), KRK_SQ_QUEUE_FLUSH_ACQUIRE);
  tb.write(krk_seq_reg(2, KRK_SQ_QUEUE_CANCEL), KRK_SQ_QUEUE_CANCEL_TRIGGER | 7);
  tb.write(krk_seq_reg(2, KRK_SQ_QUEUE_CANCEL), KRK_SQ_QUEUE_CANCEL_ACQUIRE | 8);
  check_time(tb, "after the backward load");

  // Every window open or held at the load yields its result once the
  // longest one ends, and the waits on the retired ones return
  tb.wait_until([&] { return tb.cycle() > back + 560; }, 1000, "the open windows to end");
  wait_stopped(tb, 0x1, 200);
  check_counts(tb, "after the backward load");
  check_sequencer(tb, 0, "retired in context B");
  tb.check(read_reg(tb, 0, 2) == (kRetiredWord << 2), "channel 0 retired window: word 0x%x, expected 0x%x",
           read_reg(tb, 0, 2), kRetiredWord << 2);
  tb.check(read_reg(tb, 1, 3) == (kRetiredWord << 2), "channel 1 retired booking: word 0x%x, expected 0x%x",
           read_reg(tb, 1, 3), kRetiredWord << 2);
  check_last_result(tb, 0, "channel 0 after the backward load");
  check_last_result(tb, 2, "channel 2 window open at the load");
  check_time(tb, "before the forward load");

  // Forward load that brings the queued deadlines back within reach
  sync_load_at(tb, forward_value, tb.ts() + 200);
  check_time(tb, "after the forward load");
  tb.run_until_ts(x + 1600);
  wait_stopped(tb, 0xf, 2000);
  settle(tb, 200);
  for (unsigned s = 0; s < 4; ++s) check_sequencer(tb, s, "after the forward load");
  check_last_result(tb, 1, "channel 1 acquire queued over both loads");
  check_counts(tb, "after the forward load", false);
  tb.check(tb.wavegen.count(2) == 1, "channel 2: %zu triggers, expected only the readout", tb.wavegen.count(2));

  // The channels measure cleanly again
  tb.progress("clean measurement on every channel");
  measure_clean(tb, 0xf);
  check_counts(tb, "load_backward", false);

  // A backward LOAD_NOW on an idle chip, which the model places by the
  // write's accept cycle. A masked start on the new timeline then fires a
  // trigger whose cycle the scoreboard holds exactly.
  unsigned epoch = tb.model.epoch();
  uint64_t value = tb.ts() - kJumpBack;
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_LOAD_NOW);
  uint64_t accepted = tb.last_write_accept();
  tb.check(tb.model.last_load_cycle() == accepted + kLoadNowShows,
           "LOAD_NOW accepted in cycle %llu, but the model loads in cycle %llu",
           static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(tb.model.last_load_cycle()));
  tb.progress("LOAD_NOW accepted in cycle %llu shows %llu in cycle %llu", static_cast<unsigned long long>(accepted),
              static_cast<unsigned long long>(value), static_cast<unsigned long long>(accepted + kLoadNowShows));
  check_time(tb, "after LOAD_NOW");
  tb.expect_read(KRK_WIN_TIMEBASE + KRK_TB_EPOCH, (epoch + 1) & 3, 3, "EPOCH after LOAD_NOW");
  as::Program probe;
  probe << as::play(kWaveMark, 0x0abc, 0, 20) << as::halt();
  tb.load_program(15, probe.words());
  uint64_t probe_ts = start(tb, 1u << 15);
  tb.run_until_ts(probe_ts + 40);
  std::vector<Trigger> marks = tb.wavegen.on_port(15);
  uint64_t due = accepted + kLoadNowShows + (probe_ts + 20 - value);
  tb.check(!marks.empty() && marks.back().cycle == due, "trigger after LOAD_NOW in cycle %llu, expected in cycle %llu",
           marks.empty() ? 0ull : static_cast<unsigned long long>(marks.back().cycle),
           static_cast<unsigned long long>(due));
  align(tb);
  measure_clean(tb, 0x3);
  check_counts(tb, "load_backward", false);
  check_irq(tb);
}

}  // namespace krk::tests
