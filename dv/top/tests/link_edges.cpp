// Link resets and enable at packet edges

#include <algorithm>
#include <map>

#include "two_chip.h"

namespace krk::tests {
namespace {

// A window result leaves the integrator in L + 9 for a last sample at the
// port in cycle L, leaves its discriminator six cycles later and reaches
// the transmitter in the cycle after that
constexpr uint64_t kAtTransmitter = 16;
constexpr unsigned kDefaultState = 2;
constexpr unsigned kLead = 100;
constexpr unsigned kFullPacketWords = 10;
// The AXI4-Lite master's usual chance of holding a valid back
constexpr double kMasterStall = 0.3;
constexpr unsigned kFollowPlay = 220;

// One window of a round: its channel, the cycle of its PLAY in the round,
// its delay beyond kWindowOffset and its serial
struct Window {
  unsigned channel;
  unsigned play;
  unsigned extra;
  unsigned serial;
};

struct Round {
  std::vector<Window> windows;
  unsigned timeout = 100;
  unsigned length = 500;
};

// What the remote wait on a window must end with
enum class Outcome { Remote, Timeout, TimeoutGap };

// One window on every channel, all ending in the same cycle
std::vector<Window> all_channels(unsigned serial, unsigned play = 0) {
  std::vector<Window> windows;
  for (unsigned channel = 0; channel < kChannels; ++channel) windows.push_back(Window{channel, play, 0, serial});
  return windows;
}

// Rounds of readouts on the full chip and remote waits on the drive-only
// chip, one after the other on a shared timeline
class Plan {
 public:
  Plan(Harness& full, std::vector<Round> rounds) : full_(full), rounds_(std::move(rounds)) {
    uint64_t offset = kLead;
    for (const Round& round : rounds_) {
      starts_.push_back(offset);
      offset += round.length;
    }
    end_ = offset;
    for (unsigned r = 0; r < rounds_.size(); ++r) {
      for (unsigned w = 0; w < rounds_[r].windows.size(); ++w) outcomes_[{r, w}] = Outcome::Remote;
    }
  }

  // Loads both chips, aligns them and starts every sequencer
  void start() {
    Harness& drive = full_.peer();
    for (unsigned channel = 0; channel < kChannels; ++channel) {
      setup_readout(full_, channel, 120.0);
      states_[channel] = (full_.rng()() >> 9) & 1;
      full_.qubits.set_state(channel, states_[channel]);
    }
    align_both(full_);
    enable_link(full_, kChannelMask);
    for (unsigned s = 0; s < kSequencers; ++s) {
      full_.load_program(s, readout_program(s).words());
      full_.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
      drive.load_program(s, wait_program(s).words());
      drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    }
    start_ts_ = start_both(full_, kSequencerMask, kSequencerMask);
  }

  // Port cycle of a window's last sample and of its arrival at the
  // transmitter
  uint64_t last_sample(unsigned round, unsigned window) const {
    const Window& w = rounds_[round].windows[window];
    return full_.cycle_of_ts(start_ts_ + starts_[round] + w.play + kWindowOffset + w.extra + kWindowLength - 1);
  }
  uint64_t arrival(unsigned round, unsigned window) const { return last_sample(round, window) + kAtTransmitter; }
  uint64_t round_cycle(unsigned round) const { return full_.cycle_of_ts(start_ts_ + starts_[round]); }

  void expect(unsigned round, unsigned window, Outcome outcome) { outcomes_[{round, window}] = outcome; }
  void expect_round(unsigned round, Outcome outcome) {
    for (unsigned w = 0; w < rounds_[round].windows.size(); ++w) expect(round, w, outcome);
  }

