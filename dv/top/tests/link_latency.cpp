// Last sample to a conditional trigger across the link

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kLinkTarget = 64;
constexpr unsigned kWaitTimeout = 120;
constexpr unsigned kSecondWindowLag = 2;

// Full chip: a readout with one window, or two windows ending two cycles
// apart, on the sequencer's own channel
as::Program readout_program(unsigned windows) {
  as::Program p;
  p << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset);
  if (windows == 2) p << as::acquire(2, kWindowLength, 0, kWindowOffset + kSecondWindowLag);
  p << as::halt();
  return p;
}

// Drive-only chip: wait for each remote result, then a PLAY predicated on it
// with its deadline one cycle after the last sample, so that it fires late
// at once and shows the path
as::Program remote_program(unsigned channel, unsigned windows, unsigned state) {
  as::Program p;
  p << as::advance(100) << as::arm(0, as::REMOTE, channel, 1, kWindowOffset);
  if (windows == 2) p << as::arm(1, as::REMOTE, channel, 2, kWindowOffset + kSecondWindowLag);
  p << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 3, kWaitTimeout)
    << as::play_if(1, state, kWaveMark, 0x100, 0);
  if (windows == 2) {
    p << as::advance(kSecondWindowLag) << as::wait(1, 2, 3, kWaitTimeout) << as::play_if(2, state, kWaveMark, 0x200, 0);
  }
  p << as::halt();
  return p;
}

// Runs one round on the channels of mask and returns the worst latency
unsigned run(Harness& full, uint32_t mask, unsigned windows, const std::string& what) {
  Harness& drive = full.peer();
  std::vector<unsigned> states(kSequencers);
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((mask >> s) & 1)) continue;
    states[s] = (full.rng()() >> 5) & 1;
    full.qubits.set_state(s, states[s]);
    full.load_program(s, readout_program(windows).words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    drive.load_program(s, remote_program(s, windows, states[s]).words());
    drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    set_late_fire(drive, s, true);
  }
  size_t first_trigger = drive.wavegen.triggers().size();
  size_t first_packet = full.link.sent().size();
  uint64_t start_ts = start_both(full, mask, mask);
  wait_both_stopped(full, mask, mask, 4000);
  settle(full, 100);

  // Last sample of each window, then its mark on the drive-only chip
  uint64_t last_sample = full.cycle_of_ts(start_ts + 100 + kWindowOffset + kWindowLength - 1);
  unsigned worst = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((mask >> s) & 1)) continue;
    std::vector<Trigger> marks;
    for (size_t n = first_trigger; n < drive.wavegen.triggers().size(); ++n) {
      const Trigger& trigger = drive.wavegen.triggers()[n];
      if (trigger.port == s && trigger.wave == kWaveMark) marks.push_back(trigger);
    }
    if (marks.size() != windows) {
      full.fail("%s: drive-only sequencer %u fired %zu conditional triggers, expected %u", what.c_str(), s,
                marks.size(), windows);
      continue;
    }
    for (unsigned w = 0; w < windows; ++w) {
      uint64_t last = last_sample + w * kSecondWindowLag;
      unsigned latency = static_cast<unsigned>(marks[w].cycle - last);
      worst = std::max(worst, latency);
      full.check(marks[w].late, "%s: sequencer %u trigger due at L + 1 was not flagged late", what.c_str(), s);
    }
    uint32_t word = read_reg(drive, s, 1);
    full.check(word == remote_word(states[s]), "%s: sequencer %u result word 0x%x, expected 0x%x", what.c_str(), s,
               word, remote_word(states[s]));
  }
  size_t packets = full.link.sent().size() - first_packet;
  full.progress("%s: %zu packets, last sample to remote conditional trigger %u cycles, target %u, margin %d",
                what.c_str(), packets, worst, kLinkTarget, static_cast<int>(kLinkTarget) - static_cast<int>(worst));
  full.check(worst <= kLinkTarget, "%s: link path latency %u cycles exceeds the target of %u", what.c_str(), worst,
             kLinkTarget);
  for (unsigned s = 0; s < kSequencers; ++s) {
    if ((mask >> s) & 1) check_drive_sequencer(drive, s, what);
  }
  return worst;
}

// Drive-only chip: the conditional trigger at the first deadline that the
// specification gives for its packet, L + 40 for a predicated PLAY and
// L + 43 for a BRANCH and a PLAY at its target in the first, six more in the
// second
as::Program on_time_program(unsigned channel, unsigned state, bool branch) {
  as::Program p;
  p << as::advance(100) << as::arm(0, as::REMOTE, channel, 1, kWindowOffset)
    << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 3, kWaitTimeout);
  if (branch) {
    p.emit(as::branch_mask(true, 1, 3, state, 0), "mark");
    p << as::halt();
    p.label("mark") << as::play(kWaveMark, 0x300, 0, link_on_time(channel, true) - 1);
  } else {
    p << as::play_if(1, state, kWaveMark, 0x300, link_on_time(channel, false) - 1);
  }
  p << as::halt();
  return p;
}

void run_on_time(Harness& full, bool branch, const std::string& what) {
  Harness& drive = full.peer();
  std::vector<unsigned> states(kSequencers);
  for (unsigned s = 0; s < kSequencers; ++s) {
    states[s] = (full.rng()() >> 5) & 1;
    full.qubits.set_state(s, states[s]);
    full.load_program(s, readout_program(1).words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    drive.load_program(s, on_time_program(s, states[s], branch).words());
    drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    set_late_fire(drive, s, true);
  }
  size_t first_trigger = drive.wavegen.triggers().size();
  uint64_t start_ts = start_both(full, kSequencerMask, kSequencerMask);
  wait_both_stopped(full, kSequencerMask, kSequencerMask, 4000);
  settle(full, 100);

  uint64_t last_sample = full.cycle_of_ts(start_ts + 100 + kWindowOffset + kWindowLength - 1);
  unsigned on_time = 0;
  for (size_t n = first_trigger; n < drive.wavegen.triggers().size(); ++n) {
    const Trigger& trigger = drive.wavegen.triggers()[n];
    if (trigger.wave != kWaveMark) continue;
    unsigned expected = link_on_time(trigger.port, branch);
    bool ok = trigger.cycle == last_sample + expected && !trigger.late;
    on_time += ok;
    full.check(ok, "%s: sequencer %u trigger at L + %lld%s, expected L + %u on time", what.c_str(), trigger.port,
               static_cast<long long>(trigger.cycle - last_sample), trigger.late ? " late" : "", expected);
  }
  full.check(on_time == kSequencers, "%s: %u of %u conditional triggers on time", what.c_str(), on_time, kSequencers);
  full.progress("%s: %u conditional triggers on time", what.c_str(), on_time);
}

}  // namespace

KRK_TWO_CHIP_TEST(link_latency) {
  Harness& full = tb;
  tb.set_watchdog(150000);
  for (unsigned channel = 0; channel < kChannels; ++channel) setup_readout(full, channel, 120.0);
  align_both(full);
  enable_link(full, kChannelMask);

  run(full, 0x0001, 1, "one result");
  run(full, kSequencerMask, 1, "a result of every channel");
  run(full, kSequencerMask, 2, "two results of every channel");
  run_on_time(full, false, "every channel, predicated PLAY");
  run_on_time(full, true, "every channel, BRANCH and PLAY");

  check_receiver(full.peer(), "latency");
  check_transmitter(full, "latency");
  check_errors(full.peer(), "drive-only chip");
}

}  // namespace krk::tests
