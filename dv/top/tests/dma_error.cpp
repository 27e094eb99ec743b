// AXI error responses stop the DMA until its software reset

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

void error_case(Harness& tb, RingReader& ring, Resp resp, unsigned burst_offset) {
  std::string what = std::string(resp_name(resp)) + " response";
  tb.progress("%s on the %uth burst", what.c_str(), burst_offset + 1);
  RingSetup setup;
  setup.size = 256;
  setup.coalesce_count = 4;
  setup.coalesce_timer = 80;
  ring.setup(setup);
  AxiMemory& memory = tb.dma_memory;
  uint64_t first = memory.bursts_accepted();
  uint64_t errored = first + burst_offset;
  memory.clear_errors();
  memory.inject_error(errored, resp);

  WindowPlan plan;
  plan.length = kWindowMin;
  plan.step = 60;
  plan.pairs = 8;
  plan.repeats = 3;
  for (unsigned s = 0; s < 4; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, 0x000f, 200);
  run_until_stopped(tb, ring, 0x000f, 40000);
  ring.run(1000);

  // The burst log tells where the DMA had to stop
  const auto& log = memory.burst_log();
  if (log.size() <= errored || log[errored].response_cycle == 0) {
    tb.fail("%s: the DMA made %zu bursts, fewer than %llu", what.c_str(), log.size() - first,
            static_cast<unsigned long long>(burst_offset + 1));
    return;
  }
  uint64_t stop = log[errored].response_cycle;
  uint64_t before = 0;
  for (uint64_t n = first; n < errored; ++n) before += log[n].beats;
  unsigned late_bursts = 0;
  for (size_t n = errored + 1; n < log.size(); ++n) {
    if (log[n].valid_cycle > stop + 1) ++late_bursts;
  }
  tb.progress("%s: error answered in cycle %llu after %llu records, %zu bursts in all", what.c_str(),
              static_cast<unsigned long long>(stop), static_cast<unsigned long long>(before), log.size() - first);
  tb.check(late_bursts == 0, "%s: %u bursts started after the error response", what.c_str(), late_bursts);
  tb.check(ring.read_count() == before, "%s: host read %llu records, %llu lie before the failed burst", what.c_str(),
           static_cast<unsigned long long>(ring.read_count()), static_cast<unsigned long long>(before));

  // HEAD stops before the failed burst; STATUS and the cause show the error
  uint32_t status = tb.read(KRK_WIN_DMA + KRK_DMA_STATUS);
  tb.check(status & KRK_DMA_STATUS_ERROR, "%s: STATUS 0x%x without the error bit", what.c_str(), status);
  uint32_t head = tb.read(KRK_WIN_DMA + KRK_DMA_HEAD);
  tb.check(head == before % setup.size, "%s: HEAD %u, expected %llu", what.c_str(), head,
           static_cast<unsigned long long>(before % setup.size));
  uint32_t causes = tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  tb.check(causes & KRK_IRQ_DMA_ERROR, "%s: IRQ_STATUS 0x%03x without DMA_ERROR", what.c_str(), causes);

  uint32_t drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  tb.progress("%s: DROP_COUNT %u after the error", what.c_str(), drops);
  tb.check(drops > 0, "%s: no record counted as dropped after the error", what.c_str());

  // Software reset clears the error; the cause is cleared by the host
  ring.control(true, true);
  ring.wait_not_busy(4000);
  tb.check(memory.idle(), "%s: STATUS not busy with a burst outstanding", what.c_str());
  ring.restart();
  ring.control(true, false);
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_STATUS, 0, KRK_DMA_STATUS_ERROR, what + ": STATUS after the software reset");
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_DMA_ERROR);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, 0, KRK_IRQ_DMA_ERROR, what + ": DMA_ERROR after its clear");
  ring.excuse(stop > 800 ? stop - 800 : 0, tb.cycle());
  model::RecordModel::Rules rules;
  ring.check(what, rules);
  tb.write(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0);

  // The DMA runs again on the same ring from index 0
  for (unsigned s = 0; s < 4; ++s) tb.load_program(s, window_program(tb, plan).words());
  start(tb, 0x000f, 200);
  run_until_stopped(tb, ring, 0x000f, 40000);
  ring.drain(600, 20000);
  model::RecordModel::Counts counts = ring.check(what + ", after the software reset", rules);
  tb.check(counts.local_matched == 4ull * kChannels * plan.repeats, "%s: %llu results after the reset, expected %llu",
           what.c_str(), static_cast<unsigned long long>(counts.local_matched), 4ull * kChannels * plan.repeats);
  ring.check_registers(what + ", after the software reset");
}

}  // namespace

KRK_TEST(dma_error, true) {
  tb.set_watchdog(600000);
  RingReader ring(tb);
  setup_record_channels(tb, 0x000f, kWindowMin);
  align(tb);
  tb.dma_memory.set_stall(0.2, 0.2);
  tb.dma_memory.set_response_delay(10, 30);
  error_case(tb, ring, Resp::Slverr, 5);
  error_case(tb, ring, Resp::Decerr, 9);
}

}  // namespace krk::tests
