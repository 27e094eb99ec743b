// Record traffic for the ring tests

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "asm.h"
#include "harness.h"

namespace krk {

// Windows of one channel: pairs of windows, the second of each pair opening
// half a window after the first, so that both contexts stay busy
struct WindowPlan {
  unsigned length = kWindowMin;
  unsigned pairs = 16;
  // Cycles between pairs; a pair every length cycles is the highest rate
  unsigned step = kWindowMin;
  // Adds up to this many cycles to each step at random
  unsigned jitter = 0;
  // Runs of the pairs, in a loop
  unsigned repeats = 1;
  // Adds a third window of serial 15 a quarter into the first pair of each
  // run, which finds both contexts taken, so one window per run is refused
  bool refused_window = false;
  // Adds this many refused windows of serial 15 to the second pair of each
  // run, four cycles apart from a sixth into the pair, behind its first
  // window while both contexts are taken
  unsigned refused_burst = 0;
};

// Tones, qubits, discriminators and flat weights of the channels in mask,
// scaled so that the tones of every channel never saturate a feedline
void setup_record_channels(Harness& tb, uint32_t mask, unsigned weights);

// A program that plays one long readout and then opens the windows of plan
assembler::Program window_program(Harness& tb, const WindowPlan& plan);

// Loads plan on every sequencer of mask, aligns when needed and starts them
// together; returns the start timestamp
uint64_t start_windows(Harness& tb, uint32_t mask, const WindowPlan& plan);

class RingReader;

// A peer chip that sends results over the link, packets back to back. A
// packet holds one result of each channel of a mask, or of the next 16 of
// them in turn when the mask has more.
class LinkPeer {
 public:
  LinkPeer(Harness& tb, RingReader& ring);
  ~LinkPeer();
  LinkPeer(const LinkPeer&) = delete;
  LinkPeer& operator=(const LinkPeer&) = delete;

  void send(uint32_t mask, unsigned packets);
  // Idle cycles between the trailer of a packet and the next header
  void set_gap(unsigned cycles) { gap_ = cycles; }
  // Channels of REMOTE_RECORD_ENABLE, whose results the ring must show
  void set_recorded(uint32_t mask) { recorded_ = mask; }
  bool idle() const { return words_.empty() && packets_ == 0; }
  uint64_t packets_sent() const { return sent_; }

 private:
  struct Word {
    uint64_t data = 0;
    bool sop = false;
    bool trailer = false;
  };
  void build();
  void drive(LinkSignals& link, uint64_t cycle);

  Harness& tb_;
  RingReader& ring_;
  std::deque<Word> words_;
  std::vector<model::Result> in_flight_;
  uint32_t mask_ = 0;
  uint32_t recorded_ = 0;
  unsigned packets_ = 0;
  uint16_t sequence_ = 0;
  unsigned next_channel_ = 0;
  uint64_t sent_ = 0;
  unsigned gap_ = 0;
  uint64_t next_header_ = 0;
};

// Runs the host on the ring until the model's sequencers of mask stop and
// their acquire queues are empty
void run_until_stopped(Harness& tb, RingReader& ring, uint32_t mask, uint64_t max_cycles);

}  // namespace krk
