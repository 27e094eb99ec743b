// Sequencer halts on faults

#include "common.h"

namespace krk::tests {
namespace {

struct Case {
  const char* name;
  std::vector<uint64_t> fault;  // instructions after the lead-in
  unsigned cause;
  bool inject_parity = false;
  bool full_only = false;
};

constexpr uint64_t kIllegalWord = uint64_t{0x3f} << 58;

}  // namespace

KRK_TEST(halts, false) {
  tb.set_watchdog(200000);
  align(tb);

  // Background sequencer that must keep running through every halt
  constexpr unsigned kBackground = 15;
  as::Program background;
  background << as::li(1, 300) << as::advance(100);
  background.label("loop") << as::play(kWaveMark, 0x0055, 0, 0) << as::advance(40);
  background.emit(as::dbnz(1, 0), "loop");
  background << as::halt();
  tb.load_program(kBackground, background.words());
  start(tb, 1u << kBackground);

  std::vector<Case> cases = {
      {"illegal opcode", {kIllegalWord}, CAUSE_ILLEGAL},
      {"illegal ALU function", {as::alu(9, 1, 0, 0)}, CAUSE_ILLEGAL},
      {"illegal branch condition", {as::branch(8, 0, 0, 0)}, CAUSE_ILLEGAL},
      {"illegal source kind", {as::arm(0, 3, 0, 0, 0)}, CAUSE_ILLEGAL},
      {"ADVANCE phase 6", {as::advance(1, 6)}, CAUSE_ILLEGAL},
      {"instruction parity", {as::nop()}, CAUSE_PARITY, true},
      {"ADVANCE_R phase 6", {as::li(1, 6), as::advance_r(1)}, CAUSE_TIMELINE},
      {"period of one cycle", {as::li(2, 1), [] { as::Play p; p.wave = 5; p.period_reg = 2; return as::play(p); }()},
       CAUSE_TIMELINE},
      {"event beyond 2^30 cycles", {as::advance(0x40000000u), as::play(5, 5)}, CAUSE_TIMELINE},
      {"acquire period below 48", {as::li(2, 47), [] { as::Acquire a; a.period_reg = 2; a.offset = 100; return as::acquire(a); }()},
       CAUSE_TIMELINE, false, true},
  };

  unsigned sequencer = 0;
  for (const Case& c : cases) {
    if (c.full_only && !kFullBuild) continue;
    tb.progress("%s on sequencer %u", c.name, sequencer);

    // Lead-in pushes a trigger that must still fire after the halt
    as::Program program;
    program << as::advance(100) << as::play(kWaveMark, 0x100 + sequencer, 0, 300);
    unsigned fault_pc = static_cast<unsigned>(program.size() + c.fault.size() - 1);
    for (size_t n = 0; n + 1 < c.fault.size(); ++n) program << c.fault[n];
    tb.load_program(sequencer, program.words());
    if (c.inject_parity) tb.write(krk_seq_reg(sequencer, KRK_SQ_PARITY_INJECT), 1);
    tb.write_instruction(sequencer, fault_pc, c.fault.back());
    if (c.inject_parity) tb.write(krk_seq_reg(sequencer, KRK_SQ_PARITY_INJECT), 0);

    start(tb, 1u << sequencer);
    wait_stopped(tb, 1u << sequencer, 2000);
    settle(tb, 420);

    unsigned opcode = static_cast<unsigned>(c.fault.back() >> 58);
    uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
    tb.check((status & 7) == KRK_SEQ_HALTED && ((status >> 8) & 0xff) == c.cause,
             "%s: STATUS 0x%08x, expected halted with cause 0x%02x", c.name, status, c.cause);
    ErrorRecord record = tb.read_last_error();
    tb.check(record.type == RECORD_ERROR && record.source == SOURCE_SEQUENCER + sequencer && record.cause == c.cause &&
                 record.detail == ((uint64_t{opcode} << 12) | fault_pc),
             "%s: LAST_ERROR %s, expected source 0x%02x cause 0x%02x opcode 0x%02x pc %u", c.name,
             record.str().c_str(), SOURCE_SEQUENCER + sequencer, c.cause, opcode, fault_pc);
    uint32_t halted = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS);
    tb.check(halted & (1u << sequencer), "%s: SEQ_HALT_STATUS 0x%04x misses sequencer %u", c.name, halted, sequencer);
    tb.check(tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_SEQ_HALT, "%s: SEQ_HALT cause not raised", c.name);
    tb.check(tb.sequencer_state(kBackground) == KRK_SEQ_RUNNING, "%s: background sequencer stopped", c.name);
    check_sequencer(tb, sequencer, c.name);
    check_errors(tb, c.name);
    ++sequencer;
  }

  // Program counter past the end of memory
  tb.progress("program counter past the end on sequencer %u", sequencer);
  as::Program tail(4093);
  tail << as::advance(100) << as::play(kWaveMark, 0x1ff, 0, 300) << as::nop();
  tb.load_program(sequencer, tail.words(), tail.origin());
  tb.write(krk_seq_reg(sequencer, KRK_SQ_START_PC), tail.origin());
  start(tb, 1u << sequencer);
  wait_stopped(tb, 1u << sequencer, 2000);
  settle(tb, 420);
  uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
  tb.check((status & 7) == KRK_SEQ_HALTED && ((status >> 8) & 0xff) == CAUSE_PC_RANGE,
           "past the end: STATUS 0x%08x, expected halted with cause 0x03", status);
  check_sequencer(tb, sequencer, "past the end");
  check_errors(tb, "past the end");

  // The background program finishes normally, then its queue drains
  wait_stopped(tb, 1u << kBackground, 20000);
  settle(tb, 800);
  check_sequencer(tb, kBackground, "background");
  tb.check(tb.wavegen.count(kBackground) == 300, "background fired %zu triggers, expected 300",
           tb.wavegen.count(kBackground));
  check_irq(tb);
}

}  // namespace krk::tests
