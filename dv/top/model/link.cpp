// Feedback link in the reference model

#include "link.h"

#include <algorithm>
#include <cstdio>

#include "../asm.h"
#include "krk_regs.h"
#include "impl.h"

namespace krk::model {

std::string LinkEntry::str() const {
  char text[96];
  std::snprintf(text, sizeof text, "channel %u serial %u state %u flags 0x%02x open 0x%04x", channel, serial, state,
                flags, open_low);
  return text;
}

// Transmitter. A result that reaches the wait units in cycle c reached the
// transmitter in c - 1, so the packets of port cycle c - 1 are worked out in
// model cycle c and their headers are due in c at the earliest.

void Chip::Impl::step_link_tx() {
  apply_link_controls(KRK_LK_TX_CTRL, cycle - 1);

  std::array<std::optional<LinkExport>, kChannels> arriving{};
  bool any = false;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    uint32_t count = channels[channel].result_count;
    uint32_t& seen = link.seen_count[channel];
    if (count == seen) continue;
    if (count > seen + 1) fail("link: two results of channel " + std::to_string(channel) + " in one cycle");
    seen = count;
    bool exported = link.tx_enable && !link.tx_soft_reset && ((link.export_mask >> channel) & 1);
    if (!exported || !kept[channel]) continue;
    const BusResult& result = *kept[channel];
    LinkExport entry;
    entry.channel = channel;
    entry.serial = result.serial;
    entry.state = result.state;
    entry.state_certain = result.state_certain;
    entry.flags = result.flags;
    entry.flags_uncertain = result.flags_uncertain;
    entry.open_time = result.full.open_time;
    entry.open_slack = result.full.open_time_slack;
    entry.cycle = result.cycle;
    entry.cycle_last = result.cycle_last;
    if (result.cycle != cycle || result.cycle_last != cycle) link.tx_exact = false;
    arriving[channel] = entry;
    any = true;
  }

  // The transmitter's own cycle
  uint64_t now = cycle - 1;
  if (link.tx_busy && now >= link.tx_trailer) link.tx_busy = false;
  bool free = !link.tx_busy || now == link.tx_trailer;
  bool waiting = false;
  for (const auto& queue : link.tx_queue) waiting |= !queue.empty();
  if (!link.tx_enable || link.tx_soft_reset) {
    for (auto& queue : link.tx_queue) queue.clear();
    return;
  }
  // A packet takes the 16 lowest channels that hold or receive a result. The
  // others keep theirs, and an arrival that finds its queue full is dropped
  // even in the cycle in which a packet starts, which only a chip of more
  // than 16 channels can meet. The header formed in that cycle carries the
  // drop, because the result reached the transmitter before the header.
  bool start = free && (waiting || any);
  LinkPacket packet;
  uint32_t dropped = 0;
  unsigned drops = 0;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    auto& queue = link.tx_queue[channel];
    bool taken = start && packet.entries.size() < kLinkMaxResults && (!queue.empty() || arriving[channel]);
    if (taken && !queue.empty()) {
      packet.entries.push_back(queue.front());
      queue.pop_front();
      if (arriving[channel]) queue.push_back(*arriving[channel]);
    } else if (taken) {
      packet.entries.push_back(*arriving[channel]);
    } else if (arriving[channel] && queue.size() >= kLinkQueueDepth) {
      dropped |= 1u << channel;
      ++drops;
    } else if (arriving[channel]) {
      queue.push_back(*arriving[channel]);
    }
  }

  // Count the drops
  if (drops > 0) {
    link.counters.tx_drops = saturating_increment(link.counters.tx_drops, drops);
    link.header_drops = saturating_increment(link.header_drops, drops);
    raise_error(SOURCE_LINK_TX, CAUSE_LINK_TX_DROP, dropped, 0xffffffff);
    raise_irq(kIrqLink);
    note("link: transmitter drops the results of channels " + std::to_string(dropped));
  }
  if (!start) return;

  // Send the packet
  packet.header_cycle = now + 1;
  packet.sequence = link.counters.tx_sequence++;
  packet.exact = link.tx_exact;
  packet.drops = std::min(link.header_drops, uint32_t{kLinkDropMax});
  link.header_drops = 0;
  if (packet.drops != 0) ++link.counters.drop_headers;
  unsigned count = static_cast<unsigned>(packet.entries.size());
  link.tx_busy = true;
  link.tx_trailer = packet.header_cycle + (count + 1) / 2 + 1;
  link.packets.push_back(packet);
  bool empty = true;
  for (const auto& queue : link.tx_queue) empty &= queue.empty();
  if (empty) link.tx_exact = true;
}

