// Feedback link in the reference model

#include "link.h"

#include <cstdio>

#include "../asm.h"
#include "impl.h"

namespace krk::model {

uint16_t link_crc(const std::vector<uint64_t>& words) {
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

uint32_t LinkEntry::encode() const {
  return (uint32_t{channel & 15} << 28) | (uint32_t{serial & 15} << 24) | (uint32_t{state & 3} << 22) |
         (uint32_t{flags & 0x3f} << 16) | (open_low & 0xffff);
}

LinkEntry LinkEntry::decode(uint32_t word) {
  LinkEntry entry;
  entry.channel = (word >> 28) & 15;
  entry.serial = (word >> 24) & 15;
  entry.state = (word >> 22) & 3;
  entry.flags = (word >> 16) & 0x3f;
  entry.open_low = word & 0xffff;
  return entry;
}

std::string LinkEntry::str() const {
  char text[96];
  std::snprintf(text, sizeof text, "channel %u serial %u state %u flags 0x%02x open 0x%04x", channel, serial, state,
                flags, open_low);
  return text;
}

uint32_t entry_to_result_flags(unsigned entry_flags) {
  uint32_t flags = entry_flags & 0x1f;
  if (entry_flags & 0x20) flags |= FLAG_CLIP;
  return flags;
}

unsigned result_to_entry_flags(uint32_t result_flags) {
  unsigned flags = result_flags & 0x1f;
  if (result_flags & FLAG_CLIP) flags |= 0x20;
  return flags;
}

std::vector<uint64_t> link_packet(uint16_t sequence, const std::vector<LinkEntry>& entries) {
  std::vector<uint64_t> words;
  words.push_back((uint64_t{sequence} << 48) | (uint64_t{entries.size() & 0xff} << 40));
  for (size_t n = 0; n < entries.size(); n += 2) {
    uint64_t high = entries[n].encode();
    uint64_t low = n + 1 < entries.size() ? entries[n + 1].encode() : 0;
    words.push_back((high << 32) | low);
  }
  words.push_back(link_crc(words));
  return words;
}

// Transmitter: collect the local results of exported channels as they leave
// the router

void Chip::Impl::step_link_tx() {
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
    link.exports.push_back(entry);
  }
}

// Receiver

void Chip::Impl::link_error(unsigned cause, uint64_t detail, uint64_t mask) {
  raise_error(SOURCE_LINK_RX, cause, detail, mask);
  raise_irq(kIrqLink);
  collector.irq_uncertain |= 1u << kIrqLink;
}

void Chip::Impl::link_framing_error(unsigned words) {
  link.counters.framing_errors = saturating_increment(link.counters.framing_errors);
  link_error(kCauseLinkFraming, words, 0);
}

void Chip::Impl::link_packet_end() {
  const std::vector<uint64_t>& words = link.words;
  uint16_t sequence = static_cast<uint16_t>(words[0] >> 48);
  std::vector<uint64_t> covered(words.begin(), words.end() - 1);
  if ((words.back() & 0xffff) != link_crc(covered)) {
    link.counters.crc_errors = saturating_increment(link.counters.crc_errors);
    link_error(kCauseLinkCrc, sequence, 0xffff);
    note("link: CRC error in packet " + std::to_string(sequence));
    return;
  }

  // Good packet, with or without a gap before it
  LinkCounters& counters = link.counters;
  counters.rx_packets = saturating_increment(counters.rx_packets);
  bool gap = counters.expectation && sequence != counters.rx_sequence;
  if (gap) {
    counters.gaps = saturating_increment(counters.gaps);
    link_error(kCauseLinkGap, (uint64_t{counters.rx_sequence} << 16) | sequence, 0xffffffff);
    note("link: gap, expected " + std::to_string(counters.rx_sequence) + ", received " + std::to_string(sequence));
  }
  counters.expectation = true;
  counters.rx_sequence = static_cast<uint16_t>(sequence + 1);

  // Rebuild each opening cycle from the local timestamp
  unsigned count = (words[0] >> 40) & 0xff;
  uint64_t now = now_ts();
  for (unsigned n = 0; n < count; ++n) {
    uint64_t pair = words[1 + n / 2];
    uint32_t bits = static_cast<uint32_t>(n % 2 == 0 ? pair >> 32 : pair);
    LinkEntry entry = LinkEntry::decode(bits);
    RemoteRelease release;
    release.channel = entry.channel;
    release.serial = entry.serial;
    release.state = entry.state;
    release.flags = entry_to_result_flags(entry.flags) | FLAG_REMOTE;
    release.open_cycle = now - ((now - entry.open_low) & 0xffff);
    release.cycle = cycle + kLinkReleaseDelay;
    release.sequence = sequence;
    release.gap = gap && n == 0;
    link.pending.push_back(release);
  }
  if (gap && count == 0) fail("link: gap packet without results");
}

void Chip::Impl::release_remote(const RemoteRelease& release) {
  // A gap marks every armed slot that still waits, before the packet's own
  // results fill theirs
  if (release.gap) {
    for (Sequencer& s : sequencers) {
      for (RequestSlot& slot : s.slots) {
        if (slot.armed && !slot.filled) slot.link_gap = true;
      }
    }
  }
  BusResult result;
  result.serial = release.serial;
  result.state = release.state;
  result.flags = release.flags;
  result.epoch = timebase.epoch;
  result.open_cycle = static_cast<uint32_t>(release.open_cycle);
  result.cycle = release.cycle;
  result.cycle_last = release.cycle;
  result.full.channel = release.channel;
  result.full.serial = release.serial;
  result.full.state = release.state;
  result.full.flags = release.flags;
  result.full.epoch = timebase.epoch;
  result.full.open_time = release.open_cycle;
  link.released.push_back(release);
  link.kept_release[release.channel] = release;
  deliver(assembler::REMOTE, release.channel, result);
  note("link: remote result of channel " + std::to_string(release.channel) + " serial " +
       std::to_string(release.serial) + " state " + std::to_string(release.state));
}

void Chip::Impl::step_link_rx(const PortInputs& inputs) {
  while (!link.pending.empty() && link.pending.front().cycle <= cycle) {
    RemoteRelease release = link.pending.front();
    link.pending.pop_front();
    release_remote(release);
  }

  // A disabled or held receiver ignores its port and keeps no expectation
  if (!link.rx_enable || link.rx_soft_reset) {
    link.in_packet = false;
    link.in_stray_run = false;
    link.counters.expectation = false;
    return;
  }

  if (!inputs.link_valid) {
    if (link.in_packet) {
      link_framing_error(static_cast<unsigned>(link.words.size()));
      note("link: idle cycle inside a packet");
    }
    link.in_packet = false;
    link.in_stray_run = false;
    return;
  }

  if (inputs.link_sop) {
    if (link.in_packet) {
      link_framing_error(static_cast<unsigned>(link.words.size()));
      note("link: start of packet inside a packet");
    }
    link.in_stray_run = false;
    link.words.assign(1, inputs.link_data);
    unsigned count = (inputs.link_data >> 40) & 0xff;
    if (count == 0 || count > kLinkMaxResults) {
      link.in_packet = false;
      link_framing_error(1);
      note("link: header count " + std::to_string(count));
      return;
    }
    link.in_packet = true;
    link.packet_words = 2 + (count + 1) / 2;
    return;
  }

  if (!link.in_packet) {
    if (!link.in_stray_run) {
      link_framing_error(0);
      note("link: word outside a packet");
    }
    link.in_stray_run = true;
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
    case kLinkTxCtrl:
      if (!full) break;
      link.tx_enable = data & kLinkCtrlEnable;
      if ((data & kLinkCtrlSoftReset) && !link.tx_soft_reset) link.tx_resets.push_back(cycle);
      link.tx_soft_reset = data & kLinkCtrlSoftReset;
      break;
    case kLinkTxExportMask:
      if (full) link.export_mask = data & 0xffff;
      break;
    case kLinkRxCtrl:
      link.rx_enable = data & kLinkCtrlEnable;
      link.rx_soft_reset = data & kLinkCtrlSoftReset;
      break;
    case kLinkRxPacketCount: link.counters.rx_packets = 0; break;
    case kLinkRxCrcErrorCount: link.counters.crc_errors = 0; break;
    case kLinkRxFramingErrorCount: link.counters.framing_errors = 0; break;
    case kLinkRxGapCount: link.counters.gaps = 0; break;
    default: break;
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

std::vector<LinkExport> Chip::take_link_exports() {
  std::vector<LinkExport> out;
  out.swap(impl_->link.exports);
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
