// Link channel between two chips

#include "link_channel.h"

#include <cstdio>

namespace krk {

std::string ChannelPacket::str() const {
  static const char* const kinds[] = {"delivered", "dropped", "bit flipped", "truncated", "delayed", "idle inside",
                                      "sop inside"};
  char text[128];
  std::snprintf(text, sizeof text, "packet %u (sequence %u, %u words, header in cycle %llu) %s", index, sequence, words,
                static_cast<unsigned long long>(header_in), kinds[fault.kind]);
  return text;
}

LinkFault LinkChannel::draw() {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  LinkFault fault;
  if (drop_ > 0 && uniform(rng_) < drop_) {
    fault.kind = LinkFault::Drop;
  } else if (flip_ > 0 && uniform(rng_) < flip_) {
    fault.kind = LinkFault::FlipBit;
    fault.word = static_cast<unsigned>(rng_() % 2);  // header or first result word, both always present
    fault.bit = static_cast<unsigned>(rng_() % 64);
  } else if (truncate_ > 0 && uniform(rng_) < truncate_) {
    fault.kind = LinkFault::Truncate;
    fault.word = 1 + static_cast<unsigned>(rng_() % 2);
  } else if (idle_ > 0 && uniform(rng_) < idle_) {
    fault.kind = LinkFault::IdleBefore;
    fault.cycles = 1 + static_cast<unsigned>(rng_() % idle_max_);
  }
  return fault;
}

void LinkChannel::push(uint64_t earliest, const LinkSignals& word, int packet, unsigned extra) {
  uint64_t out = earliest;
  if (any_out_ && out < last_out_ + 1 + extra) out = last_out_ + 1 + extra;
  queue_.push_back(Scheduled{out, word, packet});
  last_out_ = out;
  any_out_ = true;
}

void LinkChannel::inject(const std::vector<LinkSignals>& words) {
  for (const LinkSignals& word : words) push(cycle_ + delay_, word, -1, 0);
}

std::vector<LinkSignals> packet_signals(const std::vector<uint64_t>& words) {
  std::vector<LinkSignals> signals;
  for (size_t n = 0; n < words.size(); ++n) {
    LinkSignals word;
    word.rx_valid = true;
    word.rx_sop = n == 0;
    word.rx_data = words[n];
    signals.push_back(word);
  }
  return signals;
}

void LinkChannel::inject_packet(const std::vector<uint64_t>& words) { inject(packet_signals(words)); }

LinkSignals LinkChannel::step(uint64_t cycle, const LinkSignals& tx) {
  cycle_ = cycle;

  // Take the transmit word, framed by its sop
  if (tx.tx_valid) {
    if (tx.tx_sop) {
      ChannelPacket packet;
      packet.index = static_cast<unsigned>(packets_.size());
      packet.sequence = static_cast<uint16_t>(tx.tx_data >> 48);
      unsigned count = (tx.tx_data >> 40) & 0xff;
      packet.words = 2 + (count + 1) / 2;
      packet.count = count;
      packet.header_in = cycle;
      auto named = faults_.find(packet.index);
      packet.fault = named != faults_.end() ? named->second : draw();
      packets_.push_back(packet);
      in_packet_ = true;
      word_index_ = 0;
    } else if (in_packet_) {
      ++word_index_;
    }

    // Keep the entries, up to the count in the header
    if (in_packet_ && word_index_ > 0 && word_index_ + 1 < packets_.back().words) {
      ChannelPacket& packet = packets_.back();
      for (unsigned half = 0; half < 2 && packet.entries.size() < packet.count; ++half) {
        packet.entries.push_back(static_cast<uint32_t>(tx.tx_data >> (32 * (1 - half))));
      }
    }

    // Stray words outside a packet cross unchanged
    LinkSignals word;
    word.rx_valid = true;
    word.rx_sop = tx.tx_sop;
    word.rx_data = tx.tx_data;
    if (!in_packet_) {
      push(cycle + delay_, word, -1, 0);
    } else {
      ChannelPacket& packet = packets_.back();
      const LinkFault& fault = packet.fault;
      bool keep = true;
      unsigned extra = 0;
      switch (fault.kind) {
        case LinkFault::Drop: keep = false; break;
        case LinkFault::FlipBit:
          if (word_index_ == fault.word) word.rx_data ^= uint64_t{1} << (fault.bit & 63);
          break;
        case LinkFault::Truncate: keep = word_index_ < fault.word; break;
        case LinkFault::IdleBefore:
          if (word_index_ == 0) extra = fault.cycles;
          break;
        case LinkFault::IdleInside:
          if (word_index_ == fault.word + 1) extra = fault.cycles;
          break;
        case LinkFault::SopInside:
          if (word_index_ == fault.word) word.rx_sop = true;
          break;
        case LinkFault::None: break;
      }
      if (keep) {
        push(cycle + delay_, word, static_cast<int>(packet.index), extra);
        packet.delivered = true;
      }
      if (word_index_ + 1 >= packet.words) in_packet_ = false;
    }
  } else {
    in_packet_ = false;
  }

  // Deliver the word due in this cycle
  LinkSignals rx;
  if (!queue_.empty() && queue_.front().cycle <= cycle) {
    rx = queue_.front().word;
    if (queue_.front().packet >= 0) packets_[queue_.front().packet].last_out = cycle;
    queue_.pop_front();
  }
  return rx;
}

}  // namespace krk
