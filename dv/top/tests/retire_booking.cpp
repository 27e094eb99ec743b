// Backward load that retires one booking and keeps the other

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kChannel = 8;
constexpr unsigned kWeights = 256;
constexpr uint32_t kRetiredWord = FLAG_ERASURE | FLAG_REFUSED | FLAG_SYNC;

// Deadlines after the booking Y of context A, on the timeline before the load.
// A runs a window that ends at Y and B a newer one that ends three cycles
// later, so that X can book B only because the window of A ends exactly
// three cycles before X.
struct Planned {
  unsigned serial;
  unsigned length;
  int64_t offset;
};
constexpr Planned kRunA{1, 200, -200};
constexpr Planned kRunB{2, 150, -147};
constexpr Planned kKept{3, 64, 0};
constexpr Planned kRetired{4, 64, 3};

// The load shows in the cycle of Y - 1 and puts Y seven cycles and X ten
// cycles after the new timestamp, either side of ACQ_LEAD
constexpr int64_t kLoadShows = -1;
constexpr int64_t kLoadValue = -7;

// Cursor of the pushes, ahead of Y
constexpr uint64_t kCursorLead = 250;

}  // namespace

KRK_TEST(retire_booking, true) {
  tb.set_watchdog(60000);

  // Set up one channel with its qubit in state 1
  setup_readout(tb, kChannel, 400.0, kWeights);
  tb.write(krk_readout_reg(kChannel, KRK_RO_MARGIN), static_cast<uint32_t>(0.1 * 96.0 * 400.0 * 64 / 128));
  tb.write(krk_readout_reg(kChannel, KRK_RO_COMMIT), 1);
  tb.qubits.set_state(kChannel, 1);
  align(tb);

  // Push the four acquires and a readout pulse for Y, then wait for X
  uint64_t start_ts = tb.ts() + 300;
  uint64_t cursor = start_ts + 100;
  uint64_t kept = cursor + kCursorLead;
  auto offset_of = [&](const Planned& window) { return static_cast<unsigned>(kept + window.offset - cursor); };
  as::Program p;
  p << as::advance(static_cast<uint32_t>(cursor - start_ts));
  p << as::play(kWaveReadout, 0x4000, 0, static_cast<unsigned>(kept - kWindowOffset - cursor));
  p << as::acquire(kRunA.serial, kRunA.length, 0, offset_of(kRunA));
  p << as::acquire(kRunB.serial, kRunB.length, 0, offset_of(kRunB));
  p << as::acquire(kKept.serial, kKept.length, 0, offset_of(kKept));
  p << as::acquire(kRetired.serial, kRetired.length, 0, offset_of(kRetired), true, 1);
  p << as::wait(1, 3, 3, 1500) << as::halt();
  tb.load_program(kChannel, p.words());
  tb.start_at(1u << kChannel, start_ts);
  tb.model.take_results();
  tb.model.take_errors();
  tb.progress("windows end at %llu in A and %llu in B, bookings at %llu and %llu",
              static_cast<unsigned long long>(kept + kRunA.offset + kRunA.length),
              static_cast<unsigned long long>(kept + kRunB.offset + kRunB.length),
              static_cast<unsigned long long>(kept), static_cast<unsigned long long>(kept + kRetired.offset));

  // Load backward while both windows integrate and both bookings wait
  uint64_t load_cycle = sync_load_at(tb, kept + kLoadValue, kept + kLoadShows);
  tb.tick(4);
  check_retired_alone(tb, kChannel, kRetired.serial, static_cast<uint32_t>(kept + kRetired.offset), "X");

  wait_stopped(tb, 1u << kChannel, 3000);
  settle(tb, 200);

  // Check the model's results against the plan
  std::vector<model::Result> own =
      take_channel_results(tb, kChannel, {kRunA.serial, kRunB.serial, kKept.serial, kRetired.serial});
  for (size_t n = 0; n < own.size(); ++n) {
    tb.check((own[n].flags & FLAG_SYNC) != 0, "result %zu lacks the sync flag", n);
  }
  if (own.size() == 4) {
    const model::Result& booked = own[2];
    tb.check(booked.open_time == kept && (booked.flags & (FLAG_REFUSED | FLAG_LATE)) == 0,
             "booking Y opens at %llu with flags %s, expected %llu on time",
             static_cast<unsigned long long>(booked.open_time), flags_str(booked.flags).c_str(),
             static_cast<unsigned long long>(kept));
    tb.check(!booked.state_certain || booked.state == 1, "booking Y in state %u, expected 1", booked.state);
    const model::Result& dropped = own[3];
    tb.check(dropped.flags == kRetiredWord && dropped.state == 0 && dropped.i == 0 && dropped.q == 0 &&
                 dropped.open_time == kept + kRetired.offset,
             "retired X is %s", dropped.str().c_str());
  }
  tb.progress("load in cycle %llu retired X and kept Y", static_cast<unsigned long long>(load_cycle));

  // Check the design against the model
  check_sequencer(tb, kChannel, "after the load");
  tb.check(read_reg(tb, kChannel, 3) == (kRetiredWord << 2), "WAIT on X: word 0x%x, expected 0x%x",
           read_reg(tb, kChannel, 3), kRetiredWord << 2);
  check_last_result(tb, kChannel, "after the load");
  check_result_count(tb, kChannel);
  check_errors(tb, "retire_booking");
}

}  // namespace krk::tests
