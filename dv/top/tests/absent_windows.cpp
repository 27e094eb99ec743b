// Windows and mask bits of absent channels and sequencers

#include "format.h"

namespace krk::tests {
namespace {

constexpr uint32_t kPattern = 0xa5c3f00fu;
constexpr unsigned kLastInstruction = 4095;
constexpr unsigned kLastWeight = 1023;

// A register of a per-unit window
struct WindowRegister {
  uint32_t offset;
  const char* name;
};
constexpr WindowRegister kNcoRegisters[] = {{KRK_NCO_FREQ, "FREQ"}, {KRK_NCO_PHASE, "PHASE"}, {KRK_NCO_CTRL, "CTRL"}};
constexpr WindowRegister kReadoutRegisters[] = {
    {KRK_RO_SHIFT, "SHIFT"},         {KRK_RO_M00, "M00"},       {KRK_RO_M11, "M11"},
    {KRK_RO_THRESHOLD0, "THRESHOLD0"}, {KRK_RO_MARGIN, "MARGIN"}, {KRK_RO_STATUS, "STATUS"},
    {KRK_RO_REFUSED_COUNT, "REFUSED_COUNT"}, {KRK_RO_RESULT_COUNT, "RESULT_COUNT"}};
constexpr WindowRegister kSequencerRegisters[] = {
    {KRK_SQ_CTRL, "CTRL"},         {KRK_SQ_STATUS, "STATUS"},       {KRK_SQ_PC, "PC"},
    {KRK_SQ_START_PC, "START_PC"}, {KRK_SQ_REG(1), "REG(1)"},       {KRK_SQ_REG(15), "REG(15)"},
    {KRK_SQ_TQ_STATUS, "TQ_STATUS"}, {KRK_SQ_TQ_LATE_COUNT, "TQ_LATE_COUNT"}};

// Reads zero with OKAY, takes a write with OKAY and still reads zero
void expect_empty(Harness& tb, uint32_t addr, uint32_t data, const std::string& what) {
  uint32_t value = ~0u;
  tb.expect_resp(tb.read_resp(addr, &value), Resp::Okay, what + " read");
  tb.check(value == 0, "%s at 0x%06x reads 0x%08x, expected 0", what.c_str(), addr, value);
  tb.expect_resp(tb.write_resp(addr, data), Resp::Okay, what + " write");
  tb.expect_resp(tb.read_resp(addr, &value), Resp::Okay, what + " read after the write");
  tb.check(value == 0, "%s at 0x%06x reads 0x%08x after a write, expected 0", what.c_str(), addr, value);
}

// Answers DECERR to a read and a write
void expect_decerr(Harness& tb, uint32_t addr, const std::string& what) {
  uint32_t value = 0;
  tb.expect_resp(tb.read_resp(addr, &value), Resp::Decerr, what + " read");
  tb.expect_resp(tb.write_resp(addr, kPattern), Resp::Decerr, what + " write");
}

std::string unit_name(const char* kind, unsigned index, const char* name) {
  return std::string(kind) + "(" + std::to_string(index) + ") " + name;
}

// Markers in every present unit, which the writes to absent windows must
// leave alone
uint32_t nco_marker(unsigned channel) { return 0x1000u + channel; }
uint32_t threshold_marker(unsigned channel) { return 0x2000u + channel; }
uint32_t start_pc_marker(unsigned sequencer) { return 0x100u + sequencer; }
uint32_t register_marker(unsigned sequencer) { return 0x3000u + sequencer; }
uint64_t instruction_marker(unsigned sequencer) { return as::li(7, 0x12345600u + sequencer); }

void write_markers(Harness& tb) {
  if (kFullBuild) {
    for (unsigned c = 0; c < kChannels; ++c) {
      tb.write(krk_nco_reg(c, KRK_NCO_FREQ), nco_marker(c));
      tb.write(krk_readout_reg(c, KRK_RO_THRESHOLD0), threshold_marker(c));
    }
  }
  for (unsigned s = 0; s < kSequencers; ++s) {
    tb.write(krk_seq_reg(s, KRK_SQ_START_PC), start_pc_marker(s));
    tb.write(krk_seq_reg(s, KRK_SQ_REG(1)), register_marker(s));
    tb.write_instruction(s, kLastInstruction, instruction_marker(s));
  }
}

void check_markers(Harness& tb) {
  if (kFullBuild) {
    for (unsigned c = 0; c < kChannels; ++c) {
      tb.expect_read(krk_nco_reg(c, KRK_NCO_FREQ), nco_marker(c), 0xffffffff, "present NCO FREQ");
      tb.expect_read(krk_readout_reg(c, KRK_RO_THRESHOLD0), threshold_marker(c), 0xffffffff, "present THRESHOLD0");
    }
  }
  for (unsigned s = 0; s < kSequencers; ++s) {
    tb.expect_read(krk_seq_reg(s, KRK_SQ_START_PC), start_pc_marker(s), 0xfff, "present START_PC");
    tb.expect_read(krk_seq_reg(s, KRK_SQ_REG(1)), register_marker(s), 0xffffffff, "present REG(1)");
    uint64_t word = tb.read_instruction(s, kLastInstruction);
    tb.check(word == instruction_marker(s), "sequencer %u: instruction %u reads 0x%016llx, expected 0x%016llx", s,
             kLastInstruction, static_cast<unsigned long long>(word),
             static_cast<unsigned long long>(instruction_marker(s)));
  }
}

// A mask register that keeps the bits of present units only
void check_mask_register(Harness& tb, uint32_t addr, uint32_t present, const char* name) {
  for (uint32_t data : {0xffffffffu, 0xaaaaaaaau, 0x55555555u, ~present}) {
    tb.write(addr, data);
    tb.expect_read(addr, data & present, 0xffffffff, name);
  }
  tb.write(addr, 0);
  tb.progress("%s keeps 0x%08x of 0xffffffff", name, present);
}

}  // namespace

KRK_TEST(absent_windows, false) {
  tb.set_watchdog(400000);
  align(tb);
  tb.progress("%s chip: channels %u to 31 and sequencers %u to 31 are absent", kFullBuild ? "full" : "drive-only",
              kChannels, kSequencers);

  // Start every present sequencer through a mask of all 32 bits. Sequencer
  // 0 reads out its channel in the full chip and sequencer 1 halts.
  constexpr unsigned kFaulting = 1;
  for (unsigned s = 0; s < kSequencers; ++s) {
    as::Program p;
    if (s == kFaulting) {
      p << (uint64_t{0x3f} << 58);
    } else if (s == 0 && kFullBuild) {
      p << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
        << as::halt();
    } else {
      p << as::advance(50) << as::halt();
    }
    tb.load_program(s, p.words());
  }
  if (kFullBuild) setup_readout(tb, 0);
  tb.progress("START_MASK of 0xffffffff");
  start(tb, 0xffffffffu);
  wait_stopped(tb, kSequencerMask, 4000);
  settle(tb, 400);
  for (unsigned s = 0; s < kSequencers; ++s) {
    unsigned state = tb.sequencer_state(s);
    unsigned expected = s == kFaulting ? KRK_SEQ_HALTED : KRK_SEQ_DONE;
    tb.check(state == expected, "sequencer %u: state %u after the masked start, expected %u", s, state, expected);
  }
  const uint32_t done_mask = kSequencerMask & ~(1u << kFaulting);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, done_mask, 0xffffffff, "SEQ_DONE_STATUS");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS, 1u << kFaulting, 0xffffffff, "SEQ_HALT_STATUS");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_START_MASK, 0, 0xffffffff, "START_MASK");

  // Clearing with all 32 bits set leaves nothing behind
  tb.write(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, 0xffffffffu);
  tb.write(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS, 0xffffffffu);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, 0, 0xffffffff, "SEQ_DONE_STATUS after the clear");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS, 0, 0xffffffff, "SEQ_HALT_STATUS after the clear");

  // A start mask of absent sequencers only starts nothing
  const uint32_t absent_sequencers = ~kSequencerMask;
  tb.progress("START_MASK of the absent sequencers, 0x%08x", absent_sequencers);
  start(tb, absent_sequencers);
  settle(tb, 400);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, 0, 0xffffffff, "SEQ_DONE_STATUS after a start of absent ones");
  for (unsigned s = 0; s < kSequencers; ++s) check_sequencer(tb, s, "absent start");

  // Channel masks of the link and the router
  if (kFullBuild) {
    check_mask_register(tb, link_reg(KRK_LK_TX_EXPORT_MASK), kChannelMask, "TX_EXPORT_MASK");
  } else {
    check_mask_register(tb, link_reg(KRK_LK_TX_EXPORT_MASK), 0, "TX_EXPORT_MASK");
  }
  check_mask_register(tb, KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, kChannelMask, "REMOTE_RECORD_ENABLE");

  // Windows of absent units
  write_markers(tb);
  for (unsigned c = kChannels; c < kIndexLimit; ++c) {
    tb.progress("channel %u", c);
    for (unsigned w = 0; w < 4; ++w) {
      uint32_t value = ~0u;
      tb.expect_resp(tb.read_resp(KRK_WIN_ROUTER + KRK_RT_LAST_RESULT(c, w), &value), Resp::Okay, "LAST_RESULT read");
      tb.check(value == 0, "LAST_RESULT(%u, %u) reads 0x%08x, expected 0", c, w, value);
    }
    if (!kFullBuild) continue;
    for (const WindowRegister& reg : kNcoRegisters) {
      expect_empty(tb, krk_nco_reg(c, reg.offset), kPattern, unit_name("NCO", c, reg.name));
    }
    for (const WindowRegister& reg : kReadoutRegisters) {
      expect_empty(tb, krk_readout_reg(c, reg.offset), kPattern, unit_name("readout", c, reg.name));
    }
    expect_empty(tb, krk_readout_reg(c, KRK_RO_COMMIT), KRK_RO_COMMIT_ACTIVATE, unit_name("readout", c, "COMMIT"));
    expect_empty(tb, KRK_WEIGHT_ADDR(c, 0), kPattern, unit_name("weights", c, "weight 0"));
    expect_empty(tb, KRK_WEIGHT_ADDR(c, kLastWeight), kPattern, unit_name("weights", c, "weight 1023"));
  }

  // The drive-only chip has no NCO, readout or weight window at any index
  if (!kFullBuild) {
    for (unsigned c = 0; c < kIndexLimit; ++c) {
      expect_decerr(tb, krk_nco_reg(c, KRK_NCO_FREQ), unit_name("NCO", c, "FREQ"));
      expect_decerr(tb, krk_readout_reg(c, KRK_RO_SHIFT), unit_name("readout", c, "SHIFT"));
      expect_decerr(tb, KRK_WEIGHT_ADDR(c, 0), unit_name("weights", c, "weight 0"));
    }
    tb.progress("NCO, readout and weight windows answer DECERR for channels 0 to 31");
  }

  for (unsigned s = kSequencers; s < kIndexLimit; ++s) {
    tb.progress("sequencer %u", s);
    for (const WindowRegister& reg : kSequencerRegisters) {
      expect_empty(tb, krk_seq_reg(s, reg.offset), kPattern, unit_name("sequencer", s, reg.name));
    }
    expect_empty(tb, krk_seq_reg(s, KRK_SQ_CTRL), KRK_SQ_CTRL_START, unit_name("sequencer", s, "CTRL START"));
    for (unsigned index : {0u, kLastInstruction}) {
      std::string name = unit_name("instruction memory", s, ("word " + std::to_string(index)).c_str());
      expect_empty(tb, KRK_IMEM_ADDR(s, index), kPattern, name + " low half");
      expect_empty(tb, KRK_IMEM_ADDR(s, index) + KRK_IMEM_HIGH_HALF, kPattern, name + " high half");
    }
  }

  // Present units kept their values, and no sequencer started
  settle(tb, 200);
  check_markers(tb);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS, 0, 0xffffffff, "SEQ_DONE_STATUS after the window writes");
  for (unsigned s = 0; s < kSequencers; ++s) check_sequencer(tb, s, "after the window writes");
  if (kFullBuild) {
    check_last_result(tb, 0, "channel 0");
    check_result_count(tb, 0);
  }
  check_errors(tb, "absent windows");
  check_irq(tb);
}

}  // namespace krk::tests
