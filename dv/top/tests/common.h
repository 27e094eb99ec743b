// Shared steps of the top-level tests

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "../asm.h"
#include "../harness.h"

namespace krk::tests {

namespace as = krk::assembler;

constexpr unsigned kWaveReadout = 0x3f0;
constexpr unsigned kWaveX = 0x001;
constexpr unsigned kWaveMark = 0x2a0;
constexpr unsigned kTimeOfFlight = 40;
constexpr unsigned kReadoutLength = 160;
constexpr unsigned kWindowOffset = kTimeOfFlight + 8;
constexpr unsigned kWindowLength = 128;
constexpr uint64_t kAlignValue = 100000;

// IF frequency word of a channel, spaced wide enough that the windows
// separate the channels
uint32_t channel_frequency(unsigned channel);

// Converter tone, qubit, NCO, discriminator and flat weights of one channel,
// so that states 0, 1 and 2 are far apart
void setup_readout(Harness& tb, unsigned channel, double amplitude = 400.0, unsigned weights = kWindowLength);

// Aligns the timestamp with a sync pulse
void align(Harness& tb, uint64_t value = kAlignValue);

// Starts the sequencers of mask lead cycles from now and returns the start
// timestamp, which is every started cursor
uint64_t start(Harness& tb, uint32_t mask, uint64_t lead = 150);

// Waits until no sequencer of mask is running, waiting or at a barrier
void wait_stopped(Harness& tb, uint32_t mask, uint64_t max_cycles);

// Runs on until every predicted trigger has come due
void settle(Harness& tb, uint64_t cycles = 200);

// Register checks against the model
void check_sequencer(Harness& tb, unsigned sequencer, const std::string& what);
void check_last_result(Harness& tb, unsigned channel, const std::string& what);
void check_result_count(Harness& tb, unsigned channel);
void check_errors(Harness& tb, const std::string& what);
void check_irq(Harness& tb);

// Reads REG(r) of a sequencer
uint32_t read_reg(Harness& tb, unsigned sequencer, unsigned r);

// Writes LATE_FIRE (and nothing else) into a sequencer's CTRL
void set_late_fire(Harness& tb, unsigned sequencer, bool on);

}  // namespace krk::tests
