// Parity and waits on the upper channels

#include "format.h"

namespace krk::tests {
namespace {

constexpr unsigned kUpperCount = kChannels < 16 ? kChannels / 2 : 8;
constexpr unsigned kUpper = kChannels - kUpperCount;
constexpr uint32_t kUpperMask = ((1u << kUpperCount) - 1) << kUpper;
constexpr unsigned kLead = 100;
constexpr unsigned kSecondReadout = 320;
constexpr unsigned kXPulse = 300;
constexpr uint32_t kOwnerTimeout = 1500;
constexpr unsigned kDefaultState = 3;
constexpr unsigned kFirstRemoteSerial = 8;
constexpr unsigned kSecondRemoteSerial = 9;
constexpr unsigned kRemoteDelay = 60;

// Owners of the parity units, all below the upper channels
constexpr unsigned kLocalOwner = 1;
constexpr unsigned kArmer = 2;
constexpr unsigned kMixedOwner = 3;

// Channels that the single ARMs name
constexpr unsigned kLowUpper = kUpper;
constexpr unsigned kHighUpper = kChannels - 1;
constexpr unsigned kThirdUpper = kUpper + 3;
constexpr unsigned kSixthUpper = kUpper + 6;

// Upper sequencer: a readout of serial 1, an X pulse, a readout of serial 2,
// each acquire arming its own slot, then both waits
as::Program upper_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000)
    << as::acquire(1, kWindowLength, 0, kWindowOffset, true, 0) << as::advance(kXPulse) << as::play(kWaveX, 0x7fff)
    << as::advance(kSecondReadout - kXPulse) << as::play(kWaveReadout, 0x4000)
    << as::acquire(2, kWindowLength, 0, kWindowOffset, true, 1) << as::advance(kWindowOffset + kWindowLength + 20)
    << as::wait(0, 1, kDefaultState, 100) << as::wait(1, 2, kDefaultState, 100) << as::halt();
  return p;
}

// Unit 0 over the local upper channels, unit 1 over the remote ones, and
// single ARMs of a local and a remote upper channel
as::Program local_owner_program() {
  as::Program p;
  p << as::advance(kLead) << as::li(2, kUpperMask) << as::li(5, kUpperMask)
    << as::arm_parity(0, 0, 2, 0, static_cast<int16_t>(kWindowOffset))
    << as::arm_parity(1, 1, 0, 5, static_cast<int16_t>(kWindowOffset))
    << as::arm(2, as::LOCAL, kThirdUpper, 2, kWindowOffset)
    << as::arm(3, as::REMOTE, kSixthUpper, kSecondRemoteSerial, kWindowOffset);
  for (unsigned slot = 0; slot < 4; ++slot) p << as::wait(slot, 6 + slot, kDefaultState, kOwnerTimeout);
  p << as::halt();
  return p;
}

// Local and remote ARMs of the lowest and highest upper channel, one of
// each serial
as::Program armer_program() {
  as::Program p;
  p << as::advance(kLead) << as::arm(0, as::LOCAL, kLowUpper, 1, kWindowOffset)
    << as::arm(1, as::LOCAL, kHighUpper, 2, kWindowOffset)
    << as::arm(2, as::REMOTE, kLowUpper, kFirstRemoteSerial, kWindowOffset)
    << as::arm(3, as::REMOTE, kHighUpper, kSecondRemoteSerial, kWindowOffset);
  for (unsigned slot = 0; slot < 4; ++slot) p << as::wait(slot, 6 + slot, kDefaultState, kOwnerTimeout);
  p << as::halt();
  return p;
}

// Unit 2 over both masks, unit 3 over the highest local and the lowest
// remote upper channel
as::Program mixed_owner_program() {
  as::Program p;
  p << as::advance(kLead) << as::li(2, kUpperMask) << as::li(3, kUpperMask) << as::li(4, 1u << kHighUpper)
    << as::li(5, 1u << kLowUpper) << as::arm_parity(2, 0, 2, 3, static_cast<int16_t>(kWindowOffset))
    << as::arm_parity(3, 1, 4, 5, static_cast<int16_t>(kWindowOffset));
  for (unsigned slot = 0; slot < 2; ++slot) p << as::wait(slot, 6 + slot, kDefaultState, kOwnerTimeout);
  p << as::halt();
  return p;
}

uint32_t parity_word(unsigned ones, bool remote) { return (ones & 1) | (remote ? FLAG_REMOTE << 2 : 0); }

}  // namespace