  // Runs to the end, then checks every wait result and both link ends
  void finish(const std::string& what) {
    Harness& drive = full_.peer();
    full_.run_until_ts(start_ts_ + end_);
    wait_both_stopped(full_, kSequencerMask, kSequencerMask, 4000);
    settle(full_, 200);
    for (const auto& [key, rd] : registers_) {
      const Window& w = rounds_[key.first].windows[key.second];
      Outcome outcome = outcomes_[key];
      uint32_t word = read_reg(drive, w.channel, rd);
      uint32_t expected = remote_word(states_[w.channel]);
      if (outcome == Outcome::Timeout) expected = kDefaultState | (FLAG_TIMEOUT << 2);
      if (outcome == Outcome::TimeoutGap) expected = kDefaultState | ((FLAG_TIMEOUT | FLAG_LINK_GAP) << 2);
      drive.check(word == expected, "%s: round %u channel %u serial %u: wait result 0x%x, expected 0x%x", what.c_str(),
                  key.first, w.channel, w.serial, word, expected);
    }
    for (unsigned s = 0; s < kSequencers; ++s) check_drive_sequencer(drive, s, what);
    check_receiver(drive, what);
    check_transmitter(full_, what);
    check_errors(drive, "drive-only chip");
    check_errors(full_, "full chip");
    full_.progress("%s: %zu wait results checked", what.c_str(), registers_.size());
  }

  // The completed packet that carries a window's result, if any
  const SentPacket* packet_of(unsigned round, unsigned window) const {
    const Window& w = rounds_[round].windows[window];
    for (const SentPacket& packet : full_.link.sent()) {
      for (uint32_t bits : packet.entries) {
        model::LinkEntry entry = model::LinkEntry::decode(bits);
        if (entry.channel == w.channel && entry.serial == w.serial && packet.header_cycle > round_cycle(round)) {
          return &packet;
        }
      }
    }
    return nullptr;
  }

  // Checks that a result went out alone or not at all
  void expect_sent(unsigned round, unsigned window, uint64_t header, uint16_t sequence, size_t count,
                   const std::string& what) {
    const SentPacket* packet = packet_of(round, window);
    if (!packet) {
      full_.fail("%s: the result was never sent, expected a header in cycle %llu", what.c_str(),
                 static_cast<unsigned long long>(header));
      return;
    }
    full_.check(packet->header_cycle == header && packet->sequence == sequence && packet->entries.size() == count &&
                    packet->drops == 0,
                "%s: sent in packet %u with %zu results and %u drops, header in cycle %llu, expected packet %u with "
                "%zu results, header in cycle %llu",
                what.c_str(), packet->sequence, packet->entries.size(), packet->drops,
                static_cast<unsigned long long>(packet->header_cycle), sequence, count,
                static_cast<unsigned long long>(header));
  }
  void expect_unsent(unsigned round, unsigned window, const std::string& what) {
    const SentPacket* packet = packet_of(round, window);
    full_.check(packet == nullptr, "%s: the result was sent in packet %u, header in cycle %llu", what.c_str(),
                packet ? packet->sequence : 0, packet ? static_cast<unsigned long long>(packet->header_cycle) : 0ull);
  }

 private:
  std::vector<const Window*> windows_of(unsigned round, unsigned channel, std::vector<unsigned>* indices) const {
    std::vector<const Window*> found;
    for (unsigned w = 0; w < rounds_[round].windows.size(); ++w) {
      if (rounds_[round].windows[w].channel != channel) continue;
      found.push_back(&rounds_[round].windows[w]);
      if (indices) indices->push_back(w);
    }
    return found;
  }

  as::Program readout_program(unsigned channel) const {
    as::Program p;
    p << as::advance(kLead);
    for (unsigned r = 0; r < rounds_.size(); ++r) {
      unsigned cursor = 0;
      unsigned played = ~0u;
      for (const Window* w : windows_of(r, channel, nullptr)) {
        if (w->play != played) {
          if (w->play > cursor) p << as::advance(w->play - cursor);
          cursor = w->play;
          played = w->play;
          p << as::play(kWaveReadout, 0x4000);
        }
        p << as::acquire(w->serial, kWindowLength, 0, kWindowOffset + w->extra);
      }
      p << as::advance(rounds_[r].length - cursor);
    }
    p << as::halt();
    return p;
  }

  // Arms one slot per window at the start of the round and waits on each
  // once the last window has ended
  as::Program wait_program(unsigned channel) {
    as::Program p;
    p << as::advance(kLead);
    unsigned rd = 1;
    for (unsigned r = 0; r < rounds_.size(); ++r) {
      std::vector<unsigned> indices;
      std::vector<const Window*> windows = windows_of(r, channel, &indices);
      unsigned end = 0;
      for (unsigned slot = 0; slot < windows.size(); ++slot) {
        const Window& w = *windows[slot];
        unsigned open = w.play + kWindowOffset + w.extra;
        p << as::arm(slot, as::REMOTE, channel, w.serial, static_cast<int32_t>(open));
        end = std::max(end, open + kWindowLength);
      }
      if (end > 0) p << as::advance(end);
      for (unsigned slot = 0; slot < windows.size(); ++slot) {
        p << as::wait(slot, rd, kDefaultState, rounds_[r].timeout);
        registers_[{r, indices[slot]}] = rd++;
      }
      p << as::advance(rounds_[r].length - end);
    }
    p << as::halt();
    return p;
  }

