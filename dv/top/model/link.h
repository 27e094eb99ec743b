// Feedback link format and the link part of the reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

#include "../records.h"
#include "../sizes.h"

namespace krk::model {

constexpr unsigned kLinkMaxResults = 16;
// From the trailer at the receive port to the router and to the wait units
constexpr unsigned kLinkRouterDelay = 3;
constexpr unsigned kLinkReleaseDelay = 5;
// Results a channel queue of the transmitter holds
constexpr unsigned kLinkQueueDepth = 2;
// Largest drop count a header carries
constexpr unsigned kLinkDropMax = 255;
// A TX_CTRL or RX_CTRL write reads back from the third cycle after its AW
// and W handshakes, because the request reaches the link registers in the
// second cycle and they take it at the end of that cycle
constexpr unsigned kLinkControlDelay = 3;

constexpr unsigned kIrqLink = 8;

// Low bits of the opening cycle that an entry carries
constexpr unsigned kLinkTimeBits = 15;
constexpr uint64_t kLinkTimeMask = (uint64_t{1} << kLinkTimeBits) - 1;

// CRC-16 with polynomial 0x1021 and initial value 0xFFFF over the words,
// most significant bit first, computed one bit at a time
inline uint16_t link_crc(const std::vector<uint64_t>& words) {
  uint16_t crc = 0xFFFF;
  for (uint64_t word : words) {
    for (int bit = 63; bit >= 0; --bit) {
      bool in = (word >> bit) & 1;
      bool top = (crc >> 15) & 1;
      crc = static_cast<uint16_t>(crc << 1);
      if (in != top) crc ^= 0x1021;
    }
  }
  return crc;
}

// A 32-bit result entry
struct LinkEntry {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  unsigned flags = 0;  // erasure, taint, invalid, sync, late, clip in bits 0 to 5
  unsigned open_low = 0;

  uint32_t encode() const {
    return (uint32_t{channel & kFormatIndexMask} << 27) | (uint32_t{serial & 15} << 23) |
           (uint32_t{state & 3} << 21) | (uint32_t{flags & 0x3f} << 15) |
           static_cast<uint32_t>(open_low & kLinkTimeMask);
  }
  static LinkEntry decode(uint32_t word) {
    LinkEntry entry;
    entry.channel = (word >> 27) & kFormatIndexMask;
    entry.serial = (word >> 23) & 15;
    entry.state = (word >> 21) & 3;
    entry.flags = (word >> 15) & 0x3f;
    entry.open_low = static_cast<unsigned>(word & kLinkTimeMask);
    return entry;
  }
  std::string str() const;
};

// Entry flags to result flags and back; the refused flag has no entry bit
inline uint32_t entry_to_result_flags(unsigned entry_flags) {
  uint32_t flags = entry_flags & 0x1f;
  if (entry_flags & 0x20) flags |= FLAG_CLIP;
  return flags;
}

inline unsigned result_to_entry_flags(uint32_t result_flags) {
  unsigned flags = result_flags & 0x1f;
  if (result_flags & FLAG_CLIP) flags |= 0x20;
  return flags;
}

// Builds the words of a packet with a good CRC from raw entries: header of
// any version and count (entries.size() in 47:40), result words and trailer
inline std::vector<uint64_t> link_packet_words(uint16_t sequence, const std::vector<uint32_t>& entries,
                                               unsigned drops = 0, unsigned version = kFormatVersion) {
  std::vector<uint64_t> words;
  words.push_back((uint64_t{sequence} << 48) | (uint64_t{entries.size() & 0xff} << 40) |
                  (uint64_t{drops > kLinkDropMax ? kLinkDropMax : drops} << 32) | (uint64_t{version & 0xff} << 24));
  for (size_t n = 0; n < entries.size(); n += 2) {
    uint64_t low = n + 1 < entries.size() ? entries[n + 1] : 0;
    words.push_back((uint64_t{entries[n]} << 32) | low);
  }
  words.push_back(link_crc(words));
  return words;
}

// Builds a packet of decoded entries
inline std::vector<uint64_t> link_packet(uint16_t sequence, const std::vector<LinkEntry>& entries, unsigned drops = 0,
                                         unsigned version = kFormatVersion) {
  std::vector<uint32_t> raw;
  for (const LinkEntry& entry : entries) raw.push_back(entry.encode());
  return link_packet_words(sequence, raw, drops, version);
}

// A local result that the transmitter must send
struct LinkExport {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  bool state_certain = true;
  uint32_t flags = 0;
  uint32_t flags_uncertain = 0;
  uint64_t open_time = 0;
  uint64_t open_slack = 0;
  uint64_t cycle = 0;       // at the router output, earliest
  uint64_t cycle_last = 0;  // latest
};

// A packet that the transmitter must send. Exact is false when a result's
// cycle is known only to a range, and then only the contents are checked.
struct LinkPacket {
  uint64_t header_cycle = 0;
  uint16_t sequence = 0;
  bool exact = true;
  unsigned drops = 0;
  std::vector<LinkExport> entries;
};

// A remote result as the receiver releases it
struct RemoteRelease {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  uint32_t flags = 0;
  uint64_t open_cycle = 0;
  uint64_t trailer = 0;  // trailer at the receive port
  uint64_t cycle = 0;    // at the wait units
  unsigned epoch = 0;    // in force when the result enters the router
  bool routed = false;
  uint16_t sequence = 0;
  bool gap = false;
  bool carries_result = true;  // else it only carries the gap of its packet
};

struct LinkCounters {
  uint32_t rx_packets = 0;
  uint32_t crc_errors = 0;
  uint32_t framing_errors = 0;
  uint32_t gaps = 0;
  uint32_t version_errors = 0;
  uint32_t channel_drops = 0;
  bool expectation = false;
  uint16_t rx_sequence = 0;
  uint32_t tx_drops = 0;
  uint16_t tx_sequence = 0;
  // Packets predicted with a non-zero drop count, which no register shows
  uint32_t drop_headers = 0;
};

// A control register write waiting for its first cycle
struct LinkControlWrite {
  uint64_t cycle = 0;
  uint32_t offset = 0;
  uint32_t data = 0;
};

// Link state of one chip model
struct Link {
  std::vector<LinkControlWrite> control_writes;

  // Transmitter
  bool tx_enable = false;
  bool tx_soft_reset = false;
  uint32_t export_mask = 0;
  std::array<uint32_t, kChannels> seen_count{};
  std::array<std::deque<LinkExport>, kChannels> tx_queue;
  bool tx_busy = false;
  uint64_t tx_trailer = 0;
  bool tx_exact = true;
  uint32_t header_drops = 0;  // results dropped since the last packet started
  std::vector<LinkPacket> packets;
  std::vector<uint64_t> tx_resets;

  // Receiver
  bool rx_enable = false;
  bool rx_soft_reset = false;
  bool in_packet = false;
  bool discard = false;
  std::vector<uint64_t> words;
  unsigned packet_words = 0;
  LinkCounters counters;
  std::deque<RemoteRelease> pending;
  std::vector<RemoteRelease> released;
  std::array<std::optional<RemoteRelease>, kChannels> kept_release{};
};

}  // namespace krk::model
