// Results tested in the cycle of a timestamp load

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kLength = 512;
constexpr unsigned kSerial = 9;
constexpr unsigned kLead = 300;
constexpr unsigned kArmDelay = 100;
constexpr unsigned kFirstWindowLoad = 150;
constexpr unsigned kLoadSpacing = 100;
constexpr unsigned kWaitMargin = 300;
constexpr uint32_t kTimeoutWord = 2u | (FLAG_TIMEOUT << 2);

// Request slot rounds run on sequencer and channel 0, parity rounds on
// sequencer and channel 1, which owns parity unit 0
constexpr unsigned kSlotChannel = 0;
constexpr unsigned kParityChannel = 1;

// A load shows in the cycle in which the result enters the router, where a
// parity unit tests it, one cycle later, when it is on the bus and a request
// slot tests it, or in the cycle after that
enum Place : unsigned { kEntering = 0, kOnBus = 1, kAfterBus = 2 };

struct Round {
  const char* name;
  bool parity;
  // A load between the take and the window's first sample, so that the
  // result has counted one load more than its epoch shows
  bool lead_load;
  unsigned window_loads;
  Place last_load;
  bool filled;
};

// Timeout flag of a WAIT word
bool timed_out(uint32_t word) { return (word & (FLAG_TIMEOUT << 2)) != 0; }

as::Program slot_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000)
    << as::acquire(kSerial, kLength, 0, kWindowOffset, true, 0) << as::advance(kWindowOffset)
    << as::wait(0, 1, 2, kLength + kWaitMargin) << as::halt();
  return p;
}

// The arm waits behind a WAIT on an idle slot, so it issues after a load in
// the acquire's lead and takes the epoch of the window
as::Program parity_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000) << as::acquire(kSerial, kLength, 0, kWindowOffset)
    << as::advance(kWindowOffset) << as::li(2, 1u << kParityChannel) << as::wait(3, 15, 0, kArmDelay)
    << as::arm_parity(0, 0, 2, 0, 0) << as::wait(0, 1, 2, kLength + kWaitMargin) << as::halt();
  return p;
}

void run_round(Harness& tb, const Round& round) {
  tb.progress("%s", round.name);
  unsigned sequencer = round.parity ? kParityChannel : kSlotChannel;
  tb.load_program(sequencer, (round.parity ? parity_program() : slot_program()).words());
  tb.model.take_results();
  unsigned epoch = tb.model.epoch();
  uint64_t start_ts = start(tb, 1u << sequencer, 100);

  // Aim the loads at the lead, the window and the result. Each one loads the
  // value that the timestamp would read anyway, so cycles and timestamps keep
  // their distance.
  uint64_t open_ts = start_ts + kLead + kWindowOffset;
  uint64_t last_sample_ts = open_ts + kLength - 1;
  uint64_t entering_ts = last_sample_ts + model::kDiscriminatorOut;
  if (round.lead_load) sync_load_at(tb, open_ts - 2, open_ts - 2);
  for (unsigned n = 0; n < round.window_loads; ++n) {
    uint64_t ts = open_ts + kFirstWindowLoad + n * kLoadSpacing;
    sync_load_at(tb, ts, ts);
  }
  uint64_t last_ts = entering_ts + round.last_load;
  uint64_t last_cycle = sync_load_at(tb, last_ts, last_ts);

  wait_stopped(tb, 1u << sequencer, kLength + kLead + 2 * kWaitMargin);
  settle(tb, 50);

  // Check that the model put the result where the last load was aimed
  unsigned loads = (round.lead_load ? 1 : 0) + round.window_loads + 1;
  tb.check(tb.model.epoch() == ((epoch + loads) & 3), "%s: model epoch %u after %u loads from %u", round.name,
           tb.model.epoch(), loads, epoch);
  std::vector<model::Result> results = tb.model.take_results();
  unsigned channel = round.parity ? kParityChannel : kSlotChannel;
  bool found = false;
  for (const model::Result& result : results) {
    if (result.channel != channel || result.serial != kSerial) continue;
    found = true;
    uint64_t entering_cycle = last_cycle - round.last_load;
    tb.check(result.cycle == entering_cycle && result.cycle_last == entering_cycle,
             "%s: the model puts the result at the discriminator in cycles %llu to %llu, the load aims at %llu",
             round.name, static_cast<unsigned long long>(result.cycle),
             static_cast<unsigned long long>(result.cycle_last), static_cast<unsigned long long>(entering_cycle));
    tb.check(result.epoch == ((epoch + (round.lead_load ? 1 : 0)) & 3), "%s: model result epoch %u", round.name,
             result.epoch);
  }
  tb.check(found, "%s: the model made no result of serial %u on channel %u", round.name, kSerial, channel);

  // Compare the WAIT word with the outcome that the load count gives
  uint32_t word = read_reg(tb, sequencer, 1);
  if (round.filled) {
    tb.check(!timed_out(word), "%s: WAIT word 0x%x timed out, expected the %s", round.name, word,
             round.parity ? "parity result" : "result");
  } else {
    tb.check(word == kTimeoutWord, "%s: WAIT word 0x%x, expected the timeout word 0x%x", round.name, word,
             kTimeoutWord);
  }
  tb.check(timed_out(tb.model.sequencer(sequencer).regs[1]) != round.filled,
           "%s: the model's WAIT word 0x%x disagrees with the load count", round.name,
           tb.model.sequencer(sequencer).regs[1]);
  tb.progress("%s: WAIT word 0x%x", round.name, word);
  check_sequencer(tb, sequencer, round.name);
  check_result_count(tb, channel);
}

}  // namespace

KRK_TEST(parity_load, true) {
  tb.set_watchdog(120000);
  for (unsigned channel : {kSlotChannel, kParityChannel}) {
    setup_readout(tb, channel, 300.0, kLength);
    QubitConfig qubit = tb.qubits.config(channel);
    qubit.readout_length = kLength + 200;
    tb.qubits.configure(channel, qubit);
    tb.qubits.set_state(channel, 1);
  }
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(0), KRK_RT_PARITY_OWNER_ENABLE | kParityChannel);

  const Round rounds[] = {
      {"request slot, result on the bus at its first load", false, false, 0, kOnBus, true},
      {"request slot, result on the bus at its fourth load", false, false, 3, kOnBus, false},
      {"request slot, result on the bus the cycle before its fourth load", false, false, 3, kAfterBus, true},
      {"parity, member entering at its first load", true, false, 0, kEntering, true},
      {"parity, member entering before its first load, parity result on the bus at it", true, false, 0, kOnBus, true},
      {"parity, parity result on the bus the cycle before its fourth load", true, false, 3, kAfterBus, true},
      {"parity, member entering at its fourth load", true, true, 2, kEntering, false},
      {"parity, member entering before its fourth load, parity result on the bus at it", true, true, 2, kOnBus,
       true},
  };
  for (const Round& round : rounds) run_round(tb, round);

  check_errors(tb, "parity_load");
  check_irq(tb);
}

}  // namespace krk::tests
