// A link packet lost during an active-reset loop

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 6;
constexpr unsigned kRoundLength = 400;
constexpr unsigned kCarrierLag = 20;
constexpr unsigned kWaitTimeout = 100;
constexpr unsigned kFlipOffset = 60;

// Full chip, sequencer 0: one readout of qubit 0 per round. Sequencer 1
// reads qubit 1 twenty cycles later, so that a second packet follows each
// one of channel 0.
as::Program readout_program(unsigned lag) {
  as::Program p;
  p << as::advance(100 + lag);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset)
      << as::advance(kRoundLength);
  }
  p << as::halt();
  return p;
}

// Drive-only chip, sequencer 0: the active-reset loop on the remote result,
// X when it is state 1, one register per round
as::Program reset_program() {
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    unsigned rd = round + 1;
    p << as::arm(0, as::REMOTE, 0, round + 1, kWindowOffset) << as::advance(kWindowOffset + kWindowLength)
      << as::wait(0, rd, 0, kWaitTimeout) << as::play_if(rd, 1, kWaveX, 0x7fff, kFlipOffset)
      << as::advance(kRoundLength - kWindowOffset - kWindowLength);
  }
  p << as::halt();
  return p;
}

}  // namespace

KRK_TWO_CHIP_TEST(link_loss) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(100000);
  setup_readout(full, 0);
  setup_readout(full, 1);
  align_both(full);
  enable_link(full, 0x3);

  // Packets alternate between channels 0 and 1; lose channel 0's in round 2
  const unsigned lost_round = 2;
  full.bench().channel().drop_packet(2 * lost_round);

  // Qubit 0 starts each round in a drawn state, set before its readout
  // The hook outlives this function, so it owns its state
  auto states = std::make_shared<std::vector<unsigned>>(kRounds);
  auto before = std::make_shared<std::vector<unsigned>>(kRounds);
  for (unsigned round = 0; round < kRounds; ++round) (*states)[round] = (full.rng()() >> 9) & 1;
  (*states)[0] = 1;
  (*states)[lost_round] = 1;
  full.load_program(0, readout_program(0).words());
  full.load_program(1, readout_program(kCarrierLag).words());
  drive.load_program(0, reset_program().words());
  for (unsigned s = 0; s < 2; ++s) full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  drive.write(krk_seq_reg(0, KRK_SQ_START_PC), 0);

  uint64_t start_ts = full.ts() + 300;
  full.on_cycle([&full, before, states, start_ts](uint64_t) {
    if (!full.model.ts_known()) return;
    uint64_t now = full.ts();
    for (unsigned round = 0; round < kRounds; ++round) {
      uint64_t readout = start_ts + 100 + round * kRoundLength;
      if (now == readout - 10) {
        // A lost round leaves the qubit as it was, so keep what it has
        if (round == lost_round + 1) (*states)[round] = full.qubits.state(0);
        full.qubits.set_state(0, (*states)[round]);
        (*before)[round] = (*states)[round];
      }
    }
  });
  full.start_at(0x3, start_ts);
  drive.start_at(0x1, start_ts);
  full.run_until_ts(start_ts + 1);
  wait_both_stopped(full, 0x3, 0x1, 8000);
  settle(full, 200);

  // Each round used its result, except the lost one, which timed out with
  // the gap flag and left the loop running
  for (unsigned round = 0; round < kRounds; ++round) {
    uint32_t word = read_reg(drive, 0, round + 1);
    uint32_t expected = round == lost_round ? (FLAG_TIMEOUT | FLAG_LINK_GAP) << 2 : remote_word((*before)[round]);
    full.check(word == expected, "round %u: result word 0x%x, expected 0x%x", round, word, expected);
  }
  full.check(full.qubits.state(0) == 0, "qubit 0 ends in state %u", full.qubits.state(0));
  check_drive_sequencer(drive, 0, "active reset");
  check_receiver(drive, "active reset");
  check_transmitter(full, "active reset");
  check_errors(drive, "drive-only chip");
  uint32_t gaps = drive.read(link_reg(KRK_LK_RX_GAP_COUNT));
  full.check(gaps == 1, "RX_GAP_COUNT %u, expected 1", gaps);
  full.progress("round %u lost: timeout default with the link_gap flag, %u rounds done", lost_round, kRounds);
}

}  // namespace krk::tests