  Harness& full_;
  std::vector<Round> rounds_;
  std::vector<uint64_t> starts_;
  uint64_t end_ = 0;
  uint64_t start_ts_ = 0;
  std::array<unsigned, kChannels> states_{};
  std::map<std::pair<unsigned, unsigned>, Outcome> outcomes_;
  std::map<std::pair<unsigned, unsigned>, unsigned> registers_;
};

// Writes a register with its AW and W handshakes in a chosen cycle. The
// master holds no valid for this write, then stalls at random again.
void write_accepted_in(Harness& chip, uint32_t addr, uint32_t data, uint64_t accept, const std::string& what) {
  chip.check(chip.cycle() <= accept, "%s: planned for cycle %llu, but the test is at cycle %llu", what.c_str(),
             static_cast<unsigned long long>(accept), static_cast<unsigned long long>(chip.cycle()));
  while (chip.cycle() < accept) chip.tick();
  chip.axil.set_stall(0.0);
  chip.write(addr, data);
  chip.axil.set_stall(kMasterStall);
  chip.check(chip.last_write_accept() == accept, "%s: write accepted in cycle %llu, planned for %llu", what.c_str(),
             static_cast<unsigned long long>(chip.last_write_accept()), static_cast<unsigned long long>(accept));
  chip.progress("%s: accepted in cycle %llu, reads back from cycle %llu", what.c_str(),
                static_cast<unsigned long long>(chip.last_write_accept()),
                static_cast<unsigned long long>(chip.last_write_accept() + model::kLinkControlDelay));
}

// Link error records of the receiver on a chip's ring, in ring order
std::vector<ErrorRecord> receiver_records(Harness& chip) {
  std::vector<ErrorRecord> found;
  for (const Beat& beat : chip.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) != RECORD_ERROR) continue;
    ErrorRecord record = decode_error(beat.data());
    if (record.source == SOURCE_LINK_RX) found.push_back(record);
  }
  return found;
}

void expect_receiver_records(Harness& drive, const std::vector<std::pair<unsigned, uint64_t>>& expected) {
  std::vector<ErrorRecord> found = receiver_records(drive);
  drive.check(found.size() == expected.size(), "%zu receiver records on the ring, expected %zu", found.size(),
              expected.size());
  for (size_t n = 0; n < std::min(found.size(), expected.size()); ++n) {
    uint64_t detail = found[n].detail & (found[n].cause == CAUSE_LINK_GAP ? 0xffffffffff : 0xffff);
    drive.check(found[n].cause == expected[n].first && detail == expected[n].second,
                "receiver record %zu: %s, expected cause 0x%02x detail 0x%llx", n, found[n].str().c_str(),
                expected[n].first, static_cast<unsigned long long>(expected[n].second));
  }
}

// Sequence number owed to a header, from the headers that crossed the link
// before it
uint16_t sequence_before(Harness& full, uint64_t header) {
  uint16_t next = 0;
  for (const ChannelPacket& packet : full.bench().channel().packets()) {
    if (packet.header_in < header) next = static_cast<uint16_t>(packet.sequence + 1);
  }
  return next;
}

const ChannelPacket* channel_packet_at(Harness& full, uint64_t header) {
  for (const ChannelPacket& packet : full.bench().channel().packets()) {
    if (packet.header_in == header) return &packet;
  }
  return nullptr;
}

uint32_t drive_counter(Harness& drive, uint32_t offset) { return drive.read(link_reg(offset)); }

}  // namespace

