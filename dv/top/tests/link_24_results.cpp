// Results of every channel in one cycle across the link

#include <algorithm>
#include <deque>

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kLead = 100;
constexpr unsigned kLag = 2;
constexpr uint32_t kWaitTimeout = 200;
constexpr unsigned kPacketMost = 16;

// Figures of the Latency section and the transmitter
constexpr unsigned kToTransmitter = 16;
constexpr unsigned kTrailerToWait = 5;
constexpr unsigned kWaitToPlay = 9;
constexpr unsigned kWaitToBranchPlay = 12;
constexpr unsigned kOnChipTarget = 32;
constexpr unsigned kLinkExtra = 32;

// Channels with a second window, kLag cycles after the first
constexpr uint32_t kSecondMask = (1u << 0) | (1u << (kChannels - 4));

// A packet as the transmitter's rules place it
struct Planned {
  uint64_t header = 0;
  uint64_t trailer = 0;
  std::vector<unsigned> channels;
};

// Packs results that reach the transmitter in the given cycles: in every
// free cycle the oldest result of each channel, the lowest sixteen channels
// first, the header in the next cycle and the trailer ceil(k/2) + 1 after it
std::vector<Planned> pack(std::vector<std::deque<uint64_t>> arrivals) {
  std::vector<Planned> packets;
  uint64_t free_from = 0;
  uint64_t cycle = ~uint64_t{0};
  for (const auto& queue : arrivals) {
    if (!queue.empty()) cycle = std::min(cycle, queue.front());
  }
  for (;; ++cycle) {
    bool left = false;
    for (const auto& queue : arrivals) left |= !queue.empty();
    if (!left) break;
    if (cycle < free_from) continue;
    Planned packet;
    for (unsigned channel = 0; channel < arrivals.size() && packet.channels.size() < kPacketMost; ++channel) {
      if (!arrivals[channel].empty() && arrivals[channel].front() <= cycle) {
        packet.channels.push_back(channel);
        arrivals[channel].pop_front();
      }
    }
    if (packet.channels.empty()) continue;
    packet.header = cycle + 1;
    packet.trailer = packet.header + (packet.channels.size() + 1) / 2 + 1;
    free_from = packet.trailer;
    packets.push_back(packet);
  }
  return packets;
}

// Trailer cycle of each result of each channel
std::vector<std::vector<uint64_t>> trailers_of(const std::vector<Planned>& packets) {
  std::vector<std::vector<uint64_t>> trailers(kChannels);
  for (const Planned& packet : packets) {
    for (unsigned channel : packet.channels) trailers[channel].push_back(packet.trailer);
  }
  return trailers;
}

enum class Mark { Play, BranchPlay, LateProbe };

struct Variant {
  const char* name;
  Mark mark;
  uint32_t second_mask;
};

// Full chip: one readout, a window on the sequencer's own channel ending in
// L, and a second one kLag cycles later on the channels of the mask
as::Program readout_program(bool second) {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset);
  if (second) p << as::acquire(2, kWindowLength, 0, kWindowOffset + kLag);
  p << as::halt();
  return p;
}

// Drive-only chip: wait for the remote result of the channel with the
// cursor on L, then the mark at offset cycles after L, and the second
// result when there is one
as::Program remote_program(unsigned channel, unsigned state, Mark mark, unsigned offset, bool second) {
  as::Program p;
  p << as::advance(kLead) << as::arm(0, as::REMOTE, channel, 1, kWindowOffset);
  if (second) p << as::arm(1, as::REMOTE, channel, 2, kWindowOffset + kLag);
  p << as::advance(kWindowOffset + kWindowLength - 1) << as::wait(0, 1, 3, kWaitTimeout);
  if (mark == Mark::BranchPlay) {
    p.emit(as::branch_mask(true, 1, 3, state, 0), "mark");
    p.emit(as::jump(0), "rest");
    p.label("mark") << as::play(kWaveMark, 0x300, 0, offset);
  } else {
    p << as::play_if(1, state, kWaveMark, 0x300, offset);
  }
  p.label("rest");
  if (second) p << as::wait(1, 2, 3, kWaitTimeout);
  p << as::halt();
  return p;
}

