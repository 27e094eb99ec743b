// Corrupted, broken and lost link packets

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kRounds = 14;
constexpr unsigned kRoundLength = 300;
constexpr unsigned kWaitTimeout = 100;

as::Program readout_program() {
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::play(kWaveReadout, 0x4000) << as::acquire((round % 15) + 1, kWindowLength, 0, kWindowOffset)
      << as::advance(kRoundLength);
  }
  p << as::halt();
  return p;
}

// One result register per round, r1 to r14
as::Program wait_program() {
  as::Program p;
  p << as::advance(100);
  for (unsigned round = 0; round < kRounds; ++round) {
    p << as::arm(0, as::REMOTE, 0, (round % 15) + 1, kWindowOffset) << as::advance(kWindowOffset + kWindowLength)
      << as::wait(0, round + 1, 2, kWaitTimeout) << as::advance(kRoundLength - kWindowOffset - kWindowLength);
  }
  p << as::halt();
  return p;
}

struct Case {
  unsigned packet;
  LinkFault fault;
  const char* name;
};

// Runs the rounds with one fault on each listed packet. With extra set, a
// packet cut short by the sop of a good one follows round 4, and stray words
// follow round 6.
void run(Harness& full, const std::vector<Case>& cases, bool extra) {
  Harness& drive = full.peer();
  full.set_watchdog(120000);
  setup_readout(full, 0);
  align_both(full);
  enable_link(full, 0x1);

  LinkChannel& channel = full.bench().channel();
  for (const Case& c : cases) {
    channel.set_fault(c.packet, c.fault);
    full.progress("packet %u: %s", c.packet, c.name);
  }

  full.load_program(0, readout_program().words());
  full.write(krk_seq_reg(0, KRK_SQ_START_PC), 0);
  drive.load_program(0, wait_program().words());
  drive.write(krk_seq_reg(0, KRK_SQ_START_PC), 0);

  // The hook outlives this function, so it owns its state
  auto states = std::make_shared<std::vector<unsigned>>(kRounds);
  for (unsigned round = 0; round < kRounds; ++round) (*states)[round] = (full.rng()() >> 11) & 1;

  // A state per round, and the words of the test's own
  uint64_t start_ts = full.ts() + 300;
  full.on_cycle([&full, states, &channel, start_ts, extra](uint64_t) {
    if (!full.model.ts_known()) return;
    uint64_t now = full.ts();
    for (unsigned round = 0; round < kRounds; ++round) {
      uint64_t readout = start_ts + 100 + round * kRoundLength;
      if (now == readout - 10) full.qubits.set_state(0, (*states)[round]);
    }
    if (extra && now == start_ts + 100 + 4 * kRoundLength + 250) {
      model::LinkEntry entry;
      entry.channel = 15;
      entry.serial = 15;
      entry.state = 1;
      entry.open_low = static_cast<unsigned>(now - 400) & model::kLinkTimeMask;
      uint16_t sequence = full.peer().model.link_counters().rx_sequence;
      std::vector<uint64_t> cut = model::link_packet(sequence, {entry});
      cut.pop_back();
      std::vector<uint64_t> good = model::link_packet(sequence, {entry});
      std::vector<LinkSignals> words;
      for (const auto* packet : {&cut, &good}) {
        for (size_t n = 0; n < packet->size(); ++n) {
          LinkSignals word;
          word.rx_valid = true;
          word.rx_sop = n == 0;
          word.rx_data = (*packet)[n];
          words.push_back(word);
        }
      }
      channel.inject(words);
    }
    if (extra && now == start_ts + 100 + 6 * kRoundLength + 250) {
      std::vector<LinkSignals> stray(3);
      for (unsigned n = 0; n < 3; ++n) {
        stray[n].rx_valid = true;
        stray[n].rx_data = 0x5a5a000000000000ull + n;
      }
      channel.inject(stray);
    }
  });
  start_both(full, 0x1, 0x1, 300);
  wait_both_stopped(full, 0x1, 0x1, 10000);
  settle(full, 200);

  // Every faulted round ended by timeout with the default state, and every
  // other one used its result
  for (unsigned round = 0; round < kRounds; ++round) {
    const char* name = nullptr;
    for (const Case& c : cases) {
      if (c.packet == round) name = c.name;
    }
    uint32_t word = read_reg(drive, 0, round + 1);
    uint32_t flags = word >> 2;
    if (name) {
      full.check((flags & FLAG_TIMEOUT) && (word & 3) == 2,
                 "round %u (%s): result word 0x%x, expected the timeout default", round, name, word);
    } else {
      full.check(word == remote_word((*states)[round]), "round %u: result word 0x%x, expected 0x%x", round, word,
                 remote_word((*states)[round]));
    }
  }

  // Counts and records
  check_drive_sequencer(drive, 0, "link errors");
  check_receiver(drive, "link errors");
  check_transmitter(full, "link errors");
  check_errors(drive, "drive-only chip");
  for (const ChannelPacket& packet : channel.packets()) full.info("%s", packet.str().c_str());
}

}  // namespace

// Bit flips, a truncated packet, a lost packet, a sop inside a packet and
// stray words, with a clean packet after each fault
KRK_TWO_CHIP_TEST(link_errors) {
  run(tb,
      {
          {1, LinkFault{LinkFault::FlipBit, 1, 45}, "bit flip in a result word"},
          {3, LinkFault{LinkFault::FlipBit, 0, 50}, "bit flip in the header sequence number"},
          {9, LinkFault{LinkFault::Truncate, 2}, "truncated packet"},
          {11, LinkFault{LinkFault::Drop}, "lost packet"},
          {12, LinkFault{LinkFault::FlipBit, 2, 3}, "bit flip in the trailer"},
      },
      true);
  model::LinkCounters counters = tb.peer().model.link_counters();
  tb.check(counters.crc_errors == 3 && counters.framing_errors == 3 && counters.gaps >= 1,
           "model counted %u CRC errors, %u framing errors and %u gaps, fewer than the faults made",
           counters.crc_errors, counters.framing_errors, counters.gaps);
}

// An idle cycle between the result word and the trailer drops the packet,
// and the trailer after it is ignored with no second error
KRK_TWO_CHIP_TEST(link_idle_inside) {
  run(tb, {{7, LinkFault{LinkFault::IdleInside, 1, 0, 1}, "idle cycle inside a packet"}}, false);
  uint32_t framing = tb.peer().model.link_counters().framing_errors;
  tb.check(framing == 1, "model counted %u framing errors, expected 1", framing);
}

// A header count over 16 drops the packet, and its other words are ignored
// with no second error
KRK_TWO_CHIP_TEST(link_bad_count) {
  run(tb, {{7, LinkFault{LinkFault::FlipBit, 0, 47}, "header count over 16"}}, false);
  uint32_t framing = tb.peer().model.link_counters().framing_errors;
  tb.check(framing == 1, "model counted %u framing errors, expected 1", framing);
}

}  // namespace krk::tests