void Chip::Impl::link_tx_soft_reset() {
  for (auto& queue : link.tx_queue) queue.clear();
  link.tx_busy = false;
  link.tx_exact = true;
  link.tx_resets.push_back(cycle);
}

// Receiver

void Chip::Impl::link_error(unsigned cause, uint64_t detail, uint64_t mask) {
  raise_error(SOURCE_LINK_RX, cause, detail, mask);
  raise_irq(kIrqLink);
}

void Chip::Impl::link_framing_error(unsigned words) {
  link.counters.framing_errors = saturating_increment(link.counters.framing_errors);
  link_error(CAUSE_LINK_FRAMING, words, 0xffff);
  link.discard = true;
}

void Chip::Impl::link_packet_end() {
  const std::vector<uint64_t>& words = link.words;
  uint16_t sequence = static_cast<uint16_t>(words[0] >> 48);
  std::vector<uint64_t> covered(words.begin(), words.end() - 1);
  if ((words.back() & 0xffff) != link_crc(covered)) {
    link.counters.crc_errors = saturating_increment(link.counters.crc_errors);
    link_error(CAUSE_LINK_CRC, sequence, 0xffff);
    note("link: CRC error in packet " + std::to_string(sequence));
    return;
  }

  // Drop a packet of another version whole and keep the expectation, so that
  // the next good packet is a gap
  unsigned version = (words[0] >> 24) & 0xff;
  if (version != kFormatVersion) {
    link.counters.version_errors = saturating_increment(link.counters.version_errors);
    link_error(CAUSE_LINK_VERSION, (uint64_t{version} << 16) | sequence, 0xffffff);
    note("link: packet " + std::to_string(sequence) + " of format version " + std::to_string(version));
    return;
  }

  // Reject two entries of one channel
  unsigned count = (words[0] >> 40) & 0xff;
  std::vector<LinkEntry> entries;
  uint32_t channels_seen = 0;
  bool repeated = false;
  for (unsigned n = 0; n < count; ++n) {
    uint64_t pair = words[1 + n / 2];
    LinkEntry entry = LinkEntry::decode(static_cast<uint32_t>(n % 2 == 0 ? pair >> 32 : pair));
    repeated |= (channels_seen >> entry.channel) & 1;
    channels_seen |= 1u << entry.channel;
    entries.push_back(entry);
  }
  if (repeated) {
    link_framing_error(static_cast<unsigned>(words.size()));
    note("link: two entries of one channel in packet " + std::to_string(sequence));
    return;
  }

  // Drop the entries of channels that the receiver lacks
  unsigned absent = 0;
  unsigned lowest = kFormatUnits;
  std::vector<LinkEntry> kept_entries;
  for (const LinkEntry& entry : entries) {
    if (entry.channel < kChannels) {
      kept_entries.push_back(entry);
      continue;
    }
    ++absent;
    lowest = std::min(lowest, entry.channel);
  }
  if (absent > 0) {
    link.counters.channel_drops = saturating_increment(link.counters.channel_drops, absent);
    uint64_t detail = (uint64_t{absent} << 32) | (uint64_t{lowest} << 24) | sequence;
    raise_error(SOURCE_LINK_RX_CHANNEL, CAUSE_LINK_CHANNEL, detail, (uint64_t{0x1f} << 32) | (0x1f << 24) | 0xffff);
    raise_irq(kIrqLink);
    note("link: " + std::to_string(absent) + " entries of absent channels from " + std::to_string(lowest) +
         " in packet " + std::to_string(sequence));
  }
  entries.swap(kept_entries);

  // Good packet, with or without a gap before it. Results that the peer's
  // transmitter dropped count as one gap with a skipped sequence number.
  LinkCounters& counters = link.counters;
  counters.rx_packets = saturating_increment(counters.rx_packets);
  unsigned peer_drops = (words[0] >> 32) & 0xff;
  bool skipped = counters.expectation && sequence != counters.rx_sequence;
  bool gap = skipped || peer_drops != 0;
  if (gap) {
    uint16_t expected = counters.expectation ? counters.rx_sequence : sequence;
    counters.gaps = saturating_increment(counters.gaps);
    link_error(CAUSE_LINK_GAP, (uint64_t{peer_drops} << 32) | (uint64_t{expected} << 16) | sequence,
               0xffffffffffull);
    note("link: gap, expected " + std::to_string(expected) + ", received " + std::to_string(sequence) + ", " +
         std::to_string(peer_drops) + " results dropped by the peer");
  }
  counters.expectation = true;
  counters.rx_sequence = static_cast<uint16_t>(sequence + 1);

  // Rebuild each opening cycle from the timestamp of the trailer
  uint64_t now = now_ts();
  for (size_t n = 0; n < entries.size(); ++n) {
    const LinkEntry& entry = entries[n];
    RemoteRelease release;
    release.channel = entry.channel;
    release.serial = entry.serial;
    release.state = entry.state;
    release.flags = entry_to_result_flags(entry.flags) | FLAG_REMOTE;
    release.open_cycle = now - ((now - entry.open_low) & kLinkTimeMask);
    release.trailer = cycle;
    release.cycle = cycle + kLinkReleaseDelay;
    release.sequence = sequence;
    release.gap = gap && n == 0;
    link.pending.push_back(release);
  }

  // Carry the gap of a packet whose every entry was dropped to the router
  if (gap && entries.empty()) {
    RemoteRelease release;
    release.trailer = cycle;
    release.cycle = cycle + kLinkReleaseDelay;
    release.sequence = sequence;
    release.gap = true;
    release.carries_result = false;
    link.pending.push_back(release);
  }
}

