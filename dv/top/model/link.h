// Feedback link format and the link part of the reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>
#include <string>
#include <vector>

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

constexpr unsigned kSourceLinkTx = 0x70;
constexpr unsigned kCauseLinkCrc = 0x50;
constexpr unsigned kCauseLinkFraming = 0x51;
constexpr unsigned kCauseLinkGap = 0x52;
constexpr unsigned kCauseLinkDrop = 0x53;
constexpr unsigned kIrqLink = 8;

// CRC-16 with polynomial 0x1021 and initial value 0xFFFF over the words,
// most significant bit first, computed one bit at a time
uint16_t link_crc(const std::vector<uint64_t>& words);

// A 32-bit result entry
struct LinkEntry {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  unsigned flags = 0;  // erasure, taint, invalid, sync, late, clip in bits 0 to 5
  unsigned open_low = 0;
  uint32_t encode() const;
  static LinkEntry decode(uint32_t word);
  std::string str() const;
};

// Entry flags to result flags and back; the refused flag has no entry bit
uint32_t entry_to_result_flags(unsigned entry_flags);
unsigned result_to_entry_flags(uint32_t result_flags);

// Builds a well-formed packet: header, result words and trailer
std::vector<uint64_t> link_packet(uint16_t sequence, const std::vector<LinkEntry>& entries, unsigned drops = 0);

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
};

struct LinkCounters {
  uint32_t rx_packets = 0;
  uint32_t crc_errors = 0;
  uint32_t framing_errors = 0;
  uint32_t gaps = 0;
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
  std::array<std::optional<RemoteRelease>, kFormatUnits> kept_release{};
};

}  // namespace krk::model
