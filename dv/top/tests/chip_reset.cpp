// Chip reset under full traffic

#include <memory>

#include "../ports.h"
#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kResetCycles = 8;
// Cycles after rst_ni rises in which the AXI4-Lite readies and bready may
// still be low: the two synchronizer stages and the first cycle after them
constexpr unsigned kReleaseCycles = 3;
constexpr unsigned kWatchAfter = 40;
constexpr uint64_t kSearchCycles = 20000;
constexpr unsigned kReportLimit = 6;

// Windows on both contexts of every channel, and a trigger in every cycle
// from the periodic plays of sequencers 0 and 1, one cycle apart
as::Program traffic_program(unsigned sequencer, unsigned rounds) {
  as::Program p;
  p << as::li(1, rounds) << as::li(2, 2) << as::advance(100 + (sequencer == 1 ? 1 : 0))
    << as::play(kWaveReadout, 0x4000);
  // Start the periodic plays four cycles after the readout, because a second
  // event due in the readout's cycle would be late
  if (sequencer < 2) {
    p << as::advance(4);
    as::Play every;
    every.wave = kWaveMark;
    every.amplitude = 0x0555 + sequencer;
    every.id = 1;
    every.period_reg = 2;
    p << as::play(every);
  }
  p << as::advance(kWindowOffset);
  p.label("pairs");
  for (unsigned pair = 0; pair < 4; ++pair) {
    unsigned serial = (2 * pair) & 15;
    p << as::acquire(serial, kWindowMin, 0, 0) << as::acquire(serial + 1, kWindowMin, 0, kWindowMin / 2)
      << as::advance(kWindowMin);
  }
  p.emit(as::dbnz(1, 0), "pairs");
  p << as::halt();
  return p;
}

// The AXI4-Lite write in flight, as the port showed it
struct LiteWrite {
  bool address = false;
  bool data = false;
  bool half() const { return address != data; }
};

// What every port did in the cycle just ended
struct PortTraffic {
  bool trigger = false;
  bool burst = false;
  bool lite_half = false;
  bool rx = false;
  bool tx = false;
  bool all() const { return trigger && burst && lite_half && rx && tx; }
};

// Ports that must be idle, or closed to transfers, while the logic behind
// them is held. Returns the number of faults reported.
unsigned check_closed(Harness& tb, uint64_t cycle, bool chip_held, bool bready_may_be_low, unsigned reported) {
  const PinOutputs& out = tb.port_outputs();
  unsigned faults = 0;
  auto report = [&](const char* what) {
    ++faults;
    if (reported + faults <= kReportLimit) {
      tb.fail("cycle %llu, %s: %s", static_cast<unsigned long long>(cycle),
              chip_held ? "rst_ni low" : "reset synchronizer releasing", what);
    }
  };
  if (chip_held && !out.triggers.empty()) report("trigger valid");
  if (chip_held && out.link.tx_valid) report("link_tx_valid_o high");
  if (chip_held && (out.axi.awvalid || out.axi.wvalid)) report("awvalid or wvalid high");
  if (chip_held && out.irq) report("irq_o high");
  if (out.axil.awready || out.axil.wready || out.axil.arready) report("AXI4-Lite ready high");
  if (out.axil.bvalid || out.axil.rvalid) report("AXI4-Lite response valid");
  if (out.axi.bready && bready_may_be_low && chip_held) report("bready high");
  return faults;
}

}  // namespace

