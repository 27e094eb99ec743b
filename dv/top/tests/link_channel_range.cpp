// Link entries of channels the receiver lacks

#include "format.h"

namespace krk::tests {
namespace {

constexpr unsigned kDefaultState = 3;
constexpr uint32_t kRecordChannels = 0xffffffffu;
constexpr int32_t kLongAgo = -2000;
constexpr unsigned kLead = 100;
constexpr unsigned kOpenAge = 40;
constexpr uint32_t kWaitTimeout = 500;
constexpr unsigned kMiddle = kChannels / 2;
constexpr unsigned kHighest = kChannels - 1;
constexpr unsigned kEntryTaint = 1u << 1;

// Detail fields of a channel drop record: count, lowest channel, sequence
constexpr uint64_t kDropDetailMask = (uint64_t{0x1f} << 32) | (uint64_t{0x1f} << 24) | 0xffff;
uint64_t drop_detail(unsigned dropped, unsigned lowest, uint16_t sequence) {
  return (uint64_t{dropped} << 32) | (uint64_t{lowest} << 24) | sequence;
}

struct Entry {
  unsigned channel;
  unsigned serial;
  unsigned state;
  unsigned flags;
};

// Packets in sending order. The second jumps a sequence number, so it is
// a gap too, and the third has only absent channels, the lower one last.
struct Packet {
  uint64_t offset;
  uint16_t sequence;
  std::vector<Entry> entries;
  unsigned dropped;
  unsigned lowest;
  const char* name;
};
std::vector<Packet> packets() {
  return {
      {150,
       0,
       {{0, 1, 1, 0}, {kMiddle, 2, 0, kEntryTaint}, {kHighest, 3, 1, 0}, {kChannels, 4, 1, 0}, {kMaskTopBit, 5, 0, 0}},
       2,
       kChannels,
       "three present channels, the lowest absent one and channel 31"},
      {250, 2, {{1, 6, 1, 0}, {kChannels + 3, 7, 1, 0}}, 1, kChannels + 3, "a gap with one present and one absent channel"},
      {350, 3, {{kMaskTopBit, 8, 1, 0}, {kChannels + 1, 9, 1, 0}}, 2, kChannels + 1, "absent channels only"},
  };
}

// Waits on every present entry
as::Program wait_program() {
  as::Program p;
  p << as::advance(kLead) << as::arm(0, as::REMOTE, 0, 1, kLongAgo) << as::arm(1, as::REMOTE, kMiddle, 2, kLongAgo)
    << as::arm(2, as::REMOTE, kHighest, 3, kLongAgo) << as::arm(3, as::REMOTE, 1, 6, kLongAgo);
  for (unsigned slot = 0; slot < 4; ++slot) p << as::wait(slot, slot + 1, kDefaultState, kWaitTimeout);
  p << as::halt();
  return p;
}

}  // namespace

KRK_TEST(link_channel_range, false) {
  tb.set_watchdog(60000);
  align(tb);
  tb.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, kRecordChannels);
  tb.load_program(0, wait_program().words());
  uint64_t start_ts = start(tb, 0x1);

  // Send the packets
  unsigned dropped_total = 0;
  for (const Packet& packet : packets()) {
    run_to(tb, start_ts + packet.offset);
    std::vector<uint32_t> entries;
    for (const Entry& entry : packet.entries) {
      LinkResult result;
      result.channel = entry.channel;
      result.serial = entry.serial;
      result.state = entry.state;
      result.flags = entry.flags;
      result.open = tb.ts() - kOpenAge;
      entries.push_back(entry_word(result));
    }
    send_link_words(tb, link_words(packet.sequence, kFormatVersion, entries));
    dropped_total += packet.dropped;
    tb.progress("packet %u: %s, %u entries to drop", packet.sequence, packet.name, packet.dropped);
  }
  wait_stopped(tb, 0x1, 4000);
  settle(tb, 300);