// Runs one round and returns the worst mark latency from L
unsigned run(Harness& full, const Variant& variant) {
  Harness& drive = full.peer();

  // Plan the packets from the cycles the results reach the transmitter
  std::vector<std::deque<uint64_t>> arrivals(kChannels);
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    arrivals[channel].push_back(kToTransmitter);
    if ((variant.second_mask >> channel) & 1) arrivals[channel].push_back(kToTransmitter + kLag);
  }
  std::vector<Planned> planned = pack(arrivals);
  std::vector<std::vector<uint64_t>> trailers = trailers_of(planned);

  std::vector<unsigned> states(kSequencers);
  std::vector<unsigned> offsets(kSequencers);
  for (unsigned s = 0; s < kSequencers; ++s) {
    bool second = (variant.second_mask >> s) & 1;
    states[s] = (full.rng()() >> 9) & 1;
    unsigned figure = variant.mark == Mark::BranchPlay ? kWaitToBranchPlay : kWaitToPlay;
    unsigned on_time = static_cast<unsigned>(trailers[s].front()) + kTrailerToWait + figure;
    offsets[s] = variant.mark == Mark::LateProbe ? 1 : on_time;
    full.qubits.set_state(s, states[s]);
    full.load_program(s, readout_program(second).words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    drive.load_program(s, remote_program(s, states[s], variant.mark, offsets[s], second).words());
    drive.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
    set_late_fire(drive, s, true);
  }
  size_t first_trigger = drive.wavegen.triggers().size();
  size_t first_packet = full.link.sent().size();
  uint64_t start_ts = start_both(full, kSequencerMask, kSequencerMask);
  wait_both_stopped(full, kSequencerMask, kSequencerMask, 6000);
  settle(full, 150);
  uint64_t last_sample = full.cycle_of_ts(start_ts + kLead + kWindowOffset + kWindowLength - 1);

  // Packets at the transmit port against the plan
  const std::vector<SentPacket>& sent = full.link.sent();
  size_t packets = sent.size() - first_packet;
  full.check(packets == planned.size(), "%s: %zu packets, expected %zu", variant.name, packets, planned.size());
  for (size_t n = 0; n < std::min(packets, planned.size()); ++n) {
    const SentPacket& packet = sent[first_packet + n];
    std::vector<unsigned> channels;
    for (uint32_t entry : packet.entries) channels.push_back(model::LinkEntry::decode(entry).channel);
    std::vector<unsigned> unique = channels;
    std::sort(unique.begin(), unique.end());
    unique.erase(std::unique(unique.begin(), unique.end()), unique.end());
    full.check(unique.size() == channels.size(), "%s: packet %zu holds two results of one channel", variant.name, n);
    full.check(channels == planned[n].channels, "%s: packet %zu holds %zu results, expected channels %u to %u (%zu)",
               variant.name, n, channels.size(), planned[n].channels.front(), planned[n].channels.back(),
               planned[n].channels.size());
    long long header = static_cast<long long>(packet.header_cycle - last_sample);
    long long trailer = static_cast<long long>(packet.trailer_cycle - last_sample);
    full.check(header == static_cast<long long>(planned[n].header) &&
                   trailer == static_cast<long long>(planned[n].trailer),
               "%s: packet %zu header at L + %lld and trailer at L + %lld, expected L + %llu and L + %llu",
               variant.name, n, header, trailer, static_cast<unsigned long long>(planned[n].header),
               static_cast<unsigned long long>(planned[n].trailer));
    full.progress("%s: packet %zu of %zu results, header at L + %lld, trailer at L + %lld", variant.name, n,
                  channels.size(), header, trailer);
  }

  // Marks on the drive-only chip
  unsigned worst = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    std::vector<Trigger> marks;
    for (size_t n = first_trigger; n < drive.wavegen.triggers().size(); ++n) {
      const Trigger& trigger = drive.wavegen.triggers()[n];
      if (trigger.port == s && trigger.wave == kWaveMark) marks.push_back(trigger);
    }
    if (marks.size() != 1) {
      full.fail("%s: drive-only sequencer %u fired %zu marks, expected one", variant.name, s, marks.size());
      continue;
    }
    unsigned latency = static_cast<unsigned>(marks[0].cycle - last_sample);
    worst = std::max(worst, latency);
    if (variant.mark == Mark::LateProbe) {
      full.check(marks[0].late, "%s: sequencer %u mark due at L + 1 not flagged late", variant.name, s);
    } else {
      full.check(latency == offsets[s] && !marks[0].late, "%s: sequencer %u mark at L + %u%s, expected L + %u on time",
                 variant.name, s, latency, marks[0].late ? " late" : "", offsets[s]);
    }
    uint32_t word = read_reg(drive, s, 1);
    full.check(word == remote_word(states[s]), "%s: sequencer %u result word 0x%x, expected 0x%x", variant.name, s,
               word, remote_word(states[s]));
    if ((variant.second_mask >> s) & 1) {
      uint32_t again = read_reg(drive, s, 2);
      full.check(again == remote_word(states[s]), "%s: sequencer %u second result word 0x%x, expected 0x%x",
                 variant.name, s, again, remote_word(states[s]));
    }
    check_drive_sequencer(drive, s, variant.name);
  }
  full.progress("%s: latest mark at L + %u", variant.name, worst);
  return worst;
}

}  // namespace

