// Link channel between two chips

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "models.h"

namespace krk {

// What the channel does to one packet
struct LinkFault {
  enum Kind { None, Drop, FlipBit, Truncate, IdleBefore, IdleInside, SopInside };
  Kind kind = None;
  unsigned word = 0;    // word index in the packet, header is 0
  unsigned bit = 0;     // FlipBit
  unsigned cycles = 0;  // IdleBefore and IdleInside
};

// A packet as it crossed the channel, indexed from zero in sending order
struct ChannelPacket {
  unsigned index = 0;
  uint16_t sequence = 0;
  unsigned words = 0;
  unsigned count = 0;             // result count in the header
  std::vector<uint32_t> entries;  // result entries as sent
  uint64_t header_in = 0;   // header at the transmit port
  uint64_t last_out = 0;    // last word delivered at the receive port
  bool delivered = false;   // at least one word reached the receive port
  LinkFault fault;
  std::string str() const;
};

// Carries the full chip's transmit words to the drive-only chip's receive
// port after a fixed delay. Faults are drawn per packet from the seeded
// probabilities, and a fault named for a packet index replaces the draw.
// Port words of one packet, sop on its first
std::vector<LinkSignals> packet_signals(const std::vector<uint64_t>& words);

class LinkChannel {
 public:
  void seed(uint64_t seed) { rng_.seed(seed); }
  void set_delay(unsigned cycles) { delay_ = cycles; }

  // Per-packet probabilities
  void set_drop_probability(double p) { drop_ = p; }
  void set_flip_probability(double p) { flip_ = p; }
  void set_truncate_probability(double p) { truncate_ = p; }
  void set_idle_probability(double p, unsigned max_cycles) {
    idle_ = p;
    idle_max_ = max_cycles;
  }

  // Faults on one packet
  void set_fault(unsigned packet, const LinkFault& fault) { faults_[packet] = fault; }
  void drop_packet(unsigned packet) { set_fault(packet, LinkFault{LinkFault::Drop}); }
  void flip_bit(unsigned packet, unsigned word, unsigned bit) { set_fault(packet, LinkFault{LinkFault::FlipBit, word, bit}); }
  void truncate_packet(unsigned packet, unsigned words_kept) {
    set_fault(packet, LinkFault{LinkFault::Truncate, words_kept});
  }
  void idle_before(unsigned packet, unsigned cycles) { set_fault(packet, LinkFault{LinkFault::IdleBefore, 0, 0, cycles}); }
  void idle_inside(unsigned packet, unsigned after_word, unsigned cycles = 1) {
    set_fault(packet, LinkFault{LinkFault::IdleInside, after_word, 0, cycles});
  }
  void sop_inside(unsigned packet, unsigned word) { set_fault(packet, LinkFault{LinkFault::SopInside, word}); }

  // Words of the test's own, delivered after everything already queued
  void inject(const std::vector<LinkSignals>& words);
  void inject_packet(const std::vector<uint64_t>& words);

  // One cycle: takes the transmit word and returns the receive word
  LinkSignals step(uint64_t cycle, const LinkSignals& tx);

  const std::vector<ChannelPacket>& packets() const { return packets_; }
  unsigned packets_seen() const { return static_cast<unsigned>(packets_.size()); }
  bool idle() const { return queue_.empty(); }

 private:
  struct Scheduled {
    uint64_t cycle;
    LinkSignals word;
    int packet;
  };
  LinkFault draw();
  void push(uint64_t earliest, const LinkSignals& word, int packet, unsigned extra);

  unsigned delay_ = 0;
  double drop_ = 0;
  double flip_ = 0;
  double truncate_ = 0;
  double idle_ = 0;
  unsigned idle_max_ = 4;
  std::map<unsigned, LinkFault> faults_;
  std::mt19937_64 rng_{5};
  std::deque<Scheduled> queue_;
  std::vector<ChannelPacket> packets_;
  bool in_packet_ = false;
  unsigned word_index_ = 0;
  uint64_t last_out_ = 0;
  bool any_out_ = false;
  uint64_t cycle_ = 0;
};

}  // namespace krk