  // Present entries fill their waits
  const uint32_t expected[] = {remote_word(1), remote_word(0, FLAG_TAINT), remote_word(1), remote_word(1)};
  for (unsigned r = 1; r <= 4; ++r) {
    uint32_t word = read_reg(tb, 0, r);
    tb.check(word == expected[r - 1], "r%u: result word 0x%x, expected 0x%x", r, word, expected[r - 1]);
  }

  // Counters
  tb.expect_read(link_reg(kRxChannelDropCount), dropped_total, 0xffffffff, "RX_CHANNEL_DROP_COUNT");
  tb.expect_read(link_reg(KRK_LK_RX_PACKET_COUNT), 3, 0xffffffff, "RX_PACKET_COUNT");
  tb.expect_read(link_reg(KRK_LK_RX_GAP_COUNT), 1, 0xffffffff, "RX_GAP_COUNT");
  tb.expect_read(link_reg(kRxVersionErrorCount), 0, 0xffffffff, "RX_VERSION_ERROR_COUNT");
  tb.expect_read(link_reg(KRK_LK_RX_FRAMING_ERROR_COUNT), 0, 0xffffffff, "RX_FRAMING_ERROR_COUNT");
  tb.expect_read(link_reg(KRK_LK_RX_SEQUENCE), KRK_LK_RX_SEQUENCE_EXPECTED | 4, 0x1ffff, "RX_SEQUENCE");
  tb.progress("%u entries dropped in three packets", dropped_total);

  // One channel record per packet
  settle(tb, 200);
  std::vector<Packet> sent = packets();
  std::vector<ErrorRecord> drops = ring_errors(tb, SOURCE_LINK_RX_CHANNEL);
  tb.check(drops.size() == sent.size(), "%zu channel drop records on the ring, expected %zu", drops.size(), sent.size());
  for (size_t n = 0; n < std::min(drops.size(), sent.size()); ++n) {
    uint64_t detail = drop_detail(sent[n].dropped, sent[n].lowest, sent[n].sequence);
    tb.check(drops[n].cause == CAUSE_LINK_CHANNEL && (drops[n].detail & kDropDetailMask) == detail,
             "channel drop record %zu: %s, expected cause 0x%02x detail 0x%llx", n, drops[n].str().c_str(),
             CAUSE_LINK_CHANNEL, static_cast<unsigned long long>(detail));
    tb.progress("channel drop record %zu: %s", n, drops[n].str().c_str());
  }

  // The gap of the second packet has its own record, of the same timestamp
  std::vector<ErrorRecord> gaps = ring_errors(tb, SOURCE_LINK_RX);
  tb.check(gaps.size() == 1, "%zu receiver records on the ring, expected the one gap", gaps.size());
  if (!gaps.empty()) {
    tb.check(gaps[0].cause == CAUSE_LINK_GAP && (gaps[0].detail & 0xffffffffffu) == ((1u << 16) | 2),
             "gap record %s, expected cause 0x52 detail 0x10002", gaps[0].str().c_str());
    if (drops.size() > 1) {
      tb.check(gaps[0].timestamp == drops[1].timestamp, "gap record at %llu, channel drop record of its packet at %llu",
               static_cast<unsigned long long>(gaps[0].timestamp), static_cast<unsigned long long>(drops[1].timestamp));
    }
  }

  // Remote records of present channels only
  std::vector<ResultRecord> remote = ring_remote_results(tb);
  expect_remote_records(tb, kRecordChannels);
  tb.check(remote.size() == 4, "%zu remote result records, expected 4", remote.size());
  for (const ResultRecord& record : remote) {
    tb.check(record.channel < kChannels, "remote record %s of an absent channel", record.str().c_str());
  }

  check_receiver(tb, "channel range");
  check_sequencer(tb, 0, "channel range");
  check_errors(tb, "channel range");
  check_irq(tb);
}

}  // namespace krk::tests