KRK_TWO_CHIP_TEST(link_24_results) {
  Harness& full = tb;
  tb.set_watchdog(300000);
  tb.progress("%u channels end a window in one cycle", kChannels);

  // The plan of the transmitter rules against the Latency section figures
  std::vector<std::deque<uint64_t>> all(kChannels, std::deque<uint64_t>{kToTransmitter});
  std::vector<std::vector<uint64_t>> trailers = trailers_of(pack(all));
  tb.check(trailers[0].front() + kTrailerToWait + kWaitToPlay == 40 &&
               trailers[0].front() + kTrailerToWait + kWaitToBranchPlay == 43,
           "the first packet's results are not due at L + 40 and L + 43");
  if (kChannels > kPacketMost) {
    uint64_t second = trailers[kPacketMost].front();
    tb.check(second + kTrailerToWait + kWaitToPlay == 46 && second + kTrailerToWait + kWaitToBranchPlay == 49,
             "the second packet's results are not due at L + 46 and L + 49");
  }

  for (unsigned channel = 0; channel < kChannels; ++channel) setup_readout(full, channel, 120.0);
  align_both(full);
  enable_link(full, kChannelMask);

  // Marks at the first deadline that the figures put on time
  run(full, Variant{"predicated PLAY on time", Mark::Play, 0});
  run(full, Variant{"BRANCH and PLAY on time", Mark::BranchPlay, 0});

  // Worst path, at most 32 cycles more than on chip
  unsigned worst = run(full, Variant{"marks due at once", Mark::LateProbe, 0});
  tb.progress("last sample to remote conditional trigger %u cycles, target %u", worst, kOnChipTarget + kLinkExtra);
  tb.check(worst <= kOnChipTarget + kLinkExtra, "link path latency %u cycles exceeds %u", worst,
           kOnChipTarget + kLinkExtra);

  // Second results of two channels go in later packets
  run(full, Variant{"second results of two channels", Mark::Play, kSecondMask});

  full.expect_read(link_reg(KRK_LK_TX_DROP_COUNT), 0, 0xffffffff, "TX_DROP_COUNT");
  check_receiver(full.peer(), "24 results");
  check_transmitter(full, "24 results");
  check_errors(full, "full chip");
  check_errors(full.peer(), "drive-only chip");
}

}  // namespace krk::tests
