// DMA software reset in the middle of a burst

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

KRK_TEST(dma_soft_reset, true) {
  tb.set_watchdog(600000);
  RingReader ring(tb);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);
  AxiMemory& memory = tb.dma_memory;
  memory.set_stall(0.1, 0.1);
  memory.set_response_delay(4, 16);
  RingSetup setup;
  setup.size = 512;
  setup.coalesce_count = 16;
  setup.coalesce_timer = 100;
  ring.setup(setup);

  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = kWindowMin;
  plan.pairs = 8;
  plan.repeats = 8;
  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, kSequencerMask, 200);

  // Assert the reset while a burst has part of its data, with slow
  // responses so that several are outstanding
  ring.run(600);
  memory.set_stall(0.2, 0.5);
  memory.set_response_delay(30, 50);
  ring.run(60);
  ring.set_reading(false);
  tb.wait_until([&] { return memory.mid_burst(); }, 4000, "a burst in the middle of its data");
  tb.progress("software reset with %u bursts outstanding", memory.outstanding());
  uint64_t written = tb.cycle();
  ring.control(true, true);
  uint64_t held = tb.cycle();

  // Outstanding bursts finish and no new one starts
  ring.wait_not_busy(4000);
  tb.check(memory.idle(), "STATUS not busy with a burst outstanding");
  tb.tick(400);
  const auto& log = memory.burst_log();
  unsigned late_bursts = 0;
  for (const auto& burst : log) {
    if (burst.valid_cycle > held + 1) ++late_bursts;
  }
  tb.check(late_bursts == 0, "%u bursts started during the software reset (asserted in cycles %llu to %llu)",
           late_bursts, static_cast<unsigned long long>(written), static_cast<unsigned long long>(held));
  uint32_t drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  tb.progress("%u records dropped while the reset was held", drops);
  tb.check(drops > 0, "no record counted as dropped while the software reset was held");
  ring.set_reading(true);
  unsigned last = ring.poll(false);
  tb.progress("the host read %u records of the bursts finished after the reset", last);

  // Release with the DMA enabled and a read of HEAD right behind; records
  // go to index 0 of the same ring at once
  memory.set_stall(0.1, 0.1);
  memory.set_response_delay(4, 16);
  ring.restart();
  size_t release = tb.axil.issue_write(KRK_WIN_DMA + KRK_DMA_CTRL, KRK_DMA_CTRL_ENABLE);
  size_t head_read = tb.axil.issue_read(KRK_WIN_DMA + KRK_DMA_HEAD);
  size_t status_read = tb.axil.issue_read(KRK_WIN_DMA + KRK_DMA_STATUS);
  tb.wait_until([&] { return tb.axil.operation(release).done; }, 200, "the release");
  ring.note_control(true, false);
  tb.wait_until([&] { return tb.axil.operation(status_read).done; }, 200, "the reads after the release");
  const auto& write = tb.axil.operation(release);
  const auto& head = tb.axil.operation(head_read);
  const auto& status = tb.axil.operation(status_read);
  tb.check(write.resp == Resp::Okay && head.resp == Resp::Okay && status.resp == Resp::Okay,
           "release: responses %s, %s, %s", resp_name(write.resp), resp_name(head.resp), resp_name(status.resp));
  tb.check(head.data == 0, "release: HEAD %u right after the software reset, expected 0", head.data);
  tb.check((status.data & (KRK_DMA_STATUS_ERROR | KRK_DMA_STATUS_ARMED)) == 0,
           "release: STATUS 0x%x right after the software reset", status.data);
  tb.progress("released in cycle %llu, HEAD read in cycle %llu", static_cast<unsigned long long>(write.done_cycle),
              static_cast<unsigned long long>(head.done_cycle));

  // The rest of the traffic reaches the ring
  run_until_stopped(tb, ring, kSequencerMask, 60000);
  ring.drain(600, 40000);
  model::RecordModel::Rules rules;
  model::RecordModel::Counts counts = ring.check("software reset", rules);
  tb.check(counts.local_excused < uint64_t{kChannels} * 2 * plan.pairs * plan.repeats,
           "software reset: every result was excused");
  ring.check_registers("after the software reset");
}

}  // namespace krk::tests
