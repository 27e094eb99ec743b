// Parity masks taken from sequencer registers

#include "format.h"

namespace krk::tests {
namespace {

constexpr unsigned kOwner = 1;
constexpr unsigned kMiddle = kChannels / 2;
constexpr unsigned kHighest = kChannels - 1;
constexpr unsigned kLead = 100;
constexpr unsigned kDefaultState = 3;
constexpr uint32_t kWaitTimeout = 700;
constexpr unsigned kRemoteDelay = 60;
constexpr unsigned kRemoteOpen = 20;
constexpr unsigned kFirstWaitRegister = 6;

// Member channels with their states, and the remote results that the test
// sends to the chip's own receiver
struct Member {
  unsigned channel;
  unsigned state;
};
constexpr Member kLocal[] = {{0, 1}, {kMiddle, 0}, {kHighest, 1}};
constexpr Member kRemote[] = {{0, 0}, {kHighest, 1}};

constexpr uint32_t kLocalAll = (1u << 0) | (1u << kMiddle) | (1u << kHighest);
constexpr uint32_t kRemoteAll = (1u << 0) | (1u << kHighest);
constexpr uint32_t kHighestOnly = 1u << kHighest;

// Values that the host leaves in r4 and r5 before the start. An ARM_PARITY
// that read them in place of the values written just before would give
// state 0.
constexpr uint32_t kStaleLocal = 1u << kMiddle;
constexpr uint32_t kStaleRemote = 1u << 0;

// Unit u arms slot u and its wait writes register 6 + u
struct UnitPlan {
  const char* name;
  uint32_t word;
};
constexpr UnitPlan kUnits[] = {
    {"local and remote masks in r2 and r3", 1u | (FLAG_REMOTE << 2)},
    {"local mask in r4, written by the instruction before", 1u},
    {"remote mask in r5, written by the instruction before", 1u | (FLAG_REMOTE << 2)},
    {"r0 as both masks", 0u},
};

// Member sequencer: one readout of its own channel
as::Program member_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
    << as::halt();
  return p;
}

as::Program owner_program() {
  as::Program p;
  p << as::advance(kLead) << as::li(2, kLocalAll) << as::li(3, kRemoteAll)
    << as::arm_parity(0, 0, 2, 3, static_cast<int16_t>(kWindowOffset));

  // Mask registers written just before their use
  p << as::li(4, kHighestOnly) << as::arm_parity(1, 1, 4, 0, static_cast<int16_t>(kWindowOffset));
  p << as::li(5, kHighestOnly) << as::arm_parity(2, 2, 0, 5, static_cast<int16_t>(kWindowOffset));
  p << as::arm_parity(3, 3, 0, 0, static_cast<int16_t>(kWindowOffset));

  // Wait on the four slots
  for (unsigned unit = 0; unit < 4; ++unit) p << as::wait(unit, kFirstWaitRegister + unit, kDefaultState, kWaitTimeout);
  p << as::halt();
  return p;
}

// One mask with a bit of an absent channel, in the local or remote field
struct IllegalCase {
  const char* name;
  bool remote;
  unsigned bit;
};
constexpr IllegalCase kIllegal[] = {
    {"local mask with the lowest absent channel", false, kChannels},
    {"local mask with bit 31", false, kMaskTopBit},
    {"remote mask with the lowest absent channel", true, kChannels},
    {"remote mask with bit 31", true, kMaskTopBit},
};
constexpr unsigned kIllegalPc = 3;

as::Program illegal_program(const IllegalCase& c, unsigned unit, unsigned mark) {
  as::Program p;
  uint32_t mask = 1u | (uint32_t{1} << c.bit);
  p << as::advance(100) << as::play(kWaveMark, mark, 0, 300) << as::li(2, mask)
    << (c.remote ? as::arm_parity(unit, 0, 0, 2, 0) : as::arm_parity(unit, 0, 2, 0, 0)) << as::halt();
  return p;
}

}  // namespace

