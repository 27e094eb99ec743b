// Buffered records between overflow records on a ring freed one index at a time

#include <algorithm>
#include <map>
#include <optional>
#include <tuple>

#include "../ports.h"
#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

constexpr uint32_t kLocalChannels = 0x0003;
constexpr unsigned kPackets = 520;
constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;
constexpr uint32_t kRingSize = 16;
constexpr uint64_t kFillCycles = 400;
constexpr unsigned kMinTurns = 150;
constexpr unsigned kMinLocalTurns = 20;

// A local result reaches the record path one cycle after the discriminator
// and is picked within 16 cycles while the buffer has room
constexpr uint64_t kEntryBound = 1 + 16;

// Burst bound on the oldest waiting record, and its cycle bound under the
// slave conditions of Full ring and overflow record
constexpr size_t kBurstBound = 2;
constexpr uint64_t kCycleBound = 10;

// DMA window writes are in force from h + 3
constexpr uint64_t kTailInForce = 3;

// Without a new address for this long the host frees an index anyway
constexpr uint64_t kKick = 64;

unsigned record_type(const Beat& beat) { return (beat[3] >> 28) & 7; }

}  // namespace

KRK_TEST(dma_drop_turns, true) {
  tb.set_watchdog(600000);
  RingReader ring(tb);
  setup_record_channels(tb, kLocalChannels, 48);
  align(tb);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, 0xffff);
  tb.axil.set_stall(0.0);
  tb.dma_memory.set_stall(1.0, 0.0);
  tb.dma_memory.set_response_delay(2, 4);

  // Set up the smallest ring behind a slave that holds every address
  RingSetup setup;
  setup.size = kRingSize;
  ring.watch(setup);
  std::unique_ptr<LinkPeer> peer(new LinkPeer(tb, ring));
  peer->set_recorded(0xffff);
  size_t first_burst = tb.dma_memory.burst_log().size();
  size_t first_beat = tb.dma_memory.records().size();
  uint64_t first_cycle = tb.cycle();

  // TAIL in force from each cycle, as the host wrote it
  std::vector<std::pair<uint64_t, uint64_t>> tail_log;
  std::vector<size_t> tail_writes;

  // Fill the record buffer with remote results while two channels run windows
  tb.progress("%u packets of sixteen remote results, windows on channels 0x%04x, ring of %u records", kPackets,
              kLocalChannels, kRingSize);
  peer->send(0xffff, kPackets);
  WindowPlan plan;
  plan.pairs = 8;
  plan.repeats = 3;
  for (unsigned s = 0; s < 16; ++s) {
    if ((kLocalChannels >> s) & 1) tb.load_program(s, window_program(tb, plan).words());
  }
  start(tb, kLocalChannels, 200);
  uint64_t fill_end = tb.cycle() + kFillCycles;
  while (tb.cycle() < fill_end) {
    ring.poll(false);
    tb.tick();
  }

  // Note each burst as its address is first presented, the burst having
  // started in the cycle before
  std::vector<uint64_t> presented_starts;
  uint64_t issued = 0;
  bool address_was_valid = false;
  bool accepted_last = false;
  auto tick_held = [&](bool accept) {
    tb.dma_memory.set_stall(accept ? 0.0 : 1.0, 0.0);
    ring.poll(false);
    uint64_t accepted = tb.last_write_accept();
    tb.tick();
    tb.dma_memory.set_stall(1.0, 0.0);
    if (tb.last_write_accept() != accepted) {
      tail_log.emplace_back(tb.last_write_accept() + kTailInForce, ring.returned());
    }
    const AxiSignals& axi = tb.port_outputs().axi;
    if (axi.awvalid && (!address_was_valid || accepted_last)) {
      presented_starts.push_back(tb.cycle() - 2);
      issued += axi.awlen + 1u;
    }
    accepted_last = accept && axi.awvalid;
    address_was_valid = axi.awvalid;
  };

  // Each burst start finds one free index, and the host frees one that is in
  // force in the cycle after it. The slave accepts the held address so that
  // the next burst starts exactly then, so the ring never fills.
  uint64_t lockstep_from = tb.cycle();
  uint64_t start_after_accept = 1;
  uint64_t accept_latency = 1;
  unsigned steps = 0;
  unsigned locked = 0;
  unsigned kicks = 0;
  while (!peer->idle()) {
    uint64_t waited = 0;
    while ((!address_was_valid || !tb.axil.idle()) && !peer->idle()) {
      tick_held(false);
      if (++waited > kKick && tb.axil.idle()) {
        if (auto index = ring.issue_tail(1)) {
          tail_writes.push_back(*index);
          ++kicks;
        }
        waited = 0;
      }
    }
    if (peer->idle()) break;

    int64_t space = static_cast<int64_t>(kRingSize - 1) - static_cast<int64_t>(issued - ring.returned());
    if (space <= 0) {
      if (auto index = ring.issue_tail(1)) tail_writes.push_back(*index);
      tick_held(false);
      continue;
    }
    if (space >= 2) {
      tick_held(true);
      continue;
    }

    // Free one more index and accept the held address so that the next
    // burst starts in h + 2 of that TAIL write
    std::optional<size_t> index = ring.issue_tail(1);
    if (!index) {
      tick_held(false);
      continue;
    }
    tail_writes.push_back(*index);
    uint64_t issue = tb.cycle();
    uint64_t accept_at = issue + accept_latency + 2 - std::min(start_after_accept, accept_latency + 2);
    uint64_t accepted = tb.last_write_accept();
    uint64_t handshake = 0;
    uint64_t accepted_cycle = 0;
    size_t known = presented_starts.size();
    while (presented_starts.size() == known && tb.cycle() < issue + kKick) {
      bool now = accepted_cycle == 0 && tb.cycle() >= accept_at;
      if (now) accepted_cycle = tb.cycle();
      tick_held(now);
      if (handshake == 0 && tb.last_write_accept() != accepted) handshake = tb.last_write_accept();
    }
    ++steps;
    if (handshake != 0) accept_latency = handshake - issue;
    if (presented_starts.size() > known && accepted_cycle != 0) {
      start_after_accept = presented_starts.back() - accepted_cycle;
      locked += handshake != 0 && presented_starts.back() == handshake + 2;
    }
  }
  uint64_t lockstep_to = tb.cycle();
  tb.progress("lockstep over: %u steps, %u with the burst start two cycles after the TAIL handshake, %u kicks",
              steps, locked, kicks);

  // Free the whole ring and let it drain
  tb.dma_memory.set_stall(0.0, 0.0);
  uint64_t quiet_from = tb.cycle();
  uint64_t visible = ring.visible_count();
  while (tb.cycle() - quiet_from < 600) {
    ring.poll(false);
    if (ring.return_tail(kRingSize) > 0) tail_log.emplace_back(tb.last_write_accept() + kTailInForce, ring.returned());
    tb.tick(4);
    if (ring.visible_count() != visible || !tb.dma_memory.idle()) quiet_from = tb.cycle();
    visible = ring.visible_count();
  }
  peer.reset();
  uint64_t last_cycle = tb.cycle();
  for (size_t index : tail_writes) {
    tb.check(tb.axil.operation(index).done && tb.axil.operation(index).resp == Resp::Okay,
             "TAIL write %zu was not answered OKAY", index);
  }

  // Split the beats into bursts, which send their data in address order
  const auto& log = tb.dma_memory.burst_log();
  const auto& beats = tb.dma_memory.records();
  struct Burst {
    uint64_t start = 0;
    uint64_t response = 0;
    bool address_waited = false;
    size_t first = 0;
    unsigned beats = 0;
    bool overflow = false;
    uint32_t ring_drops = 0;
  };
  std::vector<Burst> bursts;
  size_t beat = first_beat;
  for (size_t n = first_burst; n < log.size(); ++n) {
    Burst burst;
    burst.start = log[n].valid_cycle - 1;
    burst.response = log[n].response_cycle;
    burst.address_waited = log[n].address_cycle != log[n].valid_cycle;
    burst.first = beat;
    burst.beats = log[n].beats;
    burst.overflow = beat < beats.size() && record_type(beats[beat]) == RECORD_OVERFLOW;
    burst.ring_drops = burst.overflow ? beats[beat][0] : 0;
    beat += log[n].beats;
    bursts.push_back(burst);
  }
  tb.check(beat == beats.size(), "bursts hold %zu beats, the slave took %zu", beat - first_beat,
           beats.size() - first_beat);

  // Free ring indices in each cycle from TAIL in force and the bursts started
  // before it, and the bursts outstanding
  size_t span = last_cycle - first_cycle + 1;
  std::vector<int64_t> space(span, 0);
  std::vector<unsigned> outstanding(span + 1, 0);
  {
    std::vector<int64_t> delta(span + 1, 0);
    for (const Burst& burst : bursts) {
      if (burst.start + 1 - first_cycle < span) delta[burst.start + 1 - first_cycle] -= burst.beats;
      uint64_t last = std::min<uint64_t>(burst.response, last_cycle);
      for (uint64_t c = burst.start; c <= last; ++c) ++outstanding[c - first_cycle];
    }
    size_t next_tail = 0;
    uint64_t tail = 0;
    int64_t started = 0;
    for (size_t c = 0; c < span; ++c) {
      started += delta[c];
      while (next_tail < tail_log.size() && tail_log[next_tail].first <= first_cycle + c) {
        tail = tail_log[next_tail++].second;
      }
      space[c] = static_cast<int64_t>(kRingSize - 1) + started + static_cast<int64_t>(tail);
    }
  }
  unsigned overfull = 0;
  for (const Burst& burst : bursts) {
    int64_t room = space[burst.start - first_cycle];
    if (room < static_cast<int64_t>(burst.beats) && ++overfull <= 4) {
      tb.fail("burst at cycle %llu has %u beats with %lld ring indices free",
              static_cast<unsigned long long>(burst.start), burst.beats, static_cast<long long>(room));
    }
  }

  // Cycle in which each local result reached the record path, from the model
  std::map<std::tuple<unsigned, unsigned, uint64_t>, uint64_t> arrival;
  for (const model::Result& result : tb.model.take_results()) {
    if (!((kLocalChannels >> result.channel) & 1)) continue;
    arrival[{result.channel, result.serial, result.open_time & kOpenMask}] = result.cycle_last + 1;
  }

  // Buffered records in ring order, local ones with their arrival
  struct Written {
    size_t burst = 0;
    std::optional<uint64_t> arrival;
  };
  std::vector<Written> written;
  for (size_t n = 0; n < bursts.size(); ++n) {
    for (unsigned k = bursts[n].overflow ? 1 : 0; k < bursts[n].beats; ++k) {
      const Beat& words = beats[bursts[n].first + k];
      Written entry;
      entry.burst = n;
      if (record_type(words) == RECORD_RESULT) {
        uint32_t raw[4] = {words[0], words[1], words[2], words[3]};
        ResultRecord record = decode_result(raw);
        auto found = arrival.find({record.channel, record.serial, record.open_time & kOpenMask});
        if (found != arrival.end()) entry.arrival = found->second;
      }
      written.push_back(entry);
    }
  }

  // A ring-full drop between two overflow records shows in the second
  std::vector<bool> ring_drop_before(bursts.size() + 1, false);
  {
    size_t last_overflow = 0;
    for (size_t n = 0; n < bursts.size(); ++n) {
      if (!bursts[n].overflow) continue;
      if (bursts[n].ring_drops > 0) {
        for (size_t m = last_overflow; m <= n; ++m) ring_drop_before[m] = true;
      }
      last_overflow = n;
    }
    for (size_t m = last_overflow; m <= bursts.size(); ++m) ring_drop_before[m] = true;
  }
  auto in_lockstep = [&](const Burst& burst) { return burst.start >= lockstep_from && burst.start < lockstep_to; };

  // After an overflow record written alone, the next burst carries no
  // overflow record while a record waits, unless a ring-full drop came
  // between. Beats behind its overflow record waited, and so did a local
  // record written later that reached the record path kEntryBound cycles
  // before the start: it entered the buffer by then or found it full.
  unsigned alone = 0;
  unsigned turns = 0;
  unsigned local_turns = 0;
  unsigned cancelled = 0;
  unsigned broken = 0;
  size_t next_written = 0;
  for (size_t n = 1; n < bursts.size(); ++n) {
    const Burst& previous = bursts[n - 1];
    const Burst& burst = bursts[n];
    while (next_written < written.size() && written[next_written].burst < n) ++next_written;
    if (!(previous.overflow && previous.beats == 1)) continue;
    bool lockstep = in_lockstep(burst);
    alone += lockstep;
    if (!burst.overflow) {
      turns += lockstep;
      for (size_t w = next_written; w < written.size() && written[w].burst == n; ++w) {
        local_turns += lockstep && written[w].arrival.has_value();
      }
      continue;
    }
    if (burst.ring_drops > 0) {
      cancelled += lockstep;
      continue;
    }
    bool waited = burst.beats > 1;
    uint64_t witness = 0;
    for (size_t w = next_written; w < written.size() && !waited; ++w) {
      if (written[w].arrival && *written[w].arrival + kEntryBound < burst.start) {
        waited = true;
        witness = *written[w].arrival;
      }
    }
    if (!waited) continue;
    if (++broken <= 6) {
      tb.fail("burst %zu starts in cycle %llu with an overflow record and %u buffered records after an overflow "
              "record written alone in cycle %llu, with no ring-full drop between (local record of cycle %llu "
              "waiting)",
              n, static_cast<unsigned long long>(burst.start), burst.beats - 1,
              static_cast<unsigned long long>(previous.start), static_cast<unsigned long long>(witness));
    }
  }
  tb.progress("in lockstep %u overflow records alone, %u turns of buffered records (%u local records in them), "
              "%u turns cancelled by a ring-full drop",
              alone, turns, local_turns, cancelled);
  tb.check(broken == 0, "%u bursts after an overflow record written alone carried another overflow record while "
           "records waited", broken);
  tb.check(turns >= kMinTurns && local_turns >= kMinLocalTurns,
           "in lockstep %u turns of buffered records with %u local records, the test needs %u and %u", turns,
           local_turns, kMinTurns, kMinLocalTurns);

  // The oldest waiting local record is in the first or second burst that
  // starts after it becomes the oldest. It became the oldest no earlier than
  // the start of the burst of the record before it and its arrival, and no
  // later than those with kEntryBound added to the arrival, so the lower
  // count is checked and the upper one is printed.
  size_t longest_bursts = 0;
  size_t longest_bursts_upper = 0;
  uint64_t longest_cycles = 0;
  uint64_t longest_cycles_held = 0;
  unsigned cycle_checked = 0;
  unsigned over_bound = 0;
  for (size_t k = 1; k < written.size(); ++k) {
    const Written& entry = written[k];
    size_t before = written[k - 1].burst;
    if (!entry.arrival || before == entry.burst) continue;
    uint64_t written_at = bursts[entry.burst].start;
    uint64_t earliest = std::max(bursts[before].start, *entry.arrival);
    uint64_t latest = std::max(bursts[before].start, *entry.arrival + kEntryBound);
    if (latest >= written_at) continue;
    bool drops = false;
    for (size_t n = before; n <= entry.burst; ++n) drops = drops || ring_drop_before[n];
    if (drops) continue;
    size_t lower = 0;
    size_t upper = 0;
    for (size_t n = before + 1; n <= entry.burst; ++n) {
      lower += bursts[n].start > latest;
      upper += bursts[n].start > earliest;
    }
    longest_bursts = std::max(longest_bursts, lower);
    longest_bursts_upper = std::max(longest_bursts_upper, upper);
    if (lower > kBurstBound && ++over_bound <= 6) {
      tb.fail("a local record waits %zu bursts as the oldest, from cycle %llu at the latest to the burst at cycle %llu",
              lower, static_cast<unsigned long long>(latest), static_cast<unsigned long long>(written_at));
    }

    // Cycle bound where the slave conditions hold throughout
    bool conditions = true;
    for (uint64_t c = latest; c <= written_at && conditions; ++c) {
      conditions = space[c - first_cycle] > 0 && outstanding[c - first_cycle] < 4;
    }
    for (size_t n = before + 1; n <= entry.burst && conditions; ++n) conditions = !bursts[n].address_waited;
    uint64_t cycles = written_at - latest;
    if (!conditions) {
      longest_cycles_held = std::max(longest_cycles_held, cycles);
      continue;
    }
    ++cycle_checked;
    longest_cycles = std::max(longest_cycles, cycles);
    if (cycles > kCycleBound && ++over_bound <= 6) {
      tb.fail("a local record waits %llu cycles as the oldest under the slave conditions, from cycle %llu at the "
              "latest to the burst at cycle %llu",
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(latest),
              static_cast<unsigned long long>(written_at));
    }
  }
  tb.progress("oldest local record waits at most %zu bursts (%zu counted from its arrival) and %llu cycles behind "
              "a held address",
              longest_bursts, longest_bursts_upper, static_cast<unsigned long long>(longest_cycles_held));
  if (cycle_checked == 0) {
    tb.progress("cycle bound not checked: no wait of a local record met the slave conditions");
  } else {
    tb.progress("oldest local record waits at most %llu cycles in %u waits under the slave conditions",
                static_cast<unsigned long long>(longest_cycles), cycle_checked);
  }
  tb.check(over_bound == 0, "%u waits of the oldest local record past the bound", over_bound);

  // Every record is on the ring in order per source or counted in the
  // overflow records, and the counts agree with the registers
  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  rules.errors_may_drop = true;
  model::RecordModel::Counts counts = ring.check("ring freed one index at a time", rules);
  uint32_t ring_drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  uint32_t path_drops = tb.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  uint32_t collector_drops = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.progress("%s; DROP_COUNT %u, RECORD_DROP_COUNT %u, ERROR_DROP_COUNT %u", counts.str().c_str(), ring_drops,
              path_drops, collector_drops);
  tb.check(counts.unexpected == 0, "%llu records on the ring that the model did not make",
           static_cast<unsigned long long>(counts.unexpected));
  tb.check(path_drops > 0, "the flood dropped nothing in the record path");
  ring.check_losses_counted(counts, ring_drops, path_drops, collector_drops);
  ring.check_registers("after the flood");
}

}  // namespace krk::tests
