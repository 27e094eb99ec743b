// Link packets of another format version

#include "format.h"

namespace krk::tests {
namespace {

constexpr unsigned kDefaultState = 3;
constexpr uint32_t kRecordChannels = 0x7;
constexpr int32_t kLongAgo = -2000;
constexpr unsigned kLead = 100;
constexpr unsigned kOpenAge = 50;

// Packets of the test in sending order: timestamp offset from the start,
// sequence number, version field, channel, serial and state of their one
// result
struct Packet {
  uint64_t offset;
  uint16_t sequence;
  unsigned version;
  unsigned channel;
  unsigned serial;
  unsigned state;
  const char* name;
};
constexpr Packet kPackets[] = {
    {150, 0, kFormatVersion, 0, 1, 1, "version 2, sets the expectation"},
    {200, 1, 0, 1, 2, 1, "version field 0 from a chip of the released format"},
    {250, 2, kFormatVersion, 2, 3, 0, "version 2 after the dropped packet, a gap"},
    {380, 3, 3, 1, 4, 1, "version 3"},
    {500, 4, kFormatVersion, 2, 5, 1, "version 2 after the wait on version 3 ended, a gap"},
};

// Wait deadlines from the cursor at kLead: the wait on the version 0
// packet is still pending when the gap arrives, the one on the version 3
// packet has ended before it
constexpr uint32_t kFirstTimeout = 300;
constexpr uint32_t kGapTimeout = 200;
constexpr uint32_t kQuietTimeout = 350;
constexpr uint32_t kLastTimeout = 600;

as::Program wait_program() {
  as::Program p;
  p << as::advance(kLead) << as::arm(0, as::REMOTE, 0, 1, kLongAgo) << as::arm(1, as::REMOTE, 1, 2, kLongAgo)
    << as::arm(2, as::REMOTE, 2, 3, kLongAgo) << as::wait(0, 1, kDefaultState, kFirstTimeout)
    << as::wait(1, 2, kDefaultState, kGapTimeout) << as::wait(2, 3, kDefaultState, kFirstTimeout)
    << as::arm(3, as::REMOTE, 1, 4, kLongAgo) << as::wait(3, 4, kDefaultState, kQuietTimeout)
    << as::arm(0, as::REMOTE, 2, 5, kLongAgo) << as::wait(0, 5, kDefaultState, kLastTimeout) << as::halt();
  return p;
}

}  // namespace

KRK_TEST(link_version, false) {
  tb.set_watchdog(60000);
  align(tb);
  tb.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, kRecordChannels);
  tb.load_program(0, wait_program().words());
  uint64_t start_ts = start(tb, 0x1);

  // Send each packet at its time, with a good CRC
  for (const Packet& packet : kPackets) {
    run_to(tb, start_ts + packet.offset);
    LinkResult result;
    result.channel = packet.channel;
    result.serial = packet.serial;
    result.state = packet.state;
    result.open = tb.ts() - kOpenAge;
    uint32_t entry = packet.version == 0 ? released_entry_word(result) : entry_word(result);
    send_link_words(tb, link_words(packet.sequence, packet.version, {entry}));
    tb.progress("packet %u: %s", packet.sequence, packet.name);
  }
  wait_stopped(tb, 0x1, 4000);
  settle(tb, 300);

  // Results of dropped packets fill no wait. The wait on the version 0
  // packet sees the gap before its deadline, the one on version 3 does not.
  const uint32_t expected[] = {
      remote_word(1),
      kDefaultState | ((FLAG_TIMEOUT | FLAG_LINK_GAP) << 2),
      remote_word(0),
      kDefaultState | (FLAG_TIMEOUT << 2),
      remote_word(1),
  };
  for (unsigned r = 1; r <= 5; ++r) {
    uint32_t word = read_reg(tb, 0, r);
    tb.check(word == expected[r - 1], "r%u: result word 0x%x, expected 0x%x", r, word, expected[r - 1]);
    tb.progress("r%u: result word 0x%x (%s)", r, word, flags_str(word >> 2).c_str());
  }

  // Counters
  struct Counter {
    uint32_t offset;
    const char* name;
    uint32_t value;
  };
  const Counter counters[] = {{KRK_LK_RX_PACKET_COUNT, "RX_PACKET_COUNT", 3},
                              {KRK_LK_RX_CRC_ERROR_COUNT, "RX_CRC_ERROR_COUNT", 0},
                              {KRK_LK_RX_FRAMING_ERROR_COUNT, "RX_FRAMING_ERROR_COUNT", 0},
                              {KRK_LK_RX_GAP_COUNT, "RX_GAP_COUNT", 2},
                              {kRxVersionErrorCount, "RX_VERSION_ERROR_COUNT", 2},
                              {kRxChannelDropCount, "RX_CHANNEL_DROP_COUNT", 0}};
  for (const Counter& counter : counters) tb.expect_read(link_reg(counter.offset), counter.value, 0xffffffff, counter.name);
  tb.expect_read(link_reg(KRK_LK_RX_SEQUENCE), KRK_LK_RX_SEQUENCE_EXPECTED | 5, 0x1ffff, "RX_SEQUENCE");

  // Receiver records in ring order: version, gap, version, gap
  settle(tb, 200);
  const std::pair<unsigned, uint64_t> records[] = {{CAUSE_LINK_VERSION, (0u << 16) | 1},
                                                   {CAUSE_LINK_GAP, (1u << 16) | 2},
                                                   {CAUSE_LINK_VERSION, (3u << 16) | 3},
                                                   {CAUSE_LINK_GAP, (3u << 16) | 4}};
  std::vector<ErrorRecord> found = ring_errors(tb, SOURCE_LINK_RX);
  tb.check(found.size() == std::size(records), "%zu receiver records on the ring, expected %zu", found.size(),
           std::size(records));
  for (size_t n = 0; n < std::min(found.size(), std::size(records)); ++n) {
    uint64_t mask = found[n].cause == CAUSE_LINK_GAP ? 0xffffffffffu : 0xffffffu;
    tb.check(found[n].cause == records[n].first && (found[n].detail & mask) == records[n].second,
             "receiver record %zu: %s, expected cause 0x%02x detail 0x%llx", n, found[n].str().c_str(),
             records[n].first, static_cast<unsigned long long>(records[n].second));
  }
  tb.check(ring_errors(tb, SOURCE_LINK_RX_CHANNEL).empty(), "a channel drop record was written");

  // Only the packets of version 2 reach the record path
  std::vector<ResultRecord> remote = ring_remote_results(tb);
  expect_remote_records(tb, kRecordChannels);
  tb.check(remote.size() == 3, "%zu remote result records, expected 3", remote.size());
  for (const ResultRecord& record : remote) {
    bool dropped = record.channel == 1;
    tb.check(!dropped, "remote record %s comes from a dropped packet", record.str().c_str());
  }

  check_receiver(tb, "link version");
  check_sequencer(tb, 0, "link version");
  check_errors(tb, "link version");
  check_irq(tb);
}

}  // namespace krk::tests