// Transmitter software reset released while results arrive: one result in
// the last held cycle, one in the first clear cycle and one in the cycle
// after, first between packets and then after a reset that cut a packet
KRK_TWO_CHIP_TEST(link_tx_reset_after) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);

  std::vector<Window> staggered = {{0, 0, 0, 2}, {1, 0, 1, 2}, {2, 0, 2, 2}};
  std::vector<Window> cut = all_channels(3);
  for (unsigned channel = 0; channel < 3; ++channel) cut.push_back(Window{channel, 200, channel, 4});
  Plan plan(full, {Round{all_channels(1)}, Round{staggered}, Round{cut, 300, 800}, Round{all_channels(5)}});
  plan.start();

  // Between packets: hold the transmitter from well before the round and
  // clear the bit in the cycle in which channel 1's result arrives
  uint64_t first_clear = plan.arrival(1, 1);
  full.check(plan.arrival(1, 0) + 1 == first_clear && plan.arrival(1, 2) == first_clear + 1,
             "the staggered results do not arrive in consecutive cycles");
  write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE | KRK_LK_TX_CTRL_SOFT_RESET,
                    first_clear - 60, "transmitter reset between packets");
  write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE, first_clear - model::kLinkControlDelay,
                    "transmitter release on a result");
  full.tick(40);
  uint16_t sequence = sequence_before(full, first_clear + 1);

  // The result of the last held cycle is discarded, the one of the first
  // clear cycle goes out at once and the next one follows its trailer
  plan.expect_unsent(1, 0, "between packets, result in the last held cycle");
  plan.expect_sent(1, 1, first_clear + 1, sequence, 1, "between packets, result in the first clear cycle");
  plan.expect_sent(1, 2, first_clear + 4, static_cast<uint16_t>(sequence + 1), 1,
                   "between packets, result in the cycle after");
  plan.expect(1, 0, Outcome::Timeout);
  full.progress("between packets: packets %u and %u sent in cycles %llu and %llu", sequence, sequence + 1,
                static_cast<unsigned long long>(first_clear + 1), static_cast<unsigned long long>(first_clear + 4));

  // In a packet: the reset reads set with the fifth word on the port
  uint64_t header = plan.arrival(2, 0) + 1;
  write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE | KRK_LK_TX_CTRL_SOFT_RESET,
                    header + 4 - model::kLinkControlDelay, "transmitter reset in a packet");
  first_clear = plan.arrival(2, 17);
  write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE, first_clear - model::kLinkControlDelay,
                    "transmitter release on a result after the cut");
  full.tick(40);
  uint16_t cut_sequence = sequence_before(full, header);

  const ChannelPacket* cut_packet = channel_packet_at(full, header);
  full.check(cut_packet && cut_packet->sequence == cut_sequence && cut_packet->count == 16,
             "no header of 16 results with number %u in cycle %llu", cut_sequence,
             static_cast<unsigned long long>(header));
  for (unsigned w = 0; w < 16; ++w) plan.expect_unsent(2, w, "result of the cut packet");
  plan.expect_unsent(2, 16, "after the cut, result in the last held cycle");
  plan.expect_sent(2, 17, first_clear + 1, static_cast<uint16_t>(cut_sequence + 1), 1,
                   "after the cut, result in the first clear cycle");
  plan.expect_sent(2, 18, first_clear + 4, static_cast<uint16_t>(cut_sequence + 2), 1,
                   "after the cut, result in the cycle after");

  // The cut packet used its number, so the next one is a gap that flags
  // every wait still pending
  plan.expect_round(2, Outcome::TimeoutGap);
  plan.expect(2, 17, Outcome::Remote);
  plan.expect(2, 18, Outcome::Remote);
  full.progress("in a packet: packet %u cut, packets %u and %u sent in cycles %llu and %llu", cut_sequence,
                cut_sequence + 1, cut_sequence + 2, static_cast<unsigned long long>(first_clear + 1),
                static_cast<unsigned long long>(first_clear + 4));

  plan.finish("transmitter reset");
  drive.check(drive_counter(drive, KRK_LK_RX_FRAMING_ERROR_COUNT) == 1 &&
                  drive_counter(drive, KRK_LK_RX_GAP_COUNT) == 1,
              "the receiver must count the cut packet as one framing error and the packet after it as one gap");
  expect_receiver_records(drive, {{CAUSE_LINK_FRAMING, 5},
                                  {CAUSE_LINK_GAP, (uint64_t{cut_sequence} << 16) | (cut_sequence + 1)}});
}