void Chip::Impl::route_remote(RemoteRelease& release) {
  // The gap reaches the router with the packet's results and marks every
  // armed slot that is not filled in that cycle
  release.routed = true;
  release.epoch = timebase.epoch;
  if (!release.gap) return;
  for (Sequencer& s : sequencers) {
    for (RequestSlot& slot : s.slots) {
      if (slot.armed && !slot.filled) slot.link_gap = true;
    }
  }
}

void Chip::Impl::release_remote(const RemoteRelease& release) {
  BusResult result;
  result.serial = release.serial;
  result.state = release.state;
  result.flags = release.flags;
  result.epoch = release.epoch;
  result.open_cycle = static_cast<uint32_t>(release.open_cycle);
  result.cycle = release.cycle;
  result.cycle_last = release.cycle;
  result.full.channel = release.channel;
  result.full.serial = release.serial;
  result.full.state = release.state;
  result.full.flags = release.flags;
  result.full.epoch = release.epoch;
  result.full.open_time = release.open_cycle;
  link.released.push_back(release);
  link.kept_release[release.channel] = release;
  deliver(assembler::REMOTE, release.channel, result);
  note("link: remote result of channel " + std::to_string(release.channel) + " serial " +
       std::to_string(release.serial) + " state " + std::to_string(release.state));
}

void Chip::Impl::step_link_rx(const PortInputs& inputs) {
  apply_link_controls(KRK_LK_RX_CTRL, cycle);

  bool active = link.rx_enable && !link.rx_soft_reset;

  // A packet is released only if the receiver stayed active up to t + 2
  if (!active) {
    while (!link.pending.empty() && link.pending.back().trailer + 2 >= cycle) link.pending.pop_back();
  }
  for (RemoteRelease& release : link.pending) {
    if (!release.routed && release.trailer + kLinkRouterDelay <= cycle) route_remote(release);
  }
  while (!link.pending.empty() && link.pending.front().cycle <= cycle) {
    RemoteRelease release = link.pending.front();
    link.pending.pop_front();
    if (release.carries_result) release_remote(release);
  }

  // A disabled or held receiver ignores its port and keeps no expectation
  if (!active) {
    link.in_packet = false;
    link.discard = false;
    link.counters.expectation = false;
    return;
  }

  // An idle cycle inside a packet is itself the error, so the rest of the
  // packet is ignored up to the next idle cycle
  if (!inputs.link_valid) {
    if (link.in_packet) {
      link.in_packet = false;
      link_framing_error(static_cast<unsigned>(link.words.size()));
      note("link: idle cycle inside a packet");
    } else {
      link.discard = false;
    }
    return;
  }

  if (inputs.link_sop) {
    bool ended = link.in_packet;
    if (ended) {
      link.in_packet = false;
      link_framing_error(static_cast<unsigned>(link.words.size()));
      note("link: start of packet inside a packet");
    }
    link.words.assign(1, inputs.link_data);
    unsigned count = (inputs.link_data >> 40) & 0xff;
    if (count == 0 || count > kLinkMaxResults) {
      // One error for a bad count that also ended a packet
      if (!ended) link_framing_error(1);
      link.discard = true;
      note("link: header count " + std::to_string(count));
      return;
    }
    link.discard = false;
    link.in_packet = true;
    link.packet_words = 2 + (count + 1) / 2;
    return;
  }

  if (!link.in_packet) {
    if (!link.discard) {
      link_framing_error(0);
      note("link: word outside a packet");
    }
    return;
  }
  link.words.push_back(inputs.link_data);
  if (link.words.size() == link.packet_words) {
    link.in_packet = false;
    link_packet_end();
  }
}

