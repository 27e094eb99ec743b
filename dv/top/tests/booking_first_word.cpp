// Booking that waits for its first weight word after a retired run window

#include <memory>
#include <random>

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kChannel = 5;
constexpr unsigned kWeights = 1024;
constexpr uint32_t kRetiredWord = FLAG_ERASURE | FLAG_REFUSED | FLAG_SYNC;
constexpr uint64_t kHalfRange = uint64_t{1} << 31;
constexpr uint64_t kResultAfterLast = 9;
constexpr uint64_t kSampleDelay = 6;
constexpr unsigned kSlotA = 2;
constexpr int kWeightLimit = 8000;

// Deadlines after T on the timeline before the first load. P and E run one
// after the other in context A and the long window O in B. E finishes first
// and its result waits behind the result of O. R books A behind E and K
// books A behind R. Each window reads its own weights, so a window that
// opens on the word of another gives another IQ.
struct Planned {
  unsigned serial;
  unsigned length;
  unsigned base;
  uint64_t offset;
};
constexpr Planned kFirst{1, 48, 0, 0};
constexpr Planned kLong{2, 1024, 0, 10};
constexpr Planned kEnded{3, 48, 128, 48};
constexpr Planned kRun{4, 48, 512, 1040};
constexpr Planned kBooked{5, 48, 768, 1240};

// A forward load after E has finished brings the deadline of R 228 cycles
// closer, so R waits for the result of O while K is taken on time
constexpr uint64_t kJumpShows = 200;
constexpr uint64_t kJump = 228;

// The backward load leaves R 24 cycles short of 2^31 ahead of the new
// timestamp, so R is retired and K, which lies past 2^31, is kept as reached
constexpr uint64_t kRunShort = 24;
constexpr uint64_t kCursorLead = 200;

// Finds cycle 0 of the first-word slots from a raw capture taken before any
// load, with every lane carrying six bits of the port cycle and its parity
uint64_t measure_word_origin(Harness& tb) {
  tb.converter.set_source([](uint64_t cycle, unsigned feedline, AdcCycle& adc) {
    adc.valid = true;
    adc.overrange = 0;
    for (unsigned k = 0; k < 6; ++k) {
      adc.sample[k] = static_cast<int16_t>(((cycle >> (6 * k)) & 63) | ((cycle & 1) << 6) | (feedline << 7));
    }
  });
  tb.write(KRK_WIN_CAPTURE + KRK_CAP_CTRL, KRK_CAP_CTRL_START);
  tb.wait_until([&] { return (tb.read(KRK_WIN_CAPTURE + KRK_CAP_STATUS) & KRK_CAP_STATUS_DONE) != 0; }, 4000,
                "capture done");
  tb.converter.set_source(nullptr);

  uint64_t start_ts = tb.read(KRK_WIN_CAPTURE + KRK_CAP_START_TIME_LO);
  start_ts |= uint64_t{tb.read(KRK_WIN_CAPTURE + KRK_CAP_START_TIME_HI)} << 32;
  unsigned __int128 bits = 0;
  for (unsigned w = 0; w < 3; ++w) {
    bits |= static_cast<unsigned __int128>(tb.read(KRK_CAPTURE_ADDR(0, w))) << (32 * w);
  }

  // Rebuild the port cycle of entry 0 from its lanes
  uint64_t low = 0;
  unsigned parities = 0;
  for (unsigned k = 0; k < 6; ++k) {
    unsigned sample = static_cast<unsigned>(bits >> (12 * k)) & 0xfff;
    low |= uint64_t{sample & 63} << (6 * k);
    parities |= ((sample >> 6) & 1) << k;
  }
  bool parity_ok = parities == ((low & 1) ? 0x3fu : 0u);
  const uint64_t span = uint64_t{1} << 36;
  uint64_t now = tb.cycle();
  uint64_t entry_cycle = (now & ~(span - 1)) | low;
  if (entry_cycle > now) entry_cycle -= span;
  tb.check(parity_ok && now - entry_cycle < 8000, "capture entry 0 decodes to port cycle %llu in cycle %llu",
           static_cast<unsigned long long>(entry_cycle), static_cast<unsigned long long>(now));
  uint64_t origin = entry_cycle - start_ts;
  tb.progress("capture entry 0 holds port cycle %llu at timestamp %llu, so slot cycle 0 is port cycle %llu",
              static_cast<unsigned long long>(entry_cycle), static_cast<unsigned long long>(start_ts),
              static_cast<unsigned long long>(origin));
  return origin;
}

}  // namespace

