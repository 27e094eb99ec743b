// Random packet loss, corruption and delay on the link

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 80;
constexpr unsigned kRoundLength = 300;
constexpr unsigned kChannels = 4;
constexpr unsigned kWaitTimeout = 100;
constexpr unsigned kWaveZero = 0x2b0;
constexpr unsigned kWaveOne = 0x2b1;

as::Program readout_program() {
  as::Program p;
  p << as::li(1, kRounds) << as::advance(100);
  p.label("round") << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
                   << as::advance(kRoundLength);
  p.emit(as::dbnz(1, 0), "round");
  p << as::halt();
  return p;
}

// A mark per result state, none on a timeout with the default state 3
as::Program remote_program(unsigned channel) {
  as::Program p;
  p << as::li(1, kRounds) << as::advance(100);
  p.label("round") << as::arm(0, as::REMOTE, channel, 1, kWindowOffset) << as::advance(kWindowOffset + kWindowLength)
                   << as::wait(0, 2, 3, kWaitTimeout) << as::play_if(2, 0, kWaveZero, 0x100, 60)
                   << as::play_if(2, 1, kWaveOne, 0x100, 60)
                   << as::advance(kRoundLength - kWindowOffset - kWindowLength);
  p.emit(as::dbnz(1, 0), "round");
  p << as::halt();
  return p;
}

}  // namespace

KRK_TWO_CHIP_TEST(link_random) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);
  const uint32_t mask = (1u << kChannels) - 1;
  for (unsigned channel = 0; channel < kChannels; ++channel) setup_readout(full, channel);
  align_both(full);
  enable_link(full, mask);

  // Rates far above the requirement's 1e-3, so that a short run meets
  // every fault many times
  LinkChannel& channel = full.bench().channel();
  channel.set_drop_probability(0.04);
  channel.set_flip_probability(0.04);
  channel.set_truncate_probability(0.04);
  channel.set_idle_probability(0.1, 3);

  for (unsigned s = 0; s < kChannels; ++s) {
    full.load_program(s, readout_program().words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    drive.load_program(s, remote_program(s).words());
    drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  }

  // A fresh state for every qubit before each readout
  uint64_t start_ts = full.ts() + 300;
  full.on_cycle([&full, start_ts](uint64_t) {
    if (!full.model.ts_known()) return;
    uint64_t now = full.ts();
    if (now < start_ts + 90 || (now - start_ts - 90) % kRoundLength != 0) return;
    for (unsigned s = 0; s < kChannels; ++s) full.qubits.set_state(s, (full.rng()() >> 13) & 1);
  });
  full.start_at(mask, start_ts);
  drive.start_at(mask, start_ts);
  full.run_until_ts(start_ts + 1);
  wait_both_stopped(full, mask, mask, kRounds * kRoundLength + 4000);
  settle(full, 200);

  // Every mark on the drive-only chip matched the model, which uses only
  // the packets that arrived intact
  unsigned faults[7] = {};
  for (const ChannelPacket& packet : channel.packets()) ++faults[packet.fault.kind];
  size_t marks = 0;
  for (const Trigger& trigger : drive.wavegen.triggers()) marks += trigger.wave == kWaveZero || trigger.wave == kWaveOne;
  full.progress("%u packets: %u dropped, %u bit flips, %u truncated, %u delayed; %zu results used out of %u",
                channel.packets_seen(), faults[LinkFault::Drop], faults[LinkFault::FlipBit],
                faults[LinkFault::Truncate], faults[LinkFault::IdleBefore], marks, kRounds * kChannels);
  for (unsigned s = 0; s < kChannels; ++s) check_drive_sequencer(drive, s, "random faults");
  check_receiver(drive, "random faults");
  check_transmitter(full, "random faults");
  check_errors(drive, "drive-only chip");
}

}  // namespace krk::tests
