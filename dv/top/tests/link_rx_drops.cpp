// Peer drop counts at the link receiver

#include <algorithm>
#include <iterator>
#include <utility>
#include <vector>

#include "../ring.h"
#include "../ring_traffic.h"
#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kDefaultState = 3;
constexpr int32_t kLongAgo = -2000;
constexpr unsigned kGapWaitTimeout = 150;
constexpr unsigned kResultWaitTimeout = 300;
constexpr unsigned kQuietWaitTimeout = 400;

// A packet of the test's own: its timestamp offset from the start, sequence
// number, drop count, serial of its channel 0 entry and whether its trailer
// is corrupted
struct Packet {
  uint64_t offset;
  uint16_t sequence;
  unsigned drops;
  unsigned serial;
  bool corrupt;
  const char* name;
};
constexpr Packet kPackets[] = {
    {150, 0, 0, 1, false, "first packet, which sets the expectation"},
    {200, 1, 3, 2, false, "in sequence with three drops"},
    {300, 5, 2, 3, false, "sequence gap and two drops"},
    {350, 6, 0, 4, false, "in sequence without drops"},
    {550, 7, 255, 5, true, "255 drops and a bad CRC"},
    {600, 8, 0, 6, false, "in sequence after the dropped packet"},
};

// Sequencer 0: a wait on a serial never sent across the packet with drops
// only, waits on the results of both packets with drops, then a wait on
// another serial never sent across the packet without drops
as::Program wait_program() {
  as::Program p;
  p << as::advance(100) << as::arm(0, as::REMOTE, 1, 1, kLongAgo) << as::arm(1, as::REMOTE, 0, 2, kLongAgo)
    << as::arm(3, as::REMOTE, 0, 3, kLongAgo) << as::wait(0, 1, kDefaultState, kGapWaitTimeout)
    << as::wait(1, 2, kDefaultState, 10) << as::wait(3, 4, kDefaultState, kResultWaitTimeout)
    << as::arm(2, as::REMOTE, 1, 2, kLongAgo) << as::wait(2, 3, kDefaultState, kQuietWaitTimeout) << as::halt();
  return p;
}

}  // namespace

KRK_TEST(link_rx_drops, false) {
  tb.set_watchdog(40000);
  align(tb);
  RingReader ring(tb);
  RingSetup setup;
  ring.setup(setup);
  tb.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  tb.load_program(0, wait_program().words());
  uint64_t start_ts = start(tb, 0x1);

  // Send each packet at its time
  const unsigned state = 1;
  for (const Packet& packet : kPackets) {
    while (tb.ts() < start_ts + packet.offset) ring.run(std::min<uint64_t>(16, start_ts + packet.offset - tb.ts()));
    model::LinkEntry entry;
    entry.channel = 0;
    entry.serial = packet.serial;
    entry.state = state;
    entry.open_low = static_cast<unsigned>(tb.ts() - 100) & model::kLinkTimeMask;
    std::vector<uint64_t> words = model::link_packet(packet.sequence, {entry}, packet.drops);
    if (packet.corrupt) words.back() ^= 1;
    tb.link.send(packet_signals(words));
    tb.progress("packet %u: %s", packet.sequence, packet.name);
  }
  run_until_stopped(tb, ring, 0x1, 4000);
  ring.drain(300, 20000);

  // The wait across the drops ends with link_gap, the one across the packet
  // without drops does not, and the results of packets with drops are used
  const uint32_t expected[4] = {kDefaultState | ((FLAG_TIMEOUT | FLAG_LINK_GAP) << 2), remote_word(state),
                                kDefaultState | (FLAG_TIMEOUT << 2), remote_word(state)};
  for (unsigned r = 1; r <= 4; ++r) {
    uint32_t word = read_reg(tb, 0, r);
    tb.check(word == expected[r - 1], "r%u: result word 0x%x, expected 0x%x", r, word, expected[r - 1]);
  }

  // One gap for the drops, one for the gap with drops and one after the
  // packet lost to its CRC
  struct Counter {
    uint32_t offset;
    const char* name;
    uint32_t value;
  };
  const Counter counters[] = {{KRK_LK_RX_PACKET_COUNT, "RX_PACKET_COUNT", 5},
                              {KRK_LK_RX_CRC_ERROR_COUNT, "RX_CRC_ERROR_COUNT", 1},
                              {KRK_LK_RX_FRAMING_ERROR_COUNT, "RX_FRAMING_ERROR_COUNT", 0},
                              {KRK_LK_RX_GAP_COUNT, "RX_GAP_COUNT", 3}};
  for (const Counter& counter : counters) {
    tb.expect_read(link_reg(counter.offset), counter.value, 0xffffffff, counter.name);
  }
  tb.expect_read(link_reg(KRK_LK_RX_SEQUENCE), KRK_LK_RX_SEQUENCE_EXPECTED | 9, 0x1ffff, "RX_SEQUENCE");

  // Link records on the ring, in order
  const std::pair<unsigned, uint64_t> records[] = {{CAUSE_LINK_GAP, (1u << 16) | 1},
                                                   {CAUSE_LINK_GAP, (2u << 16) | 5},
                                                   {CAUSE_LINK_CRC, 7},
                                                   {CAUSE_LINK_GAP, (7u << 16) | 8}};
  std::vector<ErrorRecord> found;
  for (const Beat& beat : tb.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) != RECORD_ERROR) continue;
    ErrorRecord record = decode_error(beat.data());
    if (record.source == SOURCE_LINK_RX) found.push_back(record);
  }
  tb.check(found.size() == std::size(records), "%zu link records on the ring, expected %zu", found.size(),
           std::size(records));
  for (size_t n = 0; n < std::min(found.size(), std::size(records)); ++n) {
    uint64_t detail = found[n].detail & (found[n].cause == CAUSE_LINK_GAP ? 0xffffffff : 0xffff);
    tb.check(found[n].cause == records[n].first && detail == records[n].second,
             "link record %zu: %s, expected cause 0x%02x detail 0x%08llx", n, found[n].str().c_str(), records[n].first,
             static_cast<unsigned long long>(records[n].second));
  }

  // The rest against the model
  model::RecordModel::Rules rules;
  model::RecordModel::Counts counts = ring.check("link records", rules);
  tb.check(counts.error_missing == 0 && counts.unexpected == 0, "%llu error records missing, %llu unexpected",
           static_cast<unsigned long long>(counts.error_missing), static_cast<unsigned long long>(counts.unexpected));
  check_receiver(tb, "peer drops");
  check_sequencer(tb, 0, "peer drops");
  check_errors(tb, "peer drops");
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
  check_irq(tb);
}

}  // namespace krk::tests
