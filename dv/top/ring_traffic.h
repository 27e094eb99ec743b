// Record traffic for the ring tests

#pragma once

#include <cstdint>

#include "asm.h"
#include "harness.h"

namespace krk {

// Windows of one channel: pairs of windows, the second of each pair opening
// half a window after the first, so that both contexts stay busy
struct WindowPlan {
  unsigned length = 48;
  unsigned pairs = 16;
  // Cycles between pairs; a pair every length cycles is the highest rate
  unsigned step = 48;
  // Adds up to this many cycles to each step at random
  unsigned jitter = 0;
  // Runs of the pairs, in a loop
  unsigned repeats = 1;
  // Adds a third window of serial 15 a quarter into the first pair of each
  // run, which finds both contexts taken, so one window per run is refused
  bool refused_window = false;
};

// Tones, qubits, discriminators and flat weights of the channels in mask,
// scaled so that sixteen tones never saturate a feedline
void setup_record_channels(Harness& tb, uint32_t mask, unsigned weights);

// A program that plays one long readout and then opens the windows of plan
assembler::Program window_program(Harness& tb, const WindowPlan& plan);

// Loads plan on every sequencer of mask, aligns when needed and starts them
// together; returns the start timestamp
uint64_t start_windows(Harness& tb, uint32_t mask, const WindowPlan& plan);

class RingReader;

// Runs the host on the ring until the model's sequencers of mask stop and
// their acquire queues are empty
void run_until_stopped(Harness& tb, RingReader& ring, uint32_t mask, uint64_t max_cycles);

}  // namespace krk
