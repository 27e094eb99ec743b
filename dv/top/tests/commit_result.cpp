// COMMIT against a result entering the discriminator

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kChannel = 3;
constexpr unsigned kWindows = 7;
constexpr uint64_t kSpacing = 600;
constexpr uint64_t kLead = 200;
constexpr unsigned kDiscriminatorLatency = 6;

// The readout registers take a write in the second cycle after its accept and
// copy the shadow set at the end of that cycle
constexpr uint64_t kCommitApplies = 3;

// First cycle of each COMMIT's set against the cycle in which its window's
// result enters the discriminator
constexpr int kOffsets[kWindows] = {0, 1, -1, 0, 2, -2, 0};

// Set A is the one of setup_readout, which reads a qubit in state 1 as state 1.
// Set B halves the shift and turns the matrix round, so that the same point
// reads as state 0 with twice the IQ.
void write_shadow(Harness& tb, bool set_b, double scale) {
  auto reg = [&](uint32_t offset) { return krk_readout_reg(kChannel, offset); };
  int16_t diagonal = set_b ? 16384 : -16384;
  tb.write(reg(KRK_RO_SHIFT), set_b ? 20 : 21);
  tb.write(reg(KRK_RO_M00), static_cast<uint16_t>(diagonal));
  tb.write(reg(KRK_RO_M01), 0);
  tb.write(reg(KRK_RO_M10), 0);
  tb.write(reg(KRK_RO_M11), static_cast<uint16_t>(diagonal));
  tb.write(reg(KRK_RO_THRESHOLD0), 0);
  tb.write(reg(KRK_RO_THRESHOLD1), 0);
  tb.write(reg(KRK_RO_MARGIN), static_cast<uint32_t>((set_b ? 0.2 : 0.1) * scale));
}

}  // namespace

KRK_TEST(commit_result, true) {
  tb.set_watchdog(60000);

  // Set up one channel with its qubit in state 1
  setup_readout(tb, kChannel);
  tb.qubits.set_state(kChannel, 1);
  double scale = 96.0 * 400.0;
  align(tb);

  // Build one readout every kSpacing cycles
  as::Program program;
  program << as::advance(kLead);
  for (unsigned n = 0; n < kWindows; ++n) {
    if (n > 0) program << as::advance(kSpacing);
    program << as::play(kWaveReadout, 0x4000) << as::acquire(n, kWindowLength, 0, kWindowOffset);
  }
  program << as::halt();
  tb.load_program(kChannel, program.words());
  uint64_t start_ts = start(tb, 1u << kChannel, 300);
  tb.model.take_results();

  // Commit each window's set so that it is accepted at its offset from the
  // cycle in which the result enters the discriminator
  std::vector<uint64_t> entry(kWindows);
  std::vector<bool> takes_new(kWindows);
  bool set_b = false;
  for (unsigned n = 0; n < kWindows; ++n) {
    uint64_t deadline = start_ts + kLead + n * kSpacing + kWindowOffset;
    entry[n] = tb.cycle_of_ts(deadline) + kWindowLength - 1 + model::kIntegratorOut;
    uint64_t accept = entry[n] + kOffsets[n] - kCommitApplies;

    set_b = !set_b;
    write_shadow(tb, set_b, scale);
    if (tb.cycle() >= accept) tb.fail("window %u: shadow set written too late for its COMMIT", n);

    tb.axil.set_stall(0.0);
    while (tb.cycle() < accept) tb.tick();
    size_t index = tb.axil.issue_write(krk_readout_reg(kChannel, KRK_RO_COMMIT), 1);
    while (!tb.axil.operation(index).done) tb.tick();
    tb.axil.set_stall(0.3);
    tb.check(tb.axil.operation(index).resp == Resp::Okay, "window %u: COMMIT not answered OKAY", n);
    tb.check(tb.last_write_accept() == accept, "window %u: COMMIT accepted in cycle %llu, planned for %llu", n,
             static_cast<unsigned long long>(tb.last_write_accept()), static_cast<unsigned long long>(accept));
    takes_new[n] = kOffsets[n] <= 0;
    tb.progress("window %u: result enters the discriminator in cycle %llu, set %c in force from %+d cycles of it", n,
                static_cast<unsigned long long>(entry[n]), set_b ? 'B' : 'A', kOffsets[n]);
  }
  wait_stopped(tb, 1u << kChannel, 2000);
  settle(tb, 200);

  // Check the model's cycles and sets against the plan, then the design
  // against the model
  std::vector<model::Result> results;
  for (const model::Result& result : tb.model.take_results()) {
    if (result.channel == kChannel) results.push_back(result);
  }
  tb.check(results.size() == kWindows, "model made %zu results, expected %u", results.size(), kWindows);
  bool active_b = false;
  for (unsigned n = 0; n < kWindows && n < results.size(); ++n) {
    const model::Result& result = results[n];
    tb.check(result.serial == n, "result %u has serial %u", n, result.serial);
    tb.check(result.cycle == result.cycle_last && result.cycle == entry[n] + kDiscriminatorLatency,
             "window %u: model result leaves the discriminator in cycle %llu, planned for %llu", n,
             static_cast<unsigned long long>(result.cycle),
             static_cast<unsigned long long>(entry[n] + kDiscriminatorLatency));
    bool committed_b = n % 2 == 0;
    bool previous_b = n > 0 && (n - 1) % 2 == 0;
    active_b = takes_new[n] ? committed_b : previous_b;
    unsigned expected_state = active_b ? 0 : 1;
    tb.check(!result.state_certain || result.state == expected_state,
             "window %u: model state %u, expected %u from set %c", n, result.state, expected_state,
             active_b ? 'B' : 'A');
    tb.check((result.flags & ~result.flags_uncertain & FLAG_ERASURE) == 0, "window %u: model result erased", n);
    tb.info("window %u: %s", n, result.str().c_str());
  }
  check_last_result(tb, kChannel, "after the last COMMIT");
  check_result_count(tb, kChannel);
  check_errors(tb, "commit_result");
}

}  // namespace krk::tests
