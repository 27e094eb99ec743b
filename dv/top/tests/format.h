// Format version 2 helpers

#pragma once

#include <algorithm>
#include <cstdint>
#include <iterator>
#include <string>
#include <utility>
#include <vector>

#include "../ring.h"
#include "two_chip.h"

namespace krk::tests {

constexpr unsigned kFormatVersion = 2;
constexpr unsigned kMaskTopBit = 31;
constexpr unsigned kIndexLimit = 32;

// Receiver counters added with format version 2
constexpr uint32_t kRxVersionErrorCount = 0x038;
constexpr uint32_t kRxChannelDropCount = 0x03c;

// VERSION as the register map gives it
constexpr uint32_t version_value(unsigned sequencers, unsigned channels, unsigned feedlines) {
  return (kFormatVersion << 24) | (sequencers << 16) | (channels << 8) | feedlines;
}
static_assert(version_value(16, 16, 2) == 0x02101002u, "VERSION of the full chip at sixteen qubits");

// One result of a link packet
struct LinkResult {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  unsigned flags = 0;  // erasure, taint, invalid, sync, late, clip in bits 0 to 5
  uint64_t open = 0;   // opening cycle, of which the entry keeps the low bits
};

// Entry of format version 2
inline uint32_t entry_word(const LinkResult& result) {
  return ((result.channel & 0x1fu) << 27) | ((result.serial & 0xfu) << 23) | ((result.state & 0x3u) << 21) |
         ((result.flags & 0x3fu) << 15) | static_cast<uint32_t>(result.open & 0x7fff);
}

// Entry of the released format, which a chip of version field 0 sends
inline uint32_t released_entry_word(const LinkResult& result) {
  return ((result.channel & 0xfu) << 28) | ((result.serial & 0xfu) << 24) | ((result.state & 0x3u) << 22) |
         ((result.flags & 0x3fu) << 16) | static_cast<uint32_t>(result.open & 0xffff);
}

// CRC-16 of the link, bit by bit from the top bit of the first word
inline uint16_t link_crc16(const std::vector<uint64_t>& words) {
  uint16_t crc = 0xffff;
  for (uint64_t word : words) {
    for (int bit = 63; bit >= 0; --bit) {
      bool feedback = (((crc >> 15) ^ (word >> bit)) & 1) != 0;
      crc = static_cast<uint16_t>(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

// Header, result words and trailer of a packet with any version field
inline std::vector<uint64_t> link_words(uint16_t sequence, unsigned version, const std::vector<uint32_t>& entries,
                                        unsigned drops = 0) {
  std::vector<uint64_t> words;
  words.push_back((uint64_t{sequence} << 48) | (uint64_t{entries.size() & 0xff} << 40) |
                  (uint64_t{drops & 0xffu} << 32) | (uint64_t{version & 0xffu} << 24));
  for (size_t n = 0; n < entries.size(); n += 2) {
    uint64_t second = n + 1 < entries.size() ? entries[n + 1] : 0;
    words.push_back((uint64_t{entries[n]} << 32) | second);
  }
  words.push_back(link_crc16(words));
  return words;
}

// Queues a packet at the chip's receive port from the next cycle on
inline void send_link_words(Harness& tb, const std::vector<uint64_t>& words) {
  tb.link.send(packet_signals(words));
}

// Runs the chip until its timestamp reaches ts
inline void run_to(Harness& tb, uint64_t ts) {
  if (tb.ts() < ts) tb.run_until_ts(ts);
}

// Error records of one source on the default ring, in ring order
inline std::vector<ErrorRecord> ring_errors(Harness& tb, unsigned source) {
  std::vector<ErrorRecord> found;
  for (const Beat& beat : tb.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) != RECORD_ERROR) continue;
    ErrorRecord record = decode_error(beat.data());
    if (record.source == source) found.push_back(record);
  }
  return found;
}

// Error records of every instance of one source unit
inline std::vector<ErrorRecord> ring_unit_errors(Harness& tb, unsigned unit) {
  std::vector<ErrorRecord> found;
  for (const Beat& beat : tb.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) != RECORD_ERROR) continue;
    ErrorRecord record = decode_error(beat.data());
    if ((record.source >> 5) == unit) found.push_back(record);
  }
  return found;
}

// Remote result records on the default ring
inline std::vector<ResultRecord> ring_remote_results(Harness& tb) {
  std::vector<ResultRecord> found;
  for (const Beat& beat : tb.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) == RECORD_REMOTE) found.push_back(decode_result(beat.data()));
  }
  return found;
}

