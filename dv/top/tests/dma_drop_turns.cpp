// Buffered records between overflow records on a ring freed one index at a time

#include <algorithm>
#include <map>
#include <tuple>

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

constexpr uint32_t kLocalChannels = 0x0003;
constexpr unsigned kPackets = 320;
constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;

// A local result reaches the record path one cycle after the discriminator
// and is picked within 16 cycles while the buffer takes one record per cycle
constexpr uint64_t kEntryBound = 1 + 16;

// With no burst for this long the ring is full and the host frees one index
constexpr uint64_t kKick = 64;

unsigned record_type(const Beat& beat) { return (beat[3] >> 28) & 7; }

}  // namespace

KRK_TEST(dma_drop_turns, true) {
  tb.set_watchdog(400000);
  RingReader ring(tb);
  setup_record_channels(tb, kLocalChannels, 48);
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, 0xffff);
  tb.dma_memory.set_stall(0.0, 0.0);
  tb.dma_memory.set_response_delay(2, 4);

  // Set up a ring that the host reads but frees one index at a time
  RingSetup setup;
  setup.size = 32;
  ring.watch(setup);
  std::unique_ptr<LinkPeer> peer(new LinkPeer(tb, ring));
  peer->set_recorded(0xffff);
  size_t first_burst = tb.dma_memory.burst_log().size();
  size_t first_beat = tb.dma_memory.records().size();

  // Flood the record path with remote results while two channels run windows
  tb.progress("%u packets of sixteen remote results, windows on channels 0x%04x, ring of %u records", kPackets,
              kLocalChannels, setup.size);
  peer->send(0xffff, kPackets);
  WindowPlan plan;
  plan.pairs = 8;
  plan.repeats = 3;
  for (unsigned s = 0; s < 16; ++s) {
    if ((kLocalChannels >> s) & 1) tb.load_program(s, window_program(tb, plan).words());
  }
  start(tb, kLocalChannels, 200);

  // Free one index right after each burst start
  size_t bursts_seen = first_burst;
  uint64_t last_burst = tb.cycle();
  unsigned returns = 0;
  auto running = [&] {
    for (unsigned s = 0; s < 16; ++s) {
      model::SequencerView view = tb.model.sequencer(s);
      if (((kLocalChannels >> s) & 1) && (view.state == KRK_SEQ_RUNNING || view.aq_occupancy > 0)) return true;
    }
    return false;
  };
  while (!peer->idle() || running()) {
    ring.poll(false);
    size_t bursts = tb.dma_memory.burst_log().size();
    if (bursts > bursts_seen || tb.cycle() - last_burst > kKick) {
      if (bursts > bursts_seen) last_burst = tb.cycle();
      bursts_seen = bursts;
      if (ring.return_tail(1) > 0) {
        ++returns;
        last_burst = tb.cycle();
      }
      continue;
    }
    tb.tick();
  }
  size_t last_flood_burst = tb.dma_memory.burst_log().size();
  tb.progress("flood over: %zu bursts, %u indices freed one at a time", last_flood_burst - first_burst, returns);

  // Free the whole ring and let it drain
  uint64_t quiet_from = tb.cycle();
  uint64_t visible = ring.visible_count();
  while (tb.cycle() - quiet_from < 600) {
    ring.poll(false);
    ring.return_tail(setup.size);
    tb.tick(16);
    if (ring.visible_count() != visible || !tb.dma_memory.idle()) quiet_from = tb.cycle();
    visible = ring.visible_count();
  }
  peer.reset();

  // Split the beats into bursts, which send their data in address order
  const auto& log = tb.dma_memory.burst_log();
  const auto& beats = tb.dma_memory.records();
  struct Burst {
    uint64_t start = 0;
    size_t first = 0;
    unsigned beats = 0;
    bool overflow = false;
  };
  std::vector<Burst> bursts;
  size_t beat = first_beat;
  for (size_t n = first_burst; n < log.size(); ++n) {
    Burst burst;
    burst.start = log[n].valid_cycle - 1;
    burst.first = beat;
    burst.beats = log[n].beats;
    burst.overflow = beat < beats.size() && record_type(beats[beat]) == RECORD_OVERFLOW;
    beat += log[n].beats;
    bursts.push_back(burst);
  }
  tb.check(beat == beats.size(), "bursts hold %zu beats, the slave took %zu", beat - first_beat,
           beats.size() - first_beat);

  // Cycle in which each local result reached the record path, from the model
  std::map<std::tuple<unsigned, unsigned, uint64_t>, uint64_t> arrival;
  for (const model::Result& result : tb.model.take_results()) {
    if (!((kLocalChannels >> result.channel) & 1)) continue;
    arrival[{result.channel, result.serial, result.open_time & kOpenMask}] = result.cycle_last + 1;
  }

  // Local records with their burst and arrival
  struct Written {
    size_t burst = 0;
    uint64_t arrival = 0;
    ResultRecord record;
  };
  std::vector<Written> written;
  for (size_t n = 0; n < bursts.size(); ++n) {
    for (unsigned k = 0; k < bursts[n].beats; ++k) {
      const Beat& words = beats[bursts[n].first + k];
      if (record_type(words) != RECORD_RESULT) continue;
      uint32_t raw[4] = {words[0], words[1], words[2], words[3]};
      ResultRecord record = decode_result(raw);
      auto found = arrival.find({record.channel, record.serial, record.open_time & kOpenMask});
      if (found == arrival.end()) continue;
      written.push_back(Written{n, found->second, record});
    }
  }

  // After an overflow record written alone, a burst that starts while a
  // record waits carries no overflow record. A local record that reached the
  // record path kEntryBound cycles before that start and is written later
  // was waiting then.
  unsigned alone = 0;
  unsigned turns = 0;
  unsigned broken = 0;
  size_t next_written = 0;
  for (size_t n = 1; n < bursts.size(); ++n) {
    const Burst& previous = bursts[n - 1];
    const Burst& burst = bursts[n];
    if (!(previous.overflow && previous.beats == 1)) continue;
    bool flooding = n < last_flood_burst - first_burst;
    alone += flooding;
    if (!burst.overflow) {
      turns += flooding;
      continue;
    }
    while (next_written < written.size() && written[next_written].burst <= n) ++next_written;
    bool waited = burst.beats > 1;
    const Written* witness = nullptr;
    for (size_t w = next_written; w < written.size() && !waited; ++w) {
      if (written[w].arrival + kEntryBound < burst.start) {
        waited = true;
        witness = &written[w];
      }
    }
    if (!waited) continue;
    if (++broken <= 6) {
      if (witness) {
        tb.fail("burst %zu starts in cycle %llu with an overflow record after one written alone, while %s, "
                "which reached the record path in cycle %llu, waits for burst %zu",
                n, static_cast<unsigned long long>(burst.start), witness->record.str().c_str(),
                static_cast<unsigned long long>(witness->arrival), witness->burst);
      } else {
        tb.fail("burst %zu starts in cycle %llu with an overflow record and %u buffered records after an overflow "
                "record written alone",
                n, static_cast<unsigned long long>(burst.start), burst.beats - 1);
      }
    }
  }
  tb.check(broken == 0, "%u bursts after an overflow record written alone carried another overflow record while "
           "records waited", broken);
  tb.check(alone > 0 && turns > 0, "during the flood %u overflow records were written alone and %u bursts of "
           "buffered records followed them; the test needs both", alone, turns);

  // Bursts that started while each local record was surely in the buffer
  size_t longest = 0;
  for (const Written& entry : written) {
    size_t waited = 0;
    for (size_t n = 0; n < entry.burst; ++n) waited += bursts[n].start > entry.arrival + kEntryBound;
    longest = std::max(longest, waited);
  }
  tb.progress("during the flood %u overflow records alone and %u turns of buffered records; %zu local records "
              "written, none waiting for more than %zu bursts",
              alone, turns, written.size(), longest);

  // Every record is on the ring in order per source or counted in the
  // overflow records, and the counts agree with the registers
  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  rules.errors_may_drop = true;
  model::RecordModel::Counts counts = ring.check("ring freed one index at a time", rules);
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint64_t missing = counts.local_missing + counts.remote_missing + counts.error_missing;
  tb.progress("%s; DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u", counts.str().c_str(), ring_drops,
              path_drops, collector_drops);
  tb.check(counts.unexpected == 0, "%llu records on the ring that the model did not make",
           static_cast<unsigned long long>(counts.unexpected));
  tb.check(path_drops > 0, "the flood dropped nothing in the record path");
  tb.check(counts.overflow_total == ring_drops, "overflow records count %llu dropped at the ring, DROP_COUNT %u",
           static_cast<unsigned long long>(counts.overflow_total), ring_drops);
  tb.check(counts.overflow_path_total == path_drops,
           "overflow records count %llu dropped in the record path, RECORD_DROP_COUNT %u",
           static_cast<unsigned long long>(counts.overflow_path_total), path_drops);
  tb.check(missing == counts.overflow_total + counts.overflow_path_total + collector_drops,
           "%llu records missing, the overflow records and ERROR_DROP_COUNT hold %llu",
           static_cast<unsigned long long>(missing),
           static_cast<unsigned long long>(counts.overflow_total + counts.overflow_path_total + collector_drops));
  ring.check_registers("after the flood");
}

}  // namespace krk::tests
