// Parity of remote results with a member lost on the link

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 7;
constexpr unsigned kRoundLength = 400;
constexpr unsigned kMembers = 3;
constexpr unsigned kFirstChannel = 1;
constexpr uint32_t kRemoteMask = 0x7u << kFirstChannel;
constexpr unsigned kMemberLag = 24;
constexpr unsigned kLastWindowEnd = kWindowOffset + kWindowLength + (kMembers - 1) * kMemberLag;
constexpr unsigned kWaitTimeout = 100;
constexpr unsigned kMarkOffset = 140;
constexpr unsigned kDefaultState = 3;

// Member states per round, and the member whose packet is lost (none when
// it is kMembers)
struct Round {
  unsigned states[kMembers];
  unsigned lost;
};
constexpr Round kPlan[kRounds] = {
    {{1, 0, 0}, kMembers}, {{0, 1, 1}, 1}, {{1, 1, 1}, kMembers}, {{0, 1, 0}, 0},
    {{1, 1, 0}, kMembers}, {{1, 0, 1}, 2}, {{0, 0, 1}, kMembers},
};

// Full chip: one readout per round on the sequencer's own channel, each
// member lag cycles after the one before, so that each result has a packet
// of its own
as::Program member_program(unsigned member) {
  as::Program p;
  p << as::advance(100 + member * kMemberLag);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::play(kWaveReadout, 0x4000) << as::acquire(round + 1, kWindowLength, 0, kWindowOffset)
      << as::advance(kRoundLength);
  }
  p << as::halt();
  return p;
}

// Drive-only chip: arm parity unit 0 over the three remote channels, wait,
// and branch on the timeout flag before playing the parity
as::Program owner_program() {
  as::Program p;
  p << as::li(15, kRemoteMask) << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    unsigned rd = round + 1;
    std::string timeout = "timeout" + std::to_string(round);
    std::string next = "next" + std::to_string(round);
    p << as::arm_parity(0, 0, 0, 15, static_cast<int16_t>(kWindowOffset)) << as::advance(kLastWindowEnd)
      << as::wait(0, rd, kDefaultState, kWaitTimeout);
    p.emit(as::branch_mask(true, rd, FLAG_TIMEOUT << 2, FLAG_TIMEOUT << 2, 0), timeout);
    p << as::play_if(rd, 1, kWaveMark, 0x100 + round, kMarkOffset)
      << as::play_if(rd, 0, kWaveMark, 0x200 + round, kMarkOffset);
    p.emit(as::jump(0), next);
    p.label(timeout);
    p << as::play(kWaveMark, 0x300 + round, 0, kMarkOffset);
    p.label(next);
    p << as::advance(kRoundLength - kLastWindowEnd);
  }
  p << as::halt();
  return p;
}

}  // namespace

KRK_TWO_CHIP_TEST(parity_remote) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(100000);
  for (unsigned member = 0; member < kMembers; ++member) setup_readout(full, kFirstChannel + member);
  align_both(full);
  enable_link(full, kRemoteMask);
  drive.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(0), KRK_RT_PARITY_OWNER_ENABLE | 0);

  // Lose one member's packet in each lossy round, as each member has its own
  unsigned lossy = 0;
  for (unsigned round = 0; round < kRounds; ++round) {
    if (kPlan[round].lost == kMembers) continue;
    full.bench().channel().drop_packet(round * kMembers + kPlan[round].lost);
    ++lossy;
    full.progress("round %u: the packet of remote channel %u will be lost", round,
                  kFirstChannel + kPlan[round].lost);
  }

  for (unsigned member = 0; member < kMembers; ++member) {
    unsigned s = kFirstChannel + member;
    full.load_program(s, member_program(member).words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  }
  drive.load_program(0, owner_program().words());
  drive.write(krk_seq_reg(0, KRK_SQ_START_PC), 0);
  for (unsigned member = 0; member < kMembers; ++member) {
    full.qubits.set_state(kFirstChannel + member, kPlan[0].states[member]);
  }
  size_t first_trigger = drive.wavegen.triggers().size();
  uint64_t start_ts = start_both(full, kRemoteMask, 0x1);

  // Set the qubits of each round well before its first window
  for (unsigned round = 1; round < kRounds; ++round) {
    full.run_until_ts(start_ts + 100 + round * kRoundLength - 100);
    for (unsigned member = 0; member < kMembers; ++member) {
      full.qubits.set_state(kFirstChannel + member, kPlan[round].states[member]);
    }
  }
  wait_both_stopped(full, kRemoteMask, 0x1, 8000);
  settle(full, 300);

  // The parity with the members' flags, or the timeout default when a
  // member was lost. The gap shows in time only when a later member's packet
  // arrives before the wait deadline, so losing the last member leaves the
  // link_gap flag to the next round, whose slot is filled.
  std::vector<unsigned> marks;
  for (size_t n = first_trigger; n < drive.wavegen.triggers().size(); ++n) {
    const Trigger& trigger = drive.wavegen.triggers()[n];
    if (trigger.port == 0 && trigger.wave == kWaveMark) marks.push_back(trigger.amplitude);
  }
  tb.check(marks.size() == kRounds, "%zu marks on the drive-only chip, expected %u", marks.size(), kRounds);
  for (unsigned round = 0; round < kRounds; ++round) {
    const Round& plan = kPlan[round];
    unsigned parity = (plan.states[0] + plan.states[1] + plan.states[2]) & 1;
    bool lost = plan.lost != kMembers;
    uint32_t timeout = FLAG_TIMEOUT | (plan.lost + 1 < kMembers ? uint32_t{FLAG_LINK_GAP} : 0u);
    uint32_t expected = lost ? kDefaultState | (timeout << 2) : parity | (FLAG_REMOTE << 2);
    unsigned mark = lost ? 0x300 + round : (parity ? 0x100 : 0x200) + round;
    uint32_t word = read_reg(drive, 0, round + 1);
    tb.check(word == expected, "round %u: parity word 0x%x, expected 0x%x", round, word, expected);
    if (round < marks.size()) {
      tb.check(marks[round] == mark, "round %u: mark 0x%03x, expected 0x%03x", round, marks[round], mark);
    }
    if (lost) {
      tb.progress("round %u: channel %u lost, timeout default with flags %s (0x%x)", round, kFirstChannel + plan.lost,
                  flags_str(timeout).c_str(), word);
    } else {
      tb.progress("round %u: states %u %u %u, parity %u (0x%x)", round, plan.states[0], plan.states[1],
                  plan.states[2], parity, word);
    }
  }

  // Registers and counters against the models
  uint32_t gaps = drive.read(link_reg(KRK_LK_RX_GAP_COUNT));
  tb.check(gaps == lossy, "RX_GAP_COUNT %u, expected %u", gaps, lossy);
  check_drive_sequencer(drive, 0, "parity owner");
  check_receiver(drive, "remote parity");
  check_transmitter(full, "remote parity");
  for (unsigned member = 0; member < kMembers; ++member) check_result_count(full, kFirstChannel + member);
  check_errors(full, "full chip");
  check_errors(drive, "drive-only chip");
}

}  // namespace krk::tests
