// DMA write responses across a chip reset and a DMA software reset

#include <memory>

#include "../ports.h"
#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kResetCycles = 8;
// Cycles after rst_ni rises in which the two-stage synchronizer still holds
// the logic in reset
constexpr unsigned kReleaseCycles = 2;
// Cycles the DMA software reset is held once its bursts are complete
constexpr unsigned kHoldCycles = 64;
constexpr unsigned kReportLimit = 4;

// What the ports did while the logic behind them was in reset, which is
// while rst_ni is low and before cycle until. A chip reset closes bready and the
// AXI4-Lite slave. A DMA software reset closes neither, because the bursts
// started before it take their responses and the register window stays open.
struct ClosedPorts {
  bool watching = false;
  bool chip = true;
  uint64_t until = 0;
  uint64_t cycles = 0;
  uint64_t bready_high = 0;
  uint64_t dma_valid = 0;
  uint64_t lite_ready = 0;
  uint64_t first_bad = 0;
  unsigned reports = 0;
};

void watch_closed(Harness& tb, const std::shared_ptr<ClosedPorts>& closed) {
  tb.on_cycle([&tb, closed](uint64_t cycle) {
    if (!closed->watching || !(tb.in_reset() || cycle < closed->until)) return;
    const PinOutputs& out = tb.port_outputs();
    ++closed->cycles;
    bool lite_ready = out.axil.awready || out.axil.wready || out.axil.arready;
    closed->bready_high += out.axi.bready;
    closed->dma_valid += out.axi.awvalid || out.axi.wvalid;
    closed->lite_ready += lite_ready;
    bool bad = out.axi.awvalid || out.axi.wvalid || (closed->chip && (out.axi.bready || lite_ready));
    if (!bad) return;
    if (closed->first_bad == 0) closed->first_bad = cycle;
    if (++closed->reports <= kReportLimit) {
      tb.fail("cycle %llu in reset: bready %d, awvalid %d, wvalid %d, AXI4-Lite ready %d%d%d",
              static_cast<unsigned long long>(cycle), out.axi.bready, out.axi.awvalid, out.axi.wvalid,
              out.axil.awready, out.axil.wready, out.axil.arready);
    }
  });
}

void report_closed(Harness& tb, const ClosedPorts& closed, const std::string& what) {
  tb.progress("%s: %llu cycles held, bready high in %llu, DMA valid in %llu, AXI4-Lite ready in %llu",
              what.c_str(), static_cast<unsigned long long>(closed.cycles),
              static_cast<unsigned long long>(closed.bready_high), static_cast<unsigned long long>(closed.dma_valid),
              static_cast<unsigned long long>(closed.lite_ready));
  tb.check(closed.cycles > 0, "%s: no cycle was watched", what.c_str());
}

// Window traffic on every channel with slow responses, run until at least
// two bursts wait for theirs
void traffic_outstanding(Harness& tb, RingReader& ring, unsigned repeats) {
  AxiMemory& memory = tb.dma_memory;
  memory.set_stall(0.1, 0.1);
  memory.set_response_delay(4, 16);
  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = 8;
  plan.repeats = repeats;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, kSequencerMask, 200);
  ring.run(600);
  memory.set_response_delay(30, 50);
  ring.run(60);
  tb.wait_until([&] { return memory.outstanding() >= 2; }, 4000, "two bursts outstanding");
}

// Accesses queued while the chip is held, so that they are presented from
// the first cycle rst_ni is high
struct FirstAccesses {
  size_t id = 0;
  size_t scratch = 0;
  size_t head = 0;
  size_t status = 0;
  size_t irq = 0;
};

FirstAccesses queue_first_accesses(Harness& tb) {
  FirstAccesses access;
  access.id = tb.axil.issue_read(KRK_WIN_GLOBAL + KRK_ID);
  access.scratch = tb.axil.issue_write(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x5ca1ab1e);
  access.head = tb.axil.issue_read(KRK_WIN_DMA + KRK_DMA_HEAD);
  access.status = tb.axil.issue_read(KRK_WIN_DMA + KRK_DMA_STATUS);
  access.irq = tb.axil.issue_read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  return access;
}

}  // namespace

