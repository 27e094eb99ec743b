// Overflow counts kept across a ring set-up

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

#include <memory>

namespace krk::tests {

namespace {

constexpr unsigned kFillPackets = 40;
constexpr unsigned kLaterPackets = 4;
constexpr uint32_t kLocalChannels = 0x0003;

}  // namespace

KRK_TEST(dma_setup_overflow, true) {
  tb.set_watchdog(200000);
  RingReader ring(tb);
  setup_record_channels(tb, kLocalChannels, kWindowMin);
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, kChannelMask);
  tb.dma_memory.set_stall(0.1, 0.1);
  tb.dma_memory.set_response_delay(4, 16);

  // Set up a small ring that the host never returns, so it fills and stays
  // full
  RingSetup first;
  first.size = 16;
  ring.watch(first);
  std::unique_ptr<LinkPeer> peer(new LinkPeer(tb, ring));
  peer->set_recorded(kChannelMask);

  // Send packets of sixteen results back to back. They outrun the one record
  // per cycle that the buffer takes, so remote results are dropped in the
  // record path while the full ring drops the buffer's records.
  tb.progress("%u packets of sixteen remote results into a ring of %u records", kFillPackets, first.size);
  peer->send(kChannelMask, kFillPackets);
  tb.wait_until([&] { return peer->idle(); }, 20000, "the peer to send its packets");
  tb.tick(100);

  // Disable, wait for the buffer to drain, and match the full ring
  ring.control(false, false);
  ring.wait_not_busy(20000);
  tb.tick(32);
  ring.poll(false);
  tb.check(ring.visible_count() == first.size - 1, "%llu records written to a ring of %u that the host never returned",
           static_cast<unsigned long long>(ring.visible_count()), first.size);
  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  model::RecordModel::Counts before = ring.check("full ring", rules);
  uint64_t missing = before.local_missing + before.remote_missing + before.error_missing;
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);

  // Count the drops that no overflow record has reported yet
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint64_t pending_ring = ring_drops - before.overflow_total;
  uint64_t pending_path = path_drops - before.overflow_path_total;
  uint64_t pending = missing - before.overflow_total - before.overflow_path_total - collector_drops;
  tb.progress("full ring: DROP_COUNT %u and RECORD_DROP_COUNT %u, %llu and %llu of them pending", ring_drops,
              path_drops, static_cast<unsigned long long>(pending_ring),
              static_cast<unsigned long long>(pending_path));
  tb.check(pending_ring + pending_path == pending,
           "the model misses %llu records that no overflow record reported, the counters hold %llu",
           static_cast<unsigned long long>(pending), static_cast<unsigned long long>(pending_ring + pending_path));
  tb.check(pending_ring > 0 && pending_path > 0,
           "the full ring left %llu ring drops and %llu record path drops pending, the test needs both",
           static_cast<unsigned long long>(pending_ring), static_cast<unsigned long long>(pending_path));

  // Set up a new base and size, then enable
  std::array<uint32_t, 4> first_record{};
  bool seen = false;
  RingSetup second;
  second.base = 0x0000000abcde0000ull;
  second.size = 64;
  second.coalesce_count = 4;
  second.coalesce_timer = 100;
  ring.setup(second);
  ring.on_record([&](const std::array<uint32_t, 4>& words) {
    if (!seen) first_record = words;
    seen = true;
  });
  ring.run(300);

  // Expect the overflow record with both counts first
  unsigned type = (first_record[3] >> 28) & 7;
  if (!seen) tb.fail("no record reached the new ring, expected the overflow record");
  tb.check(!seen || type == RECORD_OVERFLOW, "first record of the new ring has type %u, expected the overflow record",
           type);
  if (seen && type == RECORD_OVERFLOW) {
    tb.check(first_record[0] == pending_ring && first_record[1] == pending_path,
             "overflow record leading the new ring counts %u ring drops and %u record path drops, expected %llu "
             "and %llu",
             first_record[0], first_record[1], static_cast<unsigned long long>(pending_ring),
             static_cast<unsigned long long>(pending_path));
    tb.check((first_record[2] | (first_record[3] & 0x0fffffff)) == 0, "overflow record has non-zero bits 123:64");
  }
  tb.progress("first record of the new ring: 0x%08x %08x %08x %08x", first_record[3], first_record[2],
              first_record[1], first_record[0]);

  // Send later traffic that the new ring takes without a drop
  tb.progress("windows on channels 0x%04x and %u spaced packets", kLocalChannels, kLaterPackets);
  WindowPlan plan;
  plan.pairs = 4;
  for (unsigned s = 0; s < kSequencers; ++s) {
    if ((kLocalChannels >> s) & 1) tb.load_program(s, window_program(tb, plan).words());
  }
  peer->set_gap(300);
  peer->send(kChannelMask, kLaterPackets);
  start(tb, kLocalChannels, 200);
  run_until_stopped(tb, ring, kLocalChannels, 20000);
  tb.wait_until([&] { return peer->idle(); }, 20000, "the peer to send its packets");
  ring.drain(600, 20000);
  peer.reset();

  // Match the new ring against the model. The rule that allows ring drops
  // stays on only because DROP_COUNT still holds the drops of the full ring.
  rules.remote_may_drop = false;
  model::RecordModel::Counts after = ring.check("new ring", rules);
  tb.check(after.local_matched == after.local_expected && after.remote_matched == after.remote_expected,
           "%llu of %llu local and %llu of %llu remote results reached the new ring",
           static_cast<unsigned long long>(after.local_matched), static_cast<unsigned long long>(after.local_expected),
           static_cast<unsigned long long>(after.remote_matched),
           static_cast<unsigned long long>(after.remote_expected));
  tb.check(after.overflow_records == 1 && after.overflow_total == pending_ring &&
               after.overflow_path_total == pending_path,
           "the new ring holds %llu overflow records counting %llu and %llu, expected one counting %llu and %llu",
           static_cast<unsigned long long>(after.overflow_records),
           static_cast<unsigned long long>(after.overflow_total),
           static_cast<unsigned long long>(after.overflow_path_total),
           static_cast<unsigned long long>(pending_ring), static_cast<unsigned long long>(pending_path));
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, ring_drops, 0xffffffff, "new ring: DROP_COUNT");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, path_drops, 0xffffffff, "new ring: RECORD_DROP_COUNT");
  ring.check_registers("after the later traffic");
}

}  // namespace krk::tests