KRK_TEST(chip_reset_traffic, true) {
  tb.set_watchdog(400000);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);

  // Link traffic both ways: every result is exported, and a peer sends
  // packets of sixteen results back to back
  tb.write(KRK_WIN_LINK + KRK_LK_TX_EXPORT_MASK, kChannelMask);
  tb.write(KRK_WIN_LINK + KRK_LK_TX_CTRL, KRK_LK_TX_CTRL_ENABLE);
  auto peer = std::make_unique<LinkPeer>(tb, *tb.default_ring());
  peer->set_gap(0);
  peer->send(kChannelMask, 1000);

  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, traffic_program(s, 6).words());
  tb.dma_memory.set_stall(0.2, 0.4);
  tb.dma_memory.set_response_delay(4, 24);
  uint64_t start_ts = start(tb, kSequencerMask, 200);
  tb.run_until_ts(start_ts + 400);
  tb.progress("traffic on every port");

  // Keep an AXI4-Lite write in flight and look for the cycle in which every
  // port carries a transfer
  LiteWrite lite;
  PortTraffic traffic;
  uint64_t search_end = tb.cycle() + kSearchCycles;
  uint32_t scratch = 0x1000;
  size_t lite_write = tb.axil.issue_write(KRK_WIN_GLOBAL + KRK_SCRATCH, scratch);
  while (tb.cycle() < search_end) {
    if (tb.axil.operation(lite_write).done) {
      lite = LiteWrite{};
      lite_write = tb.axil.issue_write(KRK_WIN_GLOBAL + KRK_SCRATCH, ++scratch);
    }
    tb.tick();
    const PinInputs& in = tb.port_inputs();
    const PinOutputs& out = tb.port_outputs();
    lite.address |= in.axil.awvalid && out.axil.awready;
    lite.data |= in.axil.wvalid && out.axil.wready;
    traffic.trigger = !out.triggers.empty();
    traffic.burst = tb.dma_memory.mid_burst();
    traffic.lite_half = lite.half();
    traffic.rx = in.link.rx_valid;
    traffic.tx = out.link.tx_valid;
    if (traffic.all()) break;
  }
  tb.check(traffic.all(), "no cycle with traffic on every port within %llu cycles",
           static_cast<unsigned long long>(kSearchCycles));
  uint64_t last_traffic = tb.cycle() - 1;
  tb.progress("cycle %llu: trigger, burst %u of %llu mid-data, AXI4-Lite write half taken (%s), link words in and out",
              static_cast<unsigned long long>(last_traffic), tb.dma_memory.outstanding(),
              static_cast<unsigned long long>(tb.dma_memory.bursts_accepted()),
              lite.address ? "address" : "data");

  // Assert rst_ni in the next cycle. Two accesses are queued while it is
  // low, so that they are presented from the cycle in which it rises.
  tb.set_reset(true);
  uint64_t reset_cycle = tb.cycle();
  unsigned faults = 0;
  for (unsigned n = 0; n < kResetCycles; ++n) {
    tb.tick();
    faults += check_closed(tb, tb.cycle() - 1, true, true, faults);
  }
  tb.axil.set_stall(0.0);
  size_t id_read = tb.axil.issue_read(KRK_WIN_GLOBAL + KRK_ID);
  size_t scratch_write = tb.axil.issue_write(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x600dcafe);
  tb.set_reset(false);
  uint64_t release = tb.cycle();

  // Nothing is accepted until the synchronizer releases the logic, and
  // bready is high from the third cycle after rst_ni rises
  unsigned bready_low = 0;
  uint64_t first_accept = 0;
  for (unsigned n = 0; n < kWatchAfter; ++n) {
    tb.tick();
    uint64_t cycle = tb.cycle() - 1;
    const PinInputs& in = tb.port_inputs();
    const PinOutputs& out = tb.port_outputs();
    if (n < kReleaseCycles) {
      faults += check_closed(tb, cycle, false, true, faults);
    } else if (!out.axi.bready) {
      ++bready_low;
    }
    bool accepted = (in.axil.awvalid && out.axil.awready) || (in.axil.arvalid && out.axil.arready);
    if (accepted && first_accept == 0) first_accept = cycle;
    if (!out.triggers.empty() || out.link.tx_valid || out.axi.awvalid || out.axi.wvalid) {
      ++faults;
      if (faults <= kReportLimit) tb.fail("cycle %llu after the reset: a master port is not idle",
                                          static_cast<unsigned long long>(cycle));
    }
  }
  tb.check(faults == 0, "%u port faults around the chip reset", faults);
  tb.check(bready_low == 0, "bready low in %u cycles from the third cycle after rst_ni rose", bready_low);
  tb.check(first_accept >= release + kReleaseCycles, "first AXI4-Lite transfer accepted in cycle %llu, rst_ni rose in %llu",
           static_cast<unsigned long long>(first_accept), static_cast<unsigned long long>(release));
  tb.progress("rst_ni low in cycles %llu to %llu, accesses presented from %llu and first accepted in %llu",
              static_cast<unsigned long long>(reset_cycle), static_cast<unsigned long long>(release - 1),
              static_cast<unsigned long long>(release), static_cast<unsigned long long>(first_accept));

  // The first accesses answer as after any reset
  tb.wait_until([&] { return tb.axil.operation(id_read).done && tb.axil.operation(scratch_write).done; }, 400,
                "the first accesses after the reset");
  const auto& id = tb.axil.operation(id_read);
  tb.check(id.resp == Resp::Okay && id.data == KRK_ID_VALUE, "ID read presented from the release: %s 0x%08x",
           resp_name(id.resp), id.data);
  tb.check(tb.axil.operation(scratch_write).resp == Resp::Okay, "SCRATCH write presented from the release: %s",
           resp_name(tb.axil.operation(scratch_write).resp));
  tb.axil.set_stall(0.3);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x600dcafe, 0xffffffff, "SCRATCH after the reset");

  // The rest of the cut packet reached a receiver that is off after reset
  tb.tick(200);
  peer.reset();
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_CTRL, 0, 0xffffffff, "RX_CTRL after the reset");
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_PACKET_COUNT, 0, 0xffffffff, "RX_PACKET_COUNT after the reset");
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_FRAMING_ERROR_COUNT, 0, 0xffffffff, "RX_FRAMING_ERROR_COUNT after the reset");
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_SEQUENCE, 0, KRK_LK_RX_SEQUENCE_EXPECTED, "RX_SEQUENCE after the reset");
  tb.expect_read(KRK_WIN_LINK + KRK_LK_TX_CTRL, 0, 0xffffffff, "TX_CTRL after the reset");
  tb.expect_read(KRK_WIN_LINK + KRK_LK_TX_SEQUENCE, 0, 0xffffffff, "TX_SEQUENCE after the reset");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_CTRL, 0, 0xffffffff, "DMA CTRL after the reset");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_HEAD, 0, 0xffffffff, "HEAD after the reset");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_STATUS, 0, 0xffffffff, "DMA STATUS after the reset");
  for (unsigned s = 0; s < 2; ++s) {
    tb.expect_read(krk_seq_reg(s, KRK_SQ_STATUS), KRK_SEQ_IDLE, 0xffff, "STATUS after the reset");
    tb.expect_read(krk_seq_reg(s, KRK_SQ_TQ_STATUS), 0, 0x1ff, "TQ_STATUS after the reset");
  }
  tb.expect_read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, 0, 0x3ff, "IRQ_STATUS after the reset");

  // Let the converter responses of the old readouts run out, with no
  // trigger, packet or burst from the chip
  size_t triggers = tb.wavegen.triggers().size();
  size_t packets = tb.link.sent().size();
  size_t bursts = tb.dma_memory.burst_log().size();
  tb.tick(5200);
  tb.check(tb.wavegen.triggers().size() == triggers, "%zu triggers after the chip reset",
           tb.wavegen.triggers().size() - triggers);
  tb.check(tb.link.sent().size() == packets, "%zu link packets after the chip reset", tb.link.sent().size() - packets);
  tb.check(tb.dma_memory.burst_log().size() == bursts, "%zu DMA bursts after the chip reset",
           tb.dma_memory.burst_log().size() - bursts);

  // A full active-reset round on a new ring, checked against the model
  tb.progress("active reset after the chip reset");
  tb.dma_memory.set_stall(0.2, 0.2);
  RingReader ring(tb);
  RingSetup setup;
  setup.size = 1u << 20;
  ring.watch(setup);
  setup_readout(tb, 0);
  align(tb);
  tb.qubits.set_state(0, 1);
  tb.load_program(0, reset_loop(3).words());
  start(tb, 1);
  wait_stopped(tb, 1, 6000);
  settle(tb, 200);
  tb.check(tb.qubits.state(0) == 0, "after the chip reset: qubit ends in state %u", tb.qubits.state(0));
  tb.check(tb.qubits.readouts().size() >= 3, "after the chip reset: %zu readouts", tb.qubits.readouts().size());
  check_sequencer(tb, 0, "after the chip reset");
  check_last_result(tb, 0, "after the chip reset");
  check_result_count(tb, 0);
  check_errors(tb, "after the chip reset");
  ring.close("ring after the chip reset");
}

}  // namespace krk::tests