// Transmitter enable cleared with a packet on the port, at its trailer and
// one cycle after its trailer, with results waiting behind it
KRK_TWO_CHIP_TEST(link_tx_disable) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);

  std::vector<Window> mid = all_channels(1);
  mid.push_back(Window{0, 0, 3, 2});
  mid.push_back(Window{1, 0, 5, 2});
  mid.push_back(Window{2, 0, 12, 2});
  std::vector<Window> behind = all_channels(3);
  behind.push_back(Window{0, 0, 3, 4});
  behind.push_back(Window{1, 0, 5, 4});
  std::vector<Window> after = all_channels(5);
  after.push_back(Window{0, 0, 3, 6});
  after.push_back(Window{1, 0, 5, 6});
  Plan plan(full, {Round{all_channels(0)}, Round{mid}, Round{behind}, Round{after}, Round{all_channels(7)}});
  plan.start();
  const uint32_t disabled = 0;

  // Mid-packet: the enable reads clear with the fourth word on the port.
  // The packet finishes, and the result queued before, the one arriving
  // during the packet and the one arriving after its trailer are discarded.
  uint64_t header = plan.arrival(1, 0) + 1;
  write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), disabled, header + 3 - model::kLinkControlDelay,
                    "enable cleared in a packet");
  uint16_t sequence = sequence_before(full, header);
  full.check(plan.arrival(1, 16) < header + 3 && plan.arrival(1, 17) > header + 3 &&
                 plan.arrival(1, 18) > header + kFullPacketWords,
             "the second results do not arrive before, during and after the cut as planned");
  full.tick(60);
  for (unsigned w = 0; w < 16; ++w) plan.expect_sent(1, w, header, sequence, 16, "packet on the port when disabled");
  const SentPacket* packet = plan.packet_of(1, 0);
  full.check(packet && packet->trailer_cycle == header + kFullPacketWords - 1,
             "the packet on the port did not end with its trailer in cycle %llu",
             static_cast<unsigned long long>(header + kFullPacketWords - 1));
  for (unsigned w = 16; w < 19; ++w) {
    plan.expect_unsent(1, w, "result behind a disabled packet");
    plan.expect(1, w, Outcome::Timeout);
  }
  write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE, full.cycle(), "enable set again");
  full.progress("mid-packet: packet %u finished, three results behind it discarded", sequence);

  // At the trailer and one cycle after: two results wait behind the packet
  for (unsigned round = 2; round <= 3; ++round) {
    header = plan.arrival(round, 0) + 1;
    uint64_t trailer = header + kFullPacketWords - 1;
    uint64_t clear = round == 2 ? trailer : trailer + 1;
    write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), disabled, clear - model::kLinkControlDelay,
                      round == 2 ? "enable cleared at the trailer" : "enable cleared after the trailer");
    sequence = sequence_before(full, header);
    full.tick(60);
    for (unsigned w = 0; w < 16; ++w) {
      plan.expect_sent(round, w, header, sequence, 16, "packet before the waiting results");
    }
    for (unsigned w = 16; w < 18; ++w) {
      if (round == 2) {
        plan.expect_unsent(round, w, "waiting result, enable clear at the trailer");
        plan.expect(round, w, Outcome::Timeout);
      } else {
        plan.expect_sent(round, w, trailer + 1, static_cast<uint16_t>(sequence + 1), 2,
                         "waiting result, packet started at the trailer");
      }
    }
    write_accepted_in(full, link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE, full.cycle(), "enable set again");
  }

  plan.finish("transmitter disable");
  uint32_t drops = full.read(link_reg(KRK_LK_TX_DROP_COUNT));
  full.check(drops == 0, "TX_DROP_COUNT %u, discarded results are not drops", drops);
  drive.check(drive_counter(drive, KRK_LK_RX_GAP_COUNT) == 0 &&
                  drive_counter(drive, KRK_LK_RX_FRAMING_ERROR_COUNT) == 0,
              "a disable must leave the receiver with no gap and no framing error");
  expect_receiver_records(drive, {});
}

