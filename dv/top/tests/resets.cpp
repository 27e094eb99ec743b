// Hardware and sequencer resets in mid-traffic

#include "common.h"

namespace krk::tests {
namespace {

// Plays on sequencer 1 every 50 cycles
as::Program player(unsigned count) {
  as::Program p;
  p << as::li(1, count) << as::advance(100);
  p.label("loop") << as::play(kWaveMark, 0x0777, 1, 3) << as::frame_add(1, 0x0101) << as::advance(50, 1);
  p.emit(as::dbnz(1, 0), "loop");
  p << as::halt();
  return p;
}

// An access presented in the first cycle after a reset ends
void access_after_reset(Harness& tb, const std::string& what) {
  size_t read = tb.axil.issue_read(KRK_WIN_GLOBAL + KRK_ID);
  size_t write = tb.axil.issue_write(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x600dcafe);
  tb.wait_until([&] { return tb.axil.operation(read).done && tb.axil.operation(write).done; }, 500,
                what + ": first access");
  const auto& r = tb.axil.operation(read);
  tb.check(r.resp == Resp::Okay && r.data == KRK_ID_VALUE, "%s: ID read in the first cycle gave %s 0x%08x",
           what.c_str(), resp_name(r.resp), r.data);
  tb.check(tb.axil.operation(write).resp == Resp::Okay, "%s: SCRATCH write in the first cycle gave %s", what.c_str(),
           resp_name(tb.axil.operation(write).resp));
  tb.model.host_write(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x600dcafe, 0xf, tb.cycle());
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x600dcafe, 0xffffffff, what + ": SCRATCH");
}

}  // namespace

KRK_TEST(resets, true) {
  tb.set_watchdog(120000);
  setup_readout(tb, 0);
  align(tb);
  tb.qubits.set_state(0, 1);
  as::Program loop = reset_loop(20);
  tb.load_program(0, loop.words());
  tb.load_program(1, player(200).words());
  tb.write(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(2), KRK_RT_PARITY_OWNER_ENABLE | 5);
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE, 0x3ff);

  // Hardware reset while both sequencers run and a window integrates
  tb.progress("hardware reset in mid-traffic");
  uint64_t start_ts = start(tb, 0x3);
  tb.run_until_ts(start_ts + 100 + kWindowOffset + 60);
  tb.set_reset(true);
  tb.tick(6);
  tb.set_reset(false);
  access_after_reset(tb, "hardware reset");

  for (unsigned s = 0; s < kSequencers; ++s) {
    tb.expect_read(krk_seq_reg(s, KRK_SQ_STATUS), KRK_SEQ_IDLE, 0xffff, "STATUS after reset");
    tb.expect_read(krk_seq_reg(s, KRK_SQ_TQ_STATUS), 0, 0x1ff, "TQ_STATUS after reset");
  }
  tb.expect_read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, 0, 0x3ff, "IRQ_STATUS after reset");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE, 0, 0x3ff, "IRQ_ENABLE after reset");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT, 0, 0xffffffff, "ERROR_COUNT after reset");
  tb.expect_read(KRK_WIN_TIMEBASE + KRK_TB_STATUS, 0, 0x7, "timebase STATUS after reset");
  tb.expect_read(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(2), 0, 0xffffffff, "PARITY_OWNER after reset");
  tb.expect_read(krk_readout_reg(0, KRK_RO_RESULT_COUNT), 0, 0xffffffff, "RESULT_COUNT after reset");
  check_last_result(tb, 0, "after reset");
  tb.check(!tb.irq(), "irq_o high after reset");

  // Memories keep their contents
  for (unsigned n = 0; n < loop.size(); ++n) {
    uint64_t word = tb.read_instruction(0, n);
    tb.check(word == loop.words()[n], "instruction %u lost in reset: 0x%016llx", n,
             static_cast<unsigned long long>(word));
  }
  tb.expect_read(KRK_WEIGHT_ADDR(0, 17), 8192, 0xffffffff, "weight after reset");

  // No trigger may follow the reset; then the chip runs again
  size_t triggers = tb.wavegen.triggers().size();
  tb.tick(800);
  tb.check(tb.wavegen.triggers().size() == triggers, "%zu triggers after the hardware reset",
           tb.wavegen.triggers().size() - triggers);
  tb.progress("running again after the hardware reset");
  setup_readout(tb, 0);
  align(tb);
  tb.qubits.set_state(0, 1);
  tb.load_program(0, reset_loop(2).words());
  start(tb, 1);
  wait_stopped(tb, 1, 4000);
  settle(tb, 100);
  tb.check(tb.qubits.state(0) == 0, "after reset: qubit ends in state %u", tb.qubits.state(0));
  check_sequencer(tb, 0, "after hardware reset");

  // Sequencer software reset while its periodic trigger runs and its window
  // integrates; sequencer 1 keeps playing
  tb.progress("sequencer software reset in mid-traffic");
  as::Program periodic;
  as::Play every;
  every.wave = 0x155;
  every.amplitude = 0x1234;
  every.id = 1;
  every.period_reg = 2;
  periodic << as::li(2, 200) << as::advance(100) << as::play(every) << as::play(kWaveReadout, 0x4000, 0, 550)
           << as::acquire(4, kWindowLength, 0, 550 + kWindowOffset) << as::advance(2000) << as::halt();
  tb.load_program(0, periodic.words());
  tb.load_program(1, player(100).words());
  uint32_t results = tb.result_count(0);
  start_ts = start(tb, 0x3);
  tb.run_until_ts(start_ts + 100 + 550 + kWindowOffset + 40);
  tb.write(krk_seq_reg(0, KRK_SQ_CTRL), KRK_SQ_CTRL_SOFT_RESET);
  tb.expect_read(krk_seq_reg(0, KRK_SQ_STATUS), KRK_SEQ_RESET, 0x7, "STATUS in software reset");
  uint32_t data = 0;
  tb.expect_resp(tb.read_resp(KRK_IMEM_ADDR(0, 1), &data), Resp::Slverr, "instruction read in software reset");
  tb.expect_resp(tb.write_resp(KRK_IMEM_ADDR(0, 100), 1), Resp::Slverr, "instruction write in software reset");
  tb.expect_read(krk_seq_reg(0, KRK_SQ_REG(2)), 0, 0xffffffff, "REG(2) in software reset");
  tb.tick(400);
  tb.check(tb.sequencer_state(1) == KRK_SEQ_RUNNING, "sequencer 1 stopped during the software reset of 0");
  tb.check(tb.result_count(0) == results + 1, "window in flight gave %u results, expected 1",
           tb.result_count(0) - results);

  // Release, and access the instruction memory in the first cycle after
  tb.write(krk_seq_reg(0, KRK_SQ_CTRL), 0);
  size_t read = tb.axil.issue_read(KRK_IMEM_ADDR(0, 1));
  tb.wait_until([&] { return tb.axil.operation(read).done; }, 200, "instruction read after the software reset");
  tb.check(tb.axil.operation(read).resp == Resp::Okay &&
               tb.axil.operation(read).data == static_cast<uint32_t>(periodic.words()[1]),
           "instruction read in the first cycle after the software reset gave %s 0x%08x",
           resp_name(tb.axil.operation(read).resp), tb.axil.operation(read).data);
  check_sequencer(tb, 0, "after software reset");
  wait_stopped(tb, 0x2, 20000);
  settle(tb, 100);
  check_sequencer(tb, 1, "neighbour of the software reset");
  check_result_count(tb, 0);
  check_errors(tb, "resets");
}

}  // namespace krk::tests
