// A short window inside a long one

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kChannel = kChannels - 2;
constexpr unsigned kLead = 100;
constexpr unsigned kLongLength = kWindowMax;
constexpr unsigned kShortOpen = 200;
constexpr unsigned kLongSerial = 1;
constexpr unsigned kShortSerial = 2;
constexpr unsigned kLongSlot = 0;
constexpr unsigned kShortSlot = 1;
constexpr unsigned kDefaultState = 3;
constexpr uint32_t kSecondTimeout = 60;

// Latency figures of a window that ends after every older one
constexpr unsigned kWaitFigure = 17;
constexpr unsigned kPlayFigure = 26;

// Both windows of one readout, then a WAIT on one of them with its deadline
// timeout cycles after the long window's last sample, a PLAY predicated on
// it at offset cycles after that sample, and a WAIT on the other
struct Plan {
  const char* name;
  unsigned first_slot;
  uint32_t timeout;
  unsigned offset;
  bool filled;
  bool on_time;
};

as::Program readout_program(const Plan& plan, unsigned state) {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000)
    << as::acquire(kLongSerial, kLongLength, 0, kWindowOffset, true, kLongSlot)
    << as::acquire(kShortSerial, kWindowMin, 0, kWindowOffset + kShortOpen, true, kShortSlot)
    << as::advance(kWindowOffset + kLongLength - 1);
  unsigned second_slot = plan.first_slot == kLongSlot ? kShortSlot : kLongSlot;
  p << as::wait(plan.first_slot, 2, kDefaultState, plan.timeout) << as::play_if(2, state, kWaveMark, 0x100, plan.offset)
    << as::wait(second_slot, 3, kDefaultState, kSecondTimeout) << as::halt();
  return p;
}

}  // namespace

KRK_TEST(short_in_long, true) {
  tb.set_watchdog(200000);
  tb.progress("channel %u: a %u-cycle window opened %u cycles into a %u-cycle window", kChannel, kWindowMin,
              kShortOpen, kLongLength);

  // Margin for the short window, flat weights over the whole memory
  setup_readout(tb, kChannel, 400.0, kWindowMin);
  tb.write_weights(kChannel, 0, std::vector<std::complex<int>>(model::kWeightDepth, std::complex<int>(8192, 0)));
  QubitConfig qubit = tb.qubits.config(kChannel);
  qubit.readout_length = kLongLength + 100;
  tb.qubits.configure(kChannel, qubit);
  set_late_fire(tb, kChannel, true);
  align(tb);

  const Plan plans[] = {
      {"long window at its own figures", kLongSlot, kWaitFigure, kPlayFigure, true, true},
      {"short window, deadline at the long result", kShortSlot, kWaitFigure, kPlayFigure + 1, false, false},
      {"short window, deadline one cycle later", kShortSlot, kWaitFigure + 1, kPlayFigure + 1, true, true},
  };
  unsigned round = 0;
  for (const Plan& plan : plans) {
    unsigned state = 1 + round % 2;
    ++round;
    tb.qubits.set_state(kChannel, state);
    tb.load_program(kChannel, readout_program(plan, state).words());
    size_t marks_before = tb.wavegen.on_port(kChannel).size();
    tb.progress("%s: WAIT deadline L + %u, PLAY at L + %u, state %u", plan.name, plan.timeout, plan.offset, state);
    uint64_t start_ts = start(tb, 1u << kChannel);
    wait_stopped(tb, 1u << kChannel, 6000);
    settle(tb, 200);

    // Results of the channel in window order, the long one first
    take_channel_results(tb, kChannel, {kLongSerial, kShortSerial});
    ResultRecord last = tb.read_last_result(kChannel);
    tb.check(last.type == RECORD_RESULT && last.serial == kShortSerial,
             "%s: LAST_RESULT holds serial %u, expected the short window's %u last", plan.name, last.serial,
             kShortSerial);

    // Words of both waits
    uint32_t first = read_reg(tb, kChannel, 2);
    uint32_t second = read_reg(tb, kChannel, 3);
    uint32_t timed_out = kDefaultState | (FLAG_TIMEOUT << 2);
    uint32_t expected = plan.filled ? state : timed_out;
    tb.check(first == expected, "%s: first WAIT word 0x%x, expected 0x%x", plan.name, first, expected);
    tb.check(second == state, "%s: second WAIT word 0x%x, expected state %u", plan.name, second, state);

    // The predicated PLAY, on time, late or not pushed
    uint64_t last_sample = tb.cycle_of_ts(start_ts + kLead + kWindowOffset + kLongLength - 1);
    std::vector<Trigger> port = tb.wavegen.on_port(kChannel);
    std::vector<Trigger> marks;
    for (size_t n = marks_before; n < port.size(); ++n) {
      if (port[n].wave == kWaveMark) marks.push_back(port[n]);
    }
    if (!plan.filled) {
      tb.check(marks.empty(), "%s: %zu marks after a timed-out WAIT", plan.name, marks.size());
    } else if (marks.size() != 1) {
      tb.fail("%s: %zu marks, expected one", plan.name, marks.size());
    } else {
      long long at = static_cast<long long>(marks[0].cycle - last_sample);
      if (plan.on_time) {
        tb.check(at == plan.offset && !marks[0].late, "%s: mark at L + %lld%s, expected L + %u on time", plan.name, at,
                 marks[0].late ? " late" : "", plan.offset);
      } else {
        tb.check(marks[0].late && at > plan.offset, "%s: mark at L + %lld%s, expected late after L + %u", plan.name,
                 at, marks[0].late ? " late" : "", plan.offset);
      }
      tb.progress("%s: mark at L + %lld%s", plan.name, at, marks[0].late ? ", late" : "");
    }
    check_sequencer(tb, kChannel, plan.name);
    check_last_result(tb, kChannel, plan.name);
  }

  // The ring holds each round's results in window order
  std::vector<unsigned> serials;
  for (const Beat& beat : tb.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) != RECORD_RESULT) continue;
    ResultRecord record = decode_result(beat.data());
    if (record.channel == kChannel) serials.push_back(record.serial);
  }
  std::vector<unsigned> expected_serials;
  for (unsigned n = 0; n < std::size(plans); ++n) expected_serials.insert(expected_serials.end(), {kLongSerial, kShortSerial});
  tb.check(serials == expected_serials, "the ring holds %zu results of channel %u, expected %zu in window order",
           serials.size(), kChannel, expected_serials.size());
  check_result_count(tb, kChannel);
  check_errors(tb, "short in long");
  check_irq(tb);
}

}  // namespace krk::tests