KRK_TEST(booking_first_word, true) {
  tb.set_watchdog(80000);

  // Measure the slot phase before the first load
  uint64_t origin = measure_word_origin(tb);
  tb.model.set_first_word_origin(origin);

  // Drive loud noise on both feedlines for the rest of the test, so that a
  // window on another window's first word is far off in IQ
  auto noise = std::make_shared<std::mt19937_64>(tb.rng()());
  tb.converter.set_source([noise](uint64_t, unsigned, AdcCycle& adc) {
    adc.valid = true;
    adc.overrange = 0;
    for (auto& sample : adc.sample) sample = static_cast<int16_t>(static_cast<int>((*noise)() % 3001) - 1500);
  });

  // Set up one channel with distinct weights, aligned above 2^32
  setup_readout(tb, kChannel, 400.0, kWeights);
  std::vector<std::complex<int>> weights(kWeights);
  std::uniform_int_distribution<int> weight(-kWeightLimit, kWeightLimit);
  for (auto& w : weights) w = std::complex<int>(weight(tb.rng()), weight(tb.rng()));
  tb.write_weights(kChannel, 0, weights);
  tb.write(krk_readout_reg(kChannel, KRK_RO_SHIFT), 18);
  tb.write(krk_readout_reg(kChannel, KRK_RO_MARGIN), 0);
  tb.write(krk_readout_reg(kChannel, KRK_RO_COMMIT), 1);
  align(tb, kAlignValue + (uint64_t{1} << 32));

  // Push the five acquires and a readout pulse over P and E
  uint64_t start_ts = tb.ts() + 300;
  uint64_t cursor = start_ts + 100;
  uint64_t t = cursor + kCursorLead;
  auto offset_of = [&](const Planned& window) { return static_cast<unsigned>(t + window.offset - cursor); };
  as::Program p;
  p << as::advance(static_cast<uint32_t>(cursor - start_ts));
  p << as::play(kWaveReadout, 0x4000, 0, static_cast<unsigned>(t - kWindowOffset - cursor));
  for (const Planned& window : {kFirst, kLong, kEnded, kRun, kBooked}) {
    p << as::acquire(window.serial, window.length, window.base, offset_of(window));
  }
  p << as::halt();
  tb.load_program(kChannel, p.words());
  tb.start_at(1u << kChannel, start_ts);
  tb.model.take_results();
  tb.model.take_errors();
  uint64_t run_deadline = t + kRun.offset;
  uint64_t booked_deadline = t + kBooked.offset;
  tb.progress("P opens at T = %llu, R is due at %llu and K at %llu", static_cast<unsigned long long>(t),
              static_cast<unsigned long long>(run_deadline), static_cast<unsigned long long>(booked_deadline));

  // Jump forward after E has finished, while O integrates
  uint64_t long_first = tb.cycle_of_ts(t + kLong.offset);
  uint64_t long_last = long_first + kLong.length - 1;
  sync_load_at(tb, t + kJumpShows + kJump, t + kJumpShows);
  tb.check(tb.cycle_of_ts(booked_deadline) < long_last,
           "K is due in cycle %llu, after the last sample of O in cycle %llu",
           static_cast<unsigned long long>(tb.cycle_of_ts(booked_deadline)),
           static_cast<unsigned long long>(long_last));

  // E is at the head of the order store from cycle X, where R would open.
  // The load goes in the first cycle L from X - 6 on whose first A slot
  // after it is L + 5, so R is retired before it opens and K waits for its
  // word from X to L + 7.
  uint64_t head = long_last + kResultAfterLast + 1;
  uint64_t load_cycle = head - kSampleDelay;
  while (((load_cycle + 5 - origin) & 3) != kSlotA) ++load_cycle;
  uint64_t read_cycle = load_cycle + 2;
  while (((read_cycle - origin) & 3) != kSlotA) ++read_cycle;
  uint64_t open_cycle = std::max(head, read_cycle + 2) - kSampleDelay;
  tb.progress("E heads the order store in cycle %llu, load in cycle %llu, K's word is read in cycle %llu",
              static_cast<unsigned long long>(head), static_cast<unsigned long long>(load_cycle),
              static_cast<unsigned long long>(read_cycle));

  // Load backward while R waits in the run slot of A and K is booked behind it
  uint64_t loaded = run_deadline + kRunShort - kHalfRange;
  uint64_t shows_ts = tb.ts() + (load_cycle - tb.cycle());
  tb.check(sync_load_at(tb, loaded, shows_ts) == load_cycle, "the load did not show in cycle %llu",
           static_cast<unsigned long long>(load_cycle));
  tb.tick(4);
  check_retired_alone(tb, kChannel, kRun.serial, static_cast<uint32_t>(run_deadline), "R");

  wait_stopped(tb, 1u << kChannel, 3000);
  settle(tb, 400);

  // Check the model's results against the plan
  std::vector<model::Result> own =
      take_channel_results(tb, kChannel, {kFirst.serial, kLong.serial, kEnded.serial, kRun.serial, kBooked.serial});
  if (own.size() == 5) {
    const uint64_t open_mask = (uint64_t{1} << 40) - 1;
    const model::Result& dropped = own[3];
    tb.check(dropped.flags == kRetiredWord && dropped.state == 0 && dropped.i == 0 && dropped.q == 0 &&
                 (dropped.open_time & open_mask) == (run_deadline & open_mask),
             "retired R is %s", dropped.str().c_str());

    // K opens on the first sample that reaches the integrator once its word
    // is held, late and flagged, with its sums known
    const model::Result& booked = own[4];
    uint64_t opens = loaded + (open_cycle - load_cycle);
    tb.check((booked.flags & (FLAG_REFUSED | FLAG_LATE | FLAG_SYNC)) == (FLAG_LATE | FLAG_SYNC) &&
                 booked.open_time == opens && booked.open_time_slack == 0 && booked.iq_checked,
             "model opens K at %llu with flags %s, expected %llu late with its IQ known",
             static_cast<unsigned long long>(booked.open_time), flags_str(booked.flags).c_str(),
             static_cast<unsigned long long>(opens));

    // Check K at the design's LAST_RESULT against the model
    ResultRecord observed = tb.read_last_result(kChannel);
    std::string why;
    tb.check(observed.serial == kBooked.serial && tb.scoreboard.compare(observed, booked, &why),
             "LAST_RESULT(%u) is %s, the model gives %s (%s)", kChannel, observed.str().c_str(),
             booked.str().c_str(), why.c_str());
    tb.progress("K opened at %llu with IQ (%d, %d), the model gives %llu with (%lld, %lld)",
                static_cast<unsigned long long>(observed.open_time), observed.i, observed.q,
                static_cast<unsigned long long>(booked.open_time), static_cast<long long>(booked.i),
                static_cast<long long>(booked.q));
  }

  // Check the design against the model
  check_sequencer(tb, kChannel, "after the load");
  check_last_result(tb, kChannel, "after the load");
  check_result_count(tb, kChannel);
  check_errors(tb, "booking_first_word");
}

}  // namespace krk::tests