KRK_TEST(parity_masks, true) {
  tb.set_watchdog(200000);
  for (const Member& member : kLocal) setup_readout(tb, member.channel, 300.0);
  align(tb);
  tb.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  for (unsigned unit = 0; unit < 4; ++unit) {
    tb.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(unit), KRK_RT_PARITY_OWNER_ENABLE | kOwner);
  }

  // Masks over the lowest, a middle and the highest channel
  tb.progress("parity units of sequencer %u over channels 0, %u and %u, local and remote", kOwner, kMiddle, kHighest);
  uint32_t members = 0;
  for (const Member& member : kLocal) {
    tb.load_program(member.channel, member_program().words());
    tb.qubits.set_state(member.channel, member.state);
    members |= 1u << member.channel;
  }
  tb.load_program(kOwner, owner_program().words());
  tb.write(krk_seq_reg(kOwner, KRK_SQ_REG(4)), kStaleLocal);
  tb.write(krk_seq_reg(kOwner, KRK_SQ_REG(5)), kStaleRemote);
  uint64_t start_ts = start(tb, members | (1u << kOwner));

  // Remote members arrive in one packet soon after the windows open
  uint64_t open = start_ts + kLead + kWindowOffset + kRemoteOpen;
  run_to(tb, start_ts + kLead + kWindowOffset + kRemoteDelay);
  std::vector<uint32_t> entries;
  for (const Member& member : kRemote) {
    LinkResult result;
    result.channel = member.channel;
    result.serial = 7;
    result.state = member.state;
    result.open = open;
    entries.push_back(entry_word(result));
  }
  send_link_words(tb, link_words(0, kFormatVersion, entries));
  tb.progress("remote results of channels 0 and %u sent", kHighest);

  wait_stopped(tb, members | (1u << kOwner), 6000);
  settle(tb, 300);
  for (unsigned unit = 0; unit < 4; ++unit) {
    uint32_t word = read_reg(tb, kOwner, kFirstWaitRegister + unit);
    tb.check(word == kUnits[unit].word, "unit %u, %s: result word 0x%x, expected 0x%x", unit, kUnits[unit].name, word,
             kUnits[unit].word);
    tb.progress("unit %u, %s: result word 0x%x", unit, kUnits[unit].name, word);
  }
  check_sequencer(tb, kOwner, "parity owner");
  check_receiver(tb, "parity masks");
  for (const Member& member : kLocal) {
    check_last_result(tb, member.channel, "parity member");
    check_result_count(tb, member.channel);
  }

  // Masks with absent channels halt only their own sequencer
  constexpr unsigned kBackground = kSequencers - 1;
  const size_t background_before = tb.wavegen.count(kBackground);
  constexpr unsigned kBackgroundRounds = 250;
  tb.load_program(kBackground, background_program(kBackgroundRounds, kWaveMark, 0x55).words());
  start(tb, 1u << kBackground);

  for (unsigned n = 0; n < std::size(kIllegal); ++n) {
    const IllegalCase& c = kIllegal[n];
    unsigned sequencer = n % (kSequencers - 1);
    unsigned unit = n;
    tb.progress("%s on sequencer %u, unit %u", c.name, sequencer, unit);
    if (n >= kSequencers - 1) reset_sequencer(tb, sequencer);
    tb.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(unit), KRK_RT_PARITY_OWNER_ENABLE | sequencer);
    tb.load_program(sequencer, illegal_program(c, unit, 0x100 + n).words());
    size_t fired = tb.wavegen.count(sequencer);

    start(tb, 1u << sequencer);
    wait_stopped(tb, 1u << sequencer, 2000);
    settle(tb, 420);

    expect_halt(tb, sequencer, CAUSE_ILLEGAL, as::OP_ARM_PARITY, kIllegalPc, c.name);
    std::vector<Trigger> seen = tb.wavegen.on_port(sequencer);
    tb.check(tb.wavegen.count(sequencer) == fired + 1 && !seen.empty() && seen.back().amplitude == 0x100 + n,
             "%s: the trigger pushed before the halt did not fire", c.name);
    tb.check(tb.sequencer_state(kBackground) == KRK_SEQ_RUNNING, "%s: background sequencer stopped", c.name);
    check_sequencer(tb, sequencer, c.name);
    check_errors(tb, c.name);
  }

  // The background program ends normally
  wait_stopped(tb, 1u << kBackground, 40000);
  wait_triggers_fired(tb, kBackground, 4000);
  settle(tb, 400);
  check_sequencer(tb, kBackground, "background");
  size_t background_fired = tb.wavegen.count(kBackground) - background_before;
  tb.check(background_fired == kBackgroundRounds, "background fired %zu triggers, expected %u", background_fired,
           kBackgroundRounds);
  tb.progress("background sequencer fired all %zu triggers", background_fired);
  check_irq(tb);
}

}  // namespace krk::tests