// Gives the default ring every remote result that the model's receiver
// released on the channels of enabled. The ring checker knows no peer of
// its own for packets that a test sends by hand.
inline void expect_remote_records(Harness& tb, uint32_t enabled) {
  RingReader* ring = tb.default_ring();
  if (ring == nullptr) {
    tb.fail("no default ring for the remote results");
    return;
  }
  for (const model::RemoteRelease& release : tb.model.remote_releases()) {
    if (((enabled >> release.channel) & 1) == 0) continue;
    ring->expect_remote(remote_record(release));
  }
}

// Checks that a sequencer halted on an instruction with the given cause,
// wrote its record and raised SEQ_HALT, then clears both status bits
inline void expect_halt(Harness& tb, unsigned sequencer, unsigned cause, unsigned opcode, unsigned pc,
                        const std::string& what) {
  uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
  tb.check((status & KRK_SQ_STATUS_STATE_MASK) == KRK_SEQ_HALTED && ((status >> KRK_SQ_STATUS_CAUSE_LSB) & 0xff) == cause,
           "%s: STATUS 0x%08x, expected halted with cause 0x%02x", what.c_str(), status, cause);
  ErrorRecord record = tb.read_last_error();
  uint64_t detail = (uint64_t{opcode} << 12) | pc;
  tb.check(record.type == RECORD_ERROR && record.source == SOURCE_SEQUENCER + sequencer && record.cause == cause &&
               record.detail == detail,
           "%s: LAST_ERROR %s, expected source 0x%03x cause 0x%02x detail 0x%llx", what.c_str(), record.str().c_str(),
           SOURCE_SEQUENCER + sequencer, cause, static_cast<unsigned long long>(detail));
  uint32_t halted = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS);
  tb.check(halted == (1u << sequencer), "%s: SEQ_HALT_STATUS 0x%08x, expected 0x%08x", what.c_str(), halted,
           1u << sequencer);
  tb.check((tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & KRK_IRQ_SEQ_HALT) != 0, "%s: SEQ_HALT cause not raised",
           what.c_str());

  // Clear both, so that the next halt shows its own
  tb.write(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS, 0xffffffffu);
  tb.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_SEQ_HALT);
}

// Returns a halted or finished sequencer to IDLE through its software reset
inline void reset_sequencer(Harness& tb, unsigned sequencer) {
  tb.write(krk_seq_reg(sequencer, KRK_SQ_CTRL), KRK_SQ_CTRL_SOFT_RESET);
  tb.wait_sequencer_state(sequencer, KRK_SEQ_RESET, 100);
  tb.write(krk_seq_reg(sequencer, KRK_SQ_CTRL), 0);
  tb.wait_sequencer_state(sequencer, KRK_SEQ_IDLE, 100);
}

// Runs until the model's trigger queue of a sequencer is empty. A sequencer
// that halted can still hold a full queue of events up to its cursor.
inline void wait_triggers_fired(Harness& tb, unsigned sequencer, uint64_t max_cycles) {
  tb.wait_until([&] { return tb.model.sequencer(sequencer).tq_occupancy == 0; }, max_cycles,
                "the model's trigger queue to empty");
}

// A PLAY loop that must keep firing while other sequencers halt
inline as::Program background_program(unsigned iterations, unsigned wave, unsigned amplitude) {
  as::Program p;
  p << as::li(1, iterations) << as::advance(100);
  p.label("loop") << as::play(wave, amplitude, 0, 0) << as::advance(40);
  p.emit(as::dbnz(1, 0), "loop");
  p << as::halt();
  return p;
}

}  // namespace krk::tests