void Chip::Impl::link_host_write(uint32_t offset, uint32_t data) {
  switch (offset) {
    case KRK_LK_TX_CTRL: {
      if (!full) break;
      bool reset = data & KRK_LK_TX_CTRL_SOFT_RESET;
      link.tx_enable = data & KRK_LK_TX_CTRL_ENABLE;
      if (reset && !link.tx_soft_reset) link_tx_soft_reset();
      link.tx_soft_reset = reset;
      break;
    }
    case KRK_LK_TX_EXPORT_MASK:
      if (full) link.export_mask = data & kChannelMask;
      break;
    case KRK_LK_TX_DROP_COUNT:
      if (full) link.counters.tx_drops = 0;
      break;
    case KRK_LK_RX_CTRL:
      link.rx_enable = data & KRK_LK_RX_CTRL_ENABLE;
      link.rx_soft_reset = data & KRK_LK_RX_CTRL_SOFT_RESET;
      break;
    case KRK_LK_RX_PACKET_COUNT: link.counters.rx_packets = 0; break;
    case KRK_LK_RX_CRC_ERROR_COUNT: link.counters.crc_errors = 0; break;
    case KRK_LK_RX_FRAMING_ERROR_COUNT: link.counters.framing_errors = 0; break;
    case KRK_LK_RX_GAP_COUNT: link.counters.gaps = 0; break;
    case KRK_LK_RX_VERSION_ERROR_COUNT: link.counters.version_errors = 0; break;
    case KRK_LK_RX_CHANNEL_DROP_COUNT: link.counters.channel_drops = 0; break;
    default: break;
  }
}

// Put the control writes of one register in force from their first cycle
void Chip::Impl::apply_link_controls(uint32_t offset, uint64_t until) {
  auto& writes = link.control_writes;
  for (auto write = writes.begin(); write != writes.end();) {
    if (write->offset == offset && write->cycle <= until) {
      link_host_write(write->offset, write->data);
      write = writes.erase(write);
    } else {
      ++write;
    }
  }
}

void Chip::Impl::link_reset() {
  link = Link{};
  for (auto& k : kept_remote) k.reset();
}

void Chip::Impl::link_load() {
  for (auto& k : kept_remote) k.reset();
  for (auto& k : link.kept_release) k.reset();
}

// Public interface

std::vector<LinkPacket> Chip::take_link_packets() {
  std::vector<LinkPacket> out;
  out.swap(impl_->link.packets);
  return out;
}

std::vector<uint64_t> Chip::take_link_tx_resets() {
  std::vector<uint64_t> out;
  out.swap(impl_->link.tx_resets);
  return out;
}

LinkCounters Chip::link_counters() const { return impl_->link.counters; }
const std::vector<RemoteRelease>& Chip::remote_releases() const { return impl_->link.released; }
std::optional<RemoteRelease> Chip::kept_remote(unsigned channel) const { return impl_->link.kept_release[channel]; }
bool Chip::link_tx_active() const { return impl_->link.tx_enable && !impl_->link.tx_soft_reset; }
uint32_t Chip::link_export_mask() const { return impl_->link.export_mask; }

}  // namespace krk::model
