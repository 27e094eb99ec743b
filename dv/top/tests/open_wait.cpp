// Booked window behind a held result

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kExactChannel = 4;
constexpr unsigned kRefusedChannel = 6;
constexpr unsigned kWeights = 512;
constexpr uint64_t kLead = 200;
constexpr uint64_t kSampleDelay = 6;
constexpr uint64_t kDiscriminatorLatency = 6;

struct Planned {
  unsigned serial;
  unsigned length;
  uint64_t offset;  // deadline after T
};

// A long window in context A, a short one in B that ends first and waits
// behind it, a booking of A right after the long window and a booking of B
// exactly three cycles later. On the refused channel a refused acquire sits
// between the two first windows. Its result leaves between theirs, so the
// short result reaches the head a cycle later and the booking of B waits for
// it and opens late.
constexpr Planned kLong{1, 400, 0};
constexpr Planned kRefused{2, 40, 10};
constexpr Planned kShort{3, 64, 100};
constexpr Planned kBookA{4, 64, 400};
constexpr Planned kBookB{5, 64, 403};

as::Program program(bool refused) {
  as::Program p;

  // Push every acquire from one cursor
  auto push = [&](const Planned& window) {
    p << as::acquire(window.serial, window.length, 0, static_cast<unsigned>(kWindowOffset + window.offset));
  };
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000);
  push(kLong);
  if (refused) push(kRefused);
  push(kShort);
  push(kBookA);
  p << as::play(kWaveReadout, 0x4000, 0, static_cast<unsigned>(kBookB.offset));
  push(kBookB);
  p << as::halt();
  return p;
}

}  // namespace

KRK_TEST(open_wait, true) {
  tb.set_watchdog(60000);

  // Set up both channels with a margin for the short windows
  for (unsigned channel : {kExactChannel, kRefusedChannel}) {
    setup_readout(tb, channel, 400.0, kWeights);
    tb.write(krk_readout_reg(channel, KRK_RO_MARGIN), static_cast<uint32_t>(0.1 * 96.0 * 400.0 * 64 / 128));
    tb.write(krk_readout_reg(channel, KRK_RO_COMMIT), 1);
    tb.qubits.set_state(channel, 1);
  }
  align(tb);

  // Start both channels together, the long window opening at T
  tb.load_program(kExactChannel, program(false).words());
  tb.load_program(kRefusedChannel, program(true).words());
  uint32_t mask = (1u << kExactChannel) | (1u << kRefusedChannel);
  uint64_t start_ts = tb.ts() + 300;
  uint64_t t = start_ts + kLead + kWindowOffset;
  tb.model.take_results();
  tb.progress("long windows open at %llu, the bookings of B at %llu", static_cast<unsigned long long>(t),
              static_cast<unsigned long long>(t + kBookB.offset));
  tb.start_at(mask, start_ts);
  tb.run_until_ts(t + kBookB.offset + 300);
  wait_stopped(tb, mask, 2000);
  settle(tb, 200);

  // Check the model's results against the plan: one per acquire in acquire
  // order, the booking of B on time behind the long window, and one cycle late
  // behind the refused result
  std::vector<model::Result> results = tb.model.take_results();
  for (unsigned channel : {kExactChannel, kRefusedChannel}) {
    bool refused = channel == kRefusedChannel;
    std::vector<unsigned> expected_serials = {kLong.serial, kShort.serial, kBookA.serial, kBookB.serial};
    if (refused) expected_serials.insert(expected_serials.begin() + 1, kRefused.serial);
    std::vector<model::Result> own;
    for (const model::Result& result : results) {
      if (result.channel == channel) own.push_back(result);
    }
    tb.check(own.size() == expected_serials.size(), "channel %u: model made %zu results, expected %zu", channel,
             own.size(), expected_serials.size());
    for (size_t n = 0; n < own.size() && n < expected_serials.size(); ++n) {
      tb.check(own[n].serial == expected_serials[n], "channel %u: result %zu has serial %u, expected %u", channel, n,
               own[n].serial, expected_serials[n]);
      tb.info("channel %u: %s", channel, own[n].str().c_str());
    }
    if (own.size() != expected_serials.size()) continue;

    const model::Result& booked = own.back();
    uint64_t deadline = t + kBookB.offset;
    uint64_t opens = refused ? deadline + 1 : deadline;
    tb.check(booked.open_time == opens && booked.open_time_slack == 0,
             "channel %u: booking of B opens at %llu, expected %llu", channel,
             static_cast<unsigned long long>(booked.open_time), static_cast<unsigned long long>(opens));
    tb.check(((booked.flags & FLAG_LATE) != 0) == refused && (booked.flags_uncertain & FLAG_LATE) == 0,
             "channel %u: booking of B has flags %s", channel, flags_str(booked.flags).c_str());

    // The short window's result leaves the integrator in the cycle the
    // booking's first sample reaches it
    const model::Result& held = own[own.size() - 3];
    uint64_t leaves = held.cycle - kDiscriminatorLatency;
    uint64_t first_sample = tb.cycle_of_ts(opens) + kSampleDelay;
    tb.check(held.serial == kShort.serial && held.cycle == held.cycle_last && leaves == first_sample,
             "channel %u: held result leaves the integrator in cycle %llu, the booking opens in cycle %llu", channel,
             static_cast<unsigned long long>(leaves), static_cast<unsigned long long>(first_sample));
    tb.progress("channel %u: booking of B opens at T + %llu%s", channel,
                static_cast<unsigned long long>(booked.open_time - t), refused ? " with the late flag" : "");
  }

  // Check the design against the model
  for (unsigned channel : {kExactChannel, kRefusedChannel}) {
    check_last_result(tb, channel, "after the bookings");
    check_result_count(tb, channel);
  }
  check_errors(tb, "open_wait");
}

}  // namespace krk::tests
