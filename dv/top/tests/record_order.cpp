// Every window reaches the host ring once, in window order per channel

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

// Random overlapping windows on all sixteen channels, then the ring against
// the model
void run_windows(Harness& tb, RingReader& ring, const std::string& what, unsigned pairs) {
  uint64_t windows = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    WindowPlan plan;
    plan.length = 48 + 2 * static_cast<unsigned>(tb.rng()() % 25);
    plan.pairs = pairs;
    plan.step = plan.length + static_cast<unsigned>(tb.rng()() % 40);
    plan.jitter = 30;
    tb.load_program(s, window_program(tb, plan).words());
    windows += 2 * pairs;
  }
  tb.progress("%s: %llu windows on sixteen channels", what.c_str(), static_cast<unsigned long long>(windows));
  start(tb, kSequencerMask, 200);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 40000);

  model::RecordModel::Rules rules;
  model::RecordModel::Counts counts = ring.check(what, rules);
  tb.check(counts.local_expected == windows, "%s: the model made %llu results for %llu windows", what.c_str(),
           static_cast<unsigned long long>(counts.local_expected), static_cast<unsigned long long>(windows));
  tb.check(counts.local_matched == windows, "%s: %llu of %llu results reached the ring", what.c_str(),
           static_cast<unsigned long long>(counts.local_matched), static_cast<unsigned long long>(windows));
  ring.check_registers(what);
}

}  // namespace

KRK_TEST(record_order, true) {
  tb.set_watchdog(600000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, 96);
  align(tb);

  // Random ready and response delays, data after its address
  tb.dma_memory.set_stall(0.4, 0.4);
  tb.dma_memory.set_response_delay(0, 24);
  tb.dma_memory.set_data_lead(0);
  RingSetup setup;
  setup.size = 128;
  setup.coalesce_count = 6;
  setup.coalesce_timer = 150;
  ring.setup(setup);
  run_windows(tb, ring, "random backpressure", 12);

  // Data may lead its address, responses come late
  tb.dma_memory.set_stall(0.7, 0.1);
  tb.dma_memory.set_data_lead(32);
  tb.dma_memory.set_response_delay(20, 60);
  run_windows(tb, ring, "leading data and late responses", 12);

  for (unsigned channel = 0; channel < kChannels; ++channel) check_result_count(tb, channel);
  tb.progress("host woke %llu times for %llu records", static_cast<unsigned long long>(ring.wakes()),
              static_cast<unsigned long long>(ring.read_count()));
}

}  // namespace krk::tests
