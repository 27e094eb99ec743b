// One result per channel per packet

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kLag = 2;

// Full chip: channels 1 to 15 end one window each in cycle L; channel 0
// ends two overlapping windows in L + first and L + first + 2, while the
// packet of the others is on the link
as::Program readout_program(unsigned sequencer, unsigned first) {
  as::Program p;
  p << as::advance(100) << as::play(kWaveReadout, 0x4000);
  if (sequencer == 0) {
    p << as::acquire(3, kWindowLength, 0, kWindowOffset + first)
      << as::acquire(4, kWindowLength, 0, kWindowOffset + first + kLag);
  } else {
    p << as::acquire(5, kWindowLength, 0, kWindowOffset);
  }
  p << as::halt();
  return p;
}

// Drive-only chip: sequencer 0 waits for both results of channel 0, the
// others for the result of their channel
as::Program remote_program(unsigned sequencer, unsigned first) {
  as::Program p;
  p << as::advance(100);
  if (sequencer == 0) {
    p << as::arm(0, as::REMOTE, 0, 3, kWindowOffset + first) << as::arm(1, as::REMOTE, 0, 4, kWindowOffset + first + kLag)
      << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 3, 200) << as::wait(1, 2, 3, 200);
  } else {
    p << as::arm(0, as::REMOTE, sequencer, 5, kWindowOffset) << as::advance(kWindowOffset + kWindowLength)
      << as::wait(0, 1, 3, 200);
  }
  p << as::halt();
  return p;
}

void run(Harness& full, unsigned first, const std::string& what) {
  Harness& drive = full.peer();
  std::vector<unsigned> states(kSequencers);
  for (unsigned s = 0; s < kSequencers; ++s) {
    states[s] = (full.rng()() >> 7) & 1;
    full.qubits.set_state(s, states[s]);
    full.load_program(s, readout_program(s, first).words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    drive.load_program(s, remote_program(s, first).words());
    drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  }
  size_t first_packet = full.link.sent().size();
  start_both(full, kSequencerMask, kSequencerMask);
  wait_both_stopped(full, kSequencerMask, kSequencerMask, 4000);
  settle(full, 100);

  // Both results of channel 0 arrived, each in its own packet
  unsigned packets_with_channel0 = 0;
  for (size_t n = first_packet; n < full.link.sent().size(); ++n) {
    for (uint32_t entry : full.link.sent()[n].entries) {
      if (model::LinkEntry::decode(entry).channel == 0) ++packets_with_channel0;
    }
  }
  full.check(packets_with_channel0 == 2, "%s: channel 0 appears in %u packets, expected 2", what.c_str(),
             packets_with_channel0);
  for (unsigned rd = 1; rd <= 2; ++rd) {
    uint32_t word = read_reg(drive, 0, rd);
    full.check(word == remote_word(states[0]), "%s: result %u of channel 0 gave 0x%x, expected 0x%x", what.c_str(), rd,
               word, remote_word(states[0]));
  }
  for (unsigned s = 1; s < kSequencers; ++s) {
    uint32_t word = read_reg(drive, s, 1);
    full.check(word == remote_word(states[s]), "%s: channel %u gave 0x%x, expected 0x%x", what.c_str(), s, word,
               remote_word(states[s]));
  }
  for (unsigned s = 0; s < kSequencers; ++s) check_drive_sequencer(drive, s, what);
  full.progress("%s: %zu packets, both results of channel 0 reached the remote sequencer", what.c_str(),
                full.link.sent().size() - first_packet);
}

}  // namespace

KRK_TWO_CHIP_TEST(link_packet) {
  Harness& full = tb;
  tb.set_watchdog(100000);
  for (unsigned channel = 0; channel < kChannels; ++channel) setup_readout(full, channel, 120.0);
  align_both(full);
  enable_link(full, kChannelMask);

  // Channel 0's windows end with the others and two cycles later, then
  // both while the packet of the others is being sent
  run(full, 0, "with the others");
  run(full, 4, "during the packet");
  run(full, 8, "during the packet, later");

  check_receiver(full.peer(), "one result per channel");
  check_transmitter(full, "one result per channel");
  check_errors(full.peer(), "drive-only chip");
}

}  // namespace krk::tests