KRK_TEST(dma_reset_response, true) {
  tb.set_watchdog(900000);
  tb.axil.set_stall(0.0);
  AxiMemory& memory = tb.dma_memory;
  auto closed = std::make_shared<ClosedPorts>();
  watch_closed(tb, closed);

  RingSetup setup;
  setup.size = 512;
  setup.coalesce_count = 16;
  setup.coalesce_timer = 100;
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);

  // Chip reset with responses outstanding, and the slave still presenting
  // one of them until the synchronizer releases the logic
  {
    RingReader ring(tb);
    ring.setup(setup);
    traffic_outstanding(tb, ring, 8);
    tb.progress("chip reset with %u bursts outstanding", memory.outstanding());
  }
  tb.set_reset(true);
  uint64_t reset_start = tb.cycle();
  closed->watching = true;
  tb.present_late_response(Resp::Slverr, reset_start + kResetCycles + kReleaseCycles);
  tb.tick(kResetCycles);
  FirstAccesses first = queue_first_accesses(tb);
  tb.set_reset(false);
  uint64_t release = tb.cycle();
  closed->until = release + kReleaseCycles;
  tb.wait_until([&] { return tb.axil.operation(first.irq).done; }, 400, "the first accesses after the reset");
  closed->watching = false;
  report_closed(tb, *closed, "chip reset");
  tb.check(closed->bready_high == 0, "chip reset: bready high in %llu cycles of reset, first in cycle %llu",
           static_cast<unsigned long long>(closed->bready_high), static_cast<unsigned long long>(closed->first_bad));
  std::optional<uint64_t> taken = tb.late_response_taken();
  tb.check(!taken, "chip reset: stale response taken in cycle %llu, in reset",
           static_cast<unsigned long long>(taken.value_or(0)));
  tb.progress("stale SLVERR response presented from cycle %llu, rst_ni high from cycle %llu, %s",
              static_cast<unsigned long long>(reset_start), static_cast<unsigned long long>(release),
              taken ? ("taken in cycle " + std::to_string(*taken)).c_str() : "never taken");

  // The first accesses answer as after any reset
  const auto& id = tb.axil.operation(first.id);
  tb.check(id.resp == Resp::Okay && id.data == KRK_ID_VALUE, "first read of ID after the reset: %s 0x%08x",
           resp_name(id.resp), id.data);
  tb.check(tb.axil.operation(first.scratch).resp == Resp::Okay, "first SCRATCH write after the reset: %s",
           resp_name(tb.axil.operation(first.scratch).resp));
  const auto& head = tb.axil.operation(first.head);
  const auto& status = tb.axil.operation(first.status);
  const auto& irq = tb.axil.operation(first.irq);
  tb.check(head.resp == Resp::Okay && head.data == 0, "HEAD after the reset: %s %u", resp_name(head.resp), head.data);
  tb.check(status.resp == Resp::Okay && status.data == 0, "DMA STATUS after the reset: %s 0x%x",
           resp_name(status.resp), status.data);
  tb.check(irq.resp == Resp::Okay && (irq.data & 0x3ff) == 0, "IRQ_STATUS after the reset: %s 0x%03x",
           resp_name(irq.resp), irq.data);
  tb.progress("first access presented in cycle %llu, answered in cycle %llu",
              static_cast<unsigned long long>(tb.axil.operation(first.id).issue_cycle),
              static_cast<unsigned long long>(tb.axil.operation(first.id).done_cycle));
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x5ca1ab1e, 0xffffffff, "SCRATCH after the reset");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, 0, KRK_IRQ_DMA_ERROR, "DMA_ERROR after the stale response");

  // A new ring after the reset: the first record goes to index 0 on the
  // first lap, and the traffic reaches the ring in full
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);
  size_t first_burst = memory.burst_log().size();
  ring.setup(setup);
  traffic_outstanding(tb, ring, 8);
  tb.check(memory.burst_log().size() > first_burst && memory.burst_log()[first_burst].addr == setup.base,
           "first burst after the reset not at index 0 of the ring");

  // DMA software reset with responses outstanding. The slave memory model
  // fails the test if bready is low while a burst waits for its response.
  // Once the started bursts are complete the DMA must start no burst until
  // the bit is cleared.
  tb.progress("DMA software reset with %u bursts outstanding", memory.outstanding());
  ring.set_reading(false);
  ring.control(true, true);
  tb.wait_until([&] { return memory.idle(); }, 4000, "the started bursts to finish");
  ring.wait_not_busy(4000);
  *closed = ClosedPorts{};
  closed->chip = false;
  closed->until = ~uint64_t{0};
  closed->watching = true;
  tb.tick(kHoldCycles);
  closed->watching = false;
  tb.check(closed->dma_valid == 0, "software reset: awvalid or wvalid in %llu cycles after the bursts were complete",
           static_cast<unsigned long long>(closed->dma_valid));
  tb.progress("software reset: %llu cycles held, DMA valid in %llu, bready high in %llu",
              static_cast<unsigned long long>(closed->cycles), static_cast<unsigned long long>(closed->dma_valid),
              static_cast<unsigned long long>(closed->bready_high));
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_STATUS, 0, KRK_DMA_STATUS_ERROR, "STATUS error in the software reset");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_HEAD, 0, 0xffffffff, "HEAD in the software reset");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, 0, KRK_IRQ_DMA_ERROR, "DMA_ERROR in the software reset");
  ring.set_reading(true);
  ring.poll(false);

  // Release with HEAD read right behind; the next records go to index 0
  memory.set_response_delay(4, 16);
  ring.restart();
  size_t resumed_burst = memory.burst_log().size();
  size_t released = tb.axil.issue_write(KRK_WIN_DMA + KRK_DMA_CTRL, KRK_DMA_CTRL_ENABLE);
  size_t head_read = tb.axil.issue_read(KRK_WIN_DMA + KRK_DMA_HEAD);
  tb.wait_until([&] { return tb.axil.operation(head_read).done; }, 200, "the release and the HEAD read");
  ring.note_control(true, false);
  tb.check(tb.axil.operation(released).resp == Resp::Okay && tb.axil.operation(head_read).data == 0,
           "release: CTRL write %s, HEAD %u", resp_name(tb.axil.operation(released).resp),
           tb.axil.operation(head_read).data);
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 40000);
  tb.check(memory.burst_log().size() > resumed_burst && memory.burst_log()[resumed_burst].addr == setup.base,
           "first burst after the software reset not at index 0 of the ring");
  model::RecordModel::Rules rules;
  ring.check("after the resets", rules);
  ring.check_registers("after the resets");
}

}  // namespace krk::tests