// Receiver software reset in the middle of a packet, once held past its
// trailer and once released while the rest of the packet still arrives
KRK_TWO_CHIP_TEST(link_rx_reset_packet) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);

  // Each reset round has a second readout whose packet arrives while the
  // waits on the lost packet are still pending
  auto reset_round = [](unsigned serial) {
    std::vector<Window> windows = all_channels(serial);
    std::vector<Window> next = all_channels(serial + 1, kFollowPlay);
    windows.insert(windows.end(), next.begin(), next.end());
    return Round{windows, 300, 800};
  };
  Plan plan(full, {Round{all_channels(0)}, reset_round(1), reset_round(3), Round{all_channels(5)}});
  plan.start();

  // Held past the trailer: the packet is never released and the receiver
  // forgets its expectation, so the next packet is no gap
  uint64_t header = plan.arrival(1, 0) + 1;
  write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE | KRK_LK_RX_CTRL_SOFT_RESET,
                    header + 4 - model::kLinkControlDelay, "receiver reset with the fifth word at the port");
  write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE, header + 30 - model::kLinkControlDelay,
                    "receiver release after the trailer");
  uint32_t sequence = drive_counter(drive, KRK_LK_RX_SEQUENCE);
  drive.check((sequence & KRK_LK_RX_SEQUENCE_EXPECTED) == 0, "RX_SEQUENCE 0x%05x after the reset, expected none",
              sequence);
  drive.check(drive_counter(drive, KRK_LK_RX_PACKET_COUNT) == 1, "the packet cut by the reset was counted as good");
  for (unsigned w = 0; w < 16; ++w) plan.expect(1, w, Outcome::Timeout);

  // Released inside the packet: its last words are stray and count once
  header = plan.arrival(2, 0) + 1;
  write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE | KRK_LK_RX_CTRL_SOFT_RESET,
                    header + 1 - model::kLinkControlDelay, "receiver reset with the second word at the port");
  write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE, header + 6 - model::kLinkControlDelay,
                    "receiver release with the seventh word at the port");
  for (unsigned w = 0; w < 16; ++w) plan.expect(2, w, Outcome::Timeout);

  plan.finish("receiver reset in a packet");
  drive.check(drive_counter(drive, KRK_LK_RX_GAP_COUNT) == 0 &&
                  drive_counter(drive, KRK_LK_RX_FRAMING_ERROR_COUNT) == 1,
              "the receiver must count no gap and one framing error for the stray words");
  expect_receiver_records(drive, {{CAUSE_LINK_FRAMING, 0}});
}

// Receiver software reset released one cycle before, in and one cycle after
// the cycle of a header at its port
KRK_TWO_CHIP_TEST(link_rx_header_after) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);
  std::vector<Round> rounds;
  for (unsigned serial = 0; serial < 6; ++serial) rounds.push_back(Round{all_channels(serial)});
  Plan plan(full, rounds);
  plan.start();

  // The reset holds round 1's packet off and ends in the cycle of round 2's
  // header, which is taken without a gap because nothing is expected
  write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE | KRK_LK_RX_CTRL_SOFT_RESET,
                    plan.arrival(1, 0) - 60, "receiver reset before round 1");
  uint64_t header = plan.arrival(2, 0) + 1;
  write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE, header - model::kLinkControlDelay,
                    "receiver release on the header of round 2");
  plan.expect_round(1, Outcome::Timeout);

  // Released one cycle after a header, which is lost with its packet, and
  // one cycle before a header, which is taken
  const int offsets[] = {1, -1};
  for (unsigned n = 0; n < 2; ++n) {
    unsigned round = 3 + n;
    header = plan.arrival(round, 0) + 1;
    write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE | KRK_LK_RX_CTRL_SOFT_RESET,
                      header - 60, "receiver reset before round " + std::to_string(round));
    write_accepted_in(drive, link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE,
                      header + offsets[n] - model::kLinkControlDelay,
                      "receiver release " + std::string(offsets[n] > 0 ? "after" : "before") + " the header of round " +
                          std::to_string(round));
  }
  plan.expect_round(3, Outcome::Timeout);

  plan.finish("receiver release on a header");
  drive.check(drive_counter(drive, KRK_LK_RX_GAP_COUNT) == 0 &&
                  drive_counter(drive, KRK_LK_RX_FRAMING_ERROR_COUNT) == 1,
              "the receiver must count no gap and one framing error for the packet without its header");
  expect_receiver_records(drive, {{CAUSE_LINK_FRAMING, 0}});
}

}  // namespace krk::tests
