// Backward load that retires a waiting run window and keeps its booking

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kChannel = 5;
constexpr unsigned kWeights = 1024;
constexpr uint32_t kRetiredWord = FLAG_ERASURE | FLAG_REFUSED | FLAG_SYNC;
constexpr uint64_t kHalfRange = uint64_t{1} << 31;
constexpr uint64_t kResultAfterLast = 9;
constexpr uint64_t kSampleDelay = 6;

// Deadlines after T on the timeline before the first load. P and E run one
// after the other in context A and the long window O in B. E finishes first
// and its result waits behind the result of O. R books A behind E and K
// books A behind R.
struct Planned {
  unsigned serial;
  unsigned length;
  uint64_t offset;
};
constexpr Planned kFirst{1, 48, 0};
constexpr Planned kLong{2, 1024, 10};
constexpr Planned kEnded{3, 48, 48};
constexpr Planned kRun{4, 48, 1040};
constexpr Planned kBooked{5, 48, 1240};

// A forward load after E has finished brings the deadline of R 228 cycles
// closer, so R waits for the result of O while K is taken on time
constexpr uint64_t kJumpShows = 200;
constexpr uint64_t kJump = 228;

// The second load shows 10 cycles after K is due and leaves R 24 cycles
// short of 2^31 ahead of the new timestamp, so that K lies 176 cycles past
// 2^31 ahead and counts as reached for that many cycles
constexpr uint64_t kLoadShows = 1250;
constexpr uint64_t kRunShort = 24;

// Cursor of the pushes, ahead of T
constexpr uint64_t kCursorLead = 200;

}  // namespace

KRK_TEST(retire_run_booking, true) {
  tb.set_watchdog(60000);

  // Set up one channel with its qubit in state 1, aligned above 2^32
  setup_readout(tb, kChannel, 400.0, kWeights);
  tb.write(krk_readout_reg(kChannel, KRK_RO_MARGIN), static_cast<uint32_t>(0.1 * 96.0 * 400.0 * 48 / 128));
  tb.write(krk_readout_reg(kChannel, KRK_RO_COMMIT), 1);
  tb.qubits.set_state(kChannel, 1);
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
    p << as::acquire(window.serial, window.length, 0, offset_of(window));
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
  tb.check(tb.cycle_of_ts(t + kBooked.offset) < long_last,
           "K is due in cycle %llu, after the last sample of O in cycle %llu",
           static_cast<unsigned long long>(tb.cycle_of_ts(t + kBooked.offset)),
           static_cast<unsigned long long>(long_last));

  // Load backward while R waits in the run slot of A and K is booked behind it
  uint64_t loaded = run_deadline + kRunShort - kHalfRange;
  uint64_t load_cycle = sync_load_at(tb, loaded, t + kLoadShows);
  tb.check(static_cast<uint32_t>(run_deadline - loaded) == kHalfRange - kRunShort &&
               static_cast<uint32_t>(booked_deadline - loaded) >= kHalfRange,
           "R lies 0x%08x and K 0x%08x cycles after the new timestamp",
           static_cast<uint32_t>(run_deadline - loaded), static_cast<uint32_t>(booked_deadline - loaded));
  tb.tick(4);
  check_retired_alone(tb, kChannel, kRun.serial, static_cast<uint32_t>(run_deadline), "R");

  wait_stopped(tb, 1u << kChannel, 3000);
  settle(tb, 400);

  // Check the model's results against the plan
  const Planned planned[] = {kFirst, kLong, kEnded, kRun, kBooked};
  std::vector<model::Result> own =
      take_channel_results(tb, kChannel, {kFirst.serial, kLong.serial, kEnded.serial, kRun.serial, kBooked.serial});
  if (own.size() == 5) {
    const uint64_t open_mask = (uint64_t{1} << 40) - 1;
    for (size_t n : {size_t{0}, size_t{2}}) {
      uint64_t opens = t + planned[n].offset;
      tb.check((own[n].flags & (FLAG_SYNC | FLAG_LATE | FLAG_REFUSED)) == 0 && own[n].open_time == opens,
               "result %zu opens at %llu with flags %s, expected %llu with no load", n,
               static_cast<unsigned long long>(own[n].open_time), flags_str(own[n].flags).c_str(),
               static_cast<unsigned long long>(opens));
      tb.check(!own[n].state_certain || own[n].state == 1, "result %zu in state %u, expected 1", n, own[n].state);
    }
    tb.check((own[1].flags & FLAG_SYNC) != 0 && (own[1].flags & FLAG_REFUSED) == 0,
             "O straddles both loads but has flags %s", flags_str(own[1].flags).c_str());

    const model::Result& dropped = own[3];
    tb.check(dropped.flags == kRetiredWord && dropped.flags_uncertain == 0 && dropped.state == 0 && dropped.i == 0 &&
                 dropped.q == 0 && (dropped.open_time & open_mask) == (run_deadline & open_mask) &&
                 dropped.epoch == (tb.model.epoch() + 3) % 4,
             "retired R is %s", dropped.str().c_str());

    // K opens on the sample that reaches the integrator as E leaves, right
    // behind O, and that sample already carries the new timestamp
    const model::Result& booked = own[4];
    uint64_t opens = loaded + (long_last + kResultAfterLast + 1 - kSampleDelay - load_cycle);
    tb.check((booked.flags & (FLAG_REFUSED | FLAG_LATE | FLAG_SYNC)) == (FLAG_LATE | FLAG_SYNC) &&
                 booked.open_time == opens && booked.open_time_slack == 0 && booked.epoch == tb.model.epoch(),
             "booking K opens at %llu in epoch %u with flags %s, expected %llu late in epoch %u",
             static_cast<unsigned long long>(booked.open_time), booked.epoch, flags_str(booked.flags).c_str(),
             static_cast<unsigned long long>(opens), tb.model.epoch());
  }
  tb.progress("load in cycle %llu retired R and kept K", static_cast<unsigned long long>(load_cycle));

  // Check the design against the model
  check_sequencer(tb, kChannel, "after the load");
  check_last_result(tb, kChannel, "after the load");
  check_result_count(tb, kChannel);
  check_errors(tb, "retire_run_booking");
}

}  // namespace krk::tests
