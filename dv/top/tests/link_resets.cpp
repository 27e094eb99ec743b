// Transmitter and receiver software resets in mid-traffic

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 8;
constexpr unsigned kRoundLength = 400;
constexpr unsigned kWaitTimeout = 100;

// Every channel reads out once per round
as::Program readout_program() {
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset)
      << as::advance(kRoundLength);
  }
  p << as::halt();
  return p;
}

as::Program wait_program(unsigned channel) {
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::arm(0, as::REMOTE, channel, round + 1, kWindowOffset) << as::advance(kWindowOffset + kWindowLength)
      << as::wait(0, round + 1, 2, kWaitTimeout) << as::advance(kRoundLength - kWindowOffset - kWindowLength);
  }
  p << as::halt();
  return p;
}

// Cycle of the last sample of a round's windows
uint64_t last_sample(Harness& tb, uint64_t start_ts, unsigned round) {
  return tb.cycle_of_ts(start_ts + 100 + round * kRoundLength + kWindowOffset + kWindowLength - 1);
}

}  // namespace

KRK_TWO_CHIP_TEST(link_resets) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(120000);
  const uint32_t mask = 0xffff;
  for (unsigned channel = 0; channel < kChannels; ++channel) setup_readout(full, channel, 120.0);
  align_both(full);
  enable_link(full, mask);

  for (unsigned s = 0; s < kSequencers; ++s) {
    full.load_program(s, readout_program().words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    drive.load_program(s, wait_program(s).words());
    drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  }
  uint64_t start_ts = start_both(full, mask, mask);

  // Transmitter reset while the packet of round 2 is on the link, released
  // after round 3's results would have left; the first access after the
  // release reads the transmitter's registers
  const unsigned tx_round = 2;
  uint64_t tx_packet = last_sample(full, start_ts, tx_round) + 20;
  while (full.cycle() < tx_packet) full.tick();
  size_t packets_before = full.link.packets_checked();
  full.write(link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE | KRK_LK_TX_CTRL_SOFT_RESET);
  full.progress("transmitter reset asserted");
  while (full.cycle() < last_sample(full, start_ts, tx_round + 1) + 100) full.tick();
  full.write(link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE);
  uint32_t tx_sequence = 0;
  Resp resp = full.read_resp(link_reg(KRK_LK_TX_SEQUENCE), &tx_sequence);
  full.expect_resp(resp, Resp::Okay, "TX_SEQUENCE read in the first cycle after the transmitter reset");
  full.check(tx_sequence == full.model.link_counters().tx_sequence, "TX_SEQUENCE %u after the reset, expected %u",
             tx_sequence, full.model.link_counters().tx_sequence);
  full.progress("transmitter reset released, TX_SEQUENCE %u", tx_sequence);
  full.check(full.link.packets_checked() == packets_before,
             "%llu packets completed while the transmitter was held",
             static_cast<unsigned long long>(full.link.packets_checked() - packets_before));

  // Receiver reset between rounds 5 and 6, and a good packet of the test's
  // own in the first cycle after its release, which must be taken with no
  // gap because the receiver has no expectation
  const unsigned rx_round = 5;
  while (full.cycle() < last_sample(full, start_ts, rx_round) + 120) full.tick();
  drive.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE | KRK_LK_RX_CTRL_SOFT_RESET);
  drive.progress("receiver reset asserted");
  full.tick(20);
  uint32_t gaps_before = drive.model.link_counters().gaps;
  drive.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  model::LinkEntry entry;
  entry.channel = 15;
  entry.serial = 15;
  entry.state = 1;
  entry.open_low = static_cast<unsigned>(drive.ts() - 300) & model::kLinkTimeMask;
  full.bench().channel().inject_packet(model::link_packet(0x4321, {entry}));
  uint32_t rx_count = 0;
  resp = drive.read_resp(link_reg(KRK_LK_RX_PACKET_COUNT), &rx_count);
  drive.expect_resp(resp, Resp::Okay, "RX_PACKET_COUNT read in the first cycle after the receiver reset");
  full.tick(20);
  std::optional<model::RemoteRelease> kept = drive.model.kept_remote(15);
  drive.check(kept && kept->sequence == 0x4321, "the model did not take the packet sent after the receiver reset");
  drive.check(drive.model.link_counters().gaps == gaps_before, "the first packet after the receiver reset was a gap");
  drive.progress("receiver reset released, packet 0x4321 taken");

  wait_both_stopped(full, mask, mask, 8000);
  settle(full, 200);

  // Rounds whose results were lost time out with the default; the others
  // carry their remote result
  for (unsigned s = 0; s < kSequencers; ++s) {
    for (unsigned round = 0; round < kRounds; ++round) {
      uint32_t word = read_reg(drive, s, round + 1);
      uint32_t flags = word >> 2;
      bool timeout = (flags & FLAG_TIMEOUT) && (word & 3) == 2;
      bool remote = (flags & FLAG_REMOTE) && !(flags & FLAG_TIMEOUT);
      drive.check(timeout || remote, "sequencer %u round %u: result word 0x%x is neither remote nor a flagged default",
                  s, round, word);
      if (round != tx_round && round != tx_round + 1 && round != rx_round + 1) {
        drive.check(remote, "sequencer %u round %u: result word 0x%x, expected a remote result", s, round, word);
      }
    }
    check_drive_sequencer(drive, s, "resets");
  }
  check_receiver(drive, "resets");
  check_errors(drive, "drive-only chip");
  check_errors(full, "full chip");
}

}  // namespace krk::tests