KRK_TEST(wide_parity, true) {
  tb.set_watchdog(200000);
  tb.progress("parity and waits on channels %u to %u of %u", kUpper, kChannels - 1, kChannels);
  for (unsigned channel = kUpper; channel < kChannels; ++channel) setup_readout(tb, channel, 300.0);
  align(tb);
  tb.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  const unsigned owners[4] = {kLocalOwner, kLocalOwner, kMixedOwner, kMixedOwner};
  for (unsigned unit = 0; unit < 4; ++unit) {
    tb.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(unit), KRK_RT_PARITY_OWNER_ENABLE | owners[unit]);
  }

  // States of the first local readout and of both remote packets
  std::vector<unsigned> local(kChannels);
  std::vector<unsigned> first_remote(kChannels);
  std::vector<unsigned> second_remote(kChannels);
  unsigned local_ones = 0;
  unsigned remote_ones = 0;
  for (unsigned channel = kUpper; channel < kChannels; ++channel) {
    local[channel] = (tb.rng()() >> 11) & 1;
    first_remote[channel] = (tb.rng()() >> 13) & 1;
    second_remote[channel] = first_remote[channel] ^ 1;
    local_ones += local[channel];
    remote_ones += first_remote[channel];
    tb.qubits.set_state(channel, local[channel]);
    tb.load_program(channel, upper_program().words());
  }
  tb.load_program(kLocalOwner, local_owner_program().words());
  tb.load_program(kArmer, armer_program().words());
  tb.load_program(kMixedOwner, mixed_owner_program().words());
  uint32_t started = kUpperMask | (1u << kLocalOwner) | (1u << kArmer) | (1u << kMixedOwner);
  uint64_t start_ts = start(tb, started);

  // Two packets of the upper channels, the second with other serials and
  // the opposite states
  run_to(tb, start_ts + kLead + kWindowOffset + kRemoteDelay);
  for (unsigned packet = 0; packet < 2; ++packet) {
    std::vector<uint32_t> entries;
    for (unsigned channel = kUpper; channel < kChannels; ++channel) {
      LinkResult result;
      result.channel = channel;
      result.serial = packet == 0 ? kFirstRemoteSerial : kSecondRemoteSerial;
      result.state = packet == 0 ? first_remote[channel] : second_remote[channel];
      result.open = start_ts + kLead + kWindowOffset + 10 + 20 * packet;
      entries.push_back(entry_word(result));
    }
    send_link_words(tb, link_words(static_cast<uint16_t>(packet), kFormatVersion, entries));
  }
  tb.progress("two packets of remote results of channels %u to %u sent", kUpper, kChannels - 1);
  wait_stopped(tb, started, 8000);
  settle(tb, 300);

  // Own waits of the upper sequencers, one result of each serial
  for (unsigned channel = kUpper; channel < kChannels; ++channel) {
    uint32_t first = read_reg(tb, channel, 1);
    uint32_t second = read_reg(tb, channel, 2);
    tb.check(first == local[channel] && second == (local[channel] ^ 1),
             "channel %u: waits gave 0x%x and 0x%x, expected states %u and %u", channel, first, second, local[channel],
             local[channel] ^ 1);
    check_sequencer(tb, channel, "upper sequencer");
    check_last_result(tb, channel, "upper channel");
    check_result_count(tb, channel);
    ResultRecord last = tb.read_last_result(channel);
    tb.check(last.type == RECORD_RESULT && last.channel == channel && last.serial == 2,
             "channel %u: LAST_RESULT %s, expected serial 2 of its own channel", channel, last.str().c_str());
  }

  // Words of the parity units and of the single ARMs
  struct Expected {
    unsigned sequencer;
    unsigned slot;
    const char* name;
    uint32_t word;
  };
  const Expected expected[] = {
      {kLocalOwner, 0, "unit 0, local upper channels", parity_word(local_ones, false)},
      {kLocalOwner, 1, "unit 1, remote upper channels", parity_word(remote_ones, true)},
      {kLocalOwner, 2, "ARM of a local upper channel, serial 2", local[kThirdUpper] ^ 1},
      {kLocalOwner, 3, "ARM of a remote upper channel, second packet", remote_word(second_remote[kSixthUpper])},
      {kArmer, 0, "ARM of the lowest local upper channel, serial 1", local[kLowUpper]},
      {kArmer, 1, "ARM of the highest local upper channel, serial 2", local[kHighUpper] ^ 1},
      {kArmer, 2, "ARM of the lowest remote upper channel, first packet", remote_word(first_remote[kLowUpper])},
      {kArmer, 3, "ARM of the highest remote upper channel, second packet",
       remote_word(second_remote[kHighUpper])},
      {kMixedOwner, 0, "unit 2, local and remote upper channels", parity_word(local_ones + remote_ones, true)},
      {kMixedOwner, 1, "unit 3, highest local and lowest remote upper channel",
       parity_word(local[kHighUpper] + first_remote[kLowUpper], true)},
  };
  for (const Expected& e : expected) {
    uint32_t word = read_reg(tb, e.sequencer, 6 + e.slot);
    tb.check(word == e.word, "sequencer %u slot %u, %s: word 0x%x, expected 0x%x", e.sequencer, e.slot, e.name, word,
             e.word);
    tb.progress("sequencer %u slot %u, %s: word 0x%x", e.sequencer, e.slot, e.name, word);
  }
  for (unsigned s : {kLocalOwner, kArmer, kMixedOwner}) check_sequencer(tb, s, "armer");
  check_receiver(tb, "wide parity");
  check_errors(tb, "wide parity");
  check_irq(tb);
}

}  // namespace krk::tests
