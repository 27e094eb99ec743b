// Shared steps of the two-chip tests

#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "../link_channel.h"
#include "../model/link.h"
#include "common.h"

namespace krk::tests {

// Address of a link register
inline uint32_t link_reg(uint32_t offset) { return KRK_WIN_LINK + offset; }

// Loads value on both chips from one sync pulse and checks that they load
// in the same cycle
void align_both(Harness& full, uint64_t value = kAlignValue, unsigned width = 4);

// Enables the transmitter for the channels of mask and the receiver
void enable_link(Harness& full, uint32_t export_mask);

// Starts the sequencers of each chip at one timestamp lead cycles ahead and
// returns it
uint64_t start_both(Harness& full, uint32_t full_mask, uint32_t drive_mask, uint64_t lead = 300);

// Waits until the sequencers of each mask have stopped in both models and
// on both chips
void wait_both_stopped(Harness& full, uint32_t full_mask, uint32_t drive_mask, uint64_t max_cycles);

// Register checks against the drive-only chip's model: the receiver's
// counters and next sequence number, and a sequencer's state and registers
void check_receiver(Harness& drive, const std::string& what);
void check_drive_sequencer(Harness& drive, unsigned sequencer, const std::string& what);

// Checks that both chips fired the same triggers in the same cycles and
// phases since the given trigger counts
void compare_triggers(Harness& full, size_t full_first, size_t drive_first, const std::string& what);

// Checks TX_PACKET_COUNT and TX_SEQUENCE against the packets seen at the port
void check_transmitter(Harness& full, const std::string& what);

// First deadline after the last sample at which a conditional trigger on the
// drive-only chip fires on time, when every channel sends one result at once.
// The channels past the first 16 go in a second packet, six cycles later.
inline unsigned link_on_time(unsigned channel, bool branch) {
  unsigned first_packet = branch ? 43 : 40;
  return channel < model::kLinkMaxResults ? first_packet : first_packet + 6;
}

// Remote record that a released result of the model's receiver writes
inline model::Result remote_record(const model::RemoteRelease& release) {
  model::Result result;
  result.channel = release.channel;
  result.serial = release.serial;
  result.state = release.state;
  result.flags = release.flags;
  result.epoch = release.epoch;
  result.open_time = release.open_cycle;
  result.cycle = release.cycle;
  result.cycle_last = release.cycle;
  result.iq_checked = false;
  return result;
}

// Result word that a WAIT writes for a remote result
inline uint32_t remote_word(unsigned state, uint32_t flags = 0) {
  return state | ((flags | FLAG_REMOTE) << 2);
}

}  // namespace krk::tests
