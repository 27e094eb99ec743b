// Transmitter drops in the cycle of a packet that passes a channel over

#include <algorithm>
#include <map>

#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kLead = 100;
constexpr unsigned kPacketMost = 16;
constexpr unsigned kQueueDepth = 2;
constexpr unsigned kDropFieldMost = 255;

// Lower channels end a second window kLowLag cycles after the first, so
// that each has a result waiting when the first packet's trailer frees the
// port
constexpr unsigned kLowLag = 8;

// The highest channel yields eight results in eight cycles from kBurstLag
// cycles after the others: a window, six refused acquires held behind it and
// a second window that is due when the first result leaves
constexpr unsigned kBurstChannel = kChannels - 1;
constexpr unsigned kBurstLag = 5;
constexpr unsigned kRefused = 6;
constexpr unsigned kBadLength = 1;
constexpr unsigned kRefusedSpacing = 4;
constexpr unsigned kSecondDelay = 29;
constexpr unsigned kLastSampleGap = 7;
constexpr unsigned kSecondLength = kWindowLength + kLastSampleGap - kSecondDelay;

as::Program lower_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
    << as::acquire(2, kWindowLength, 0, kWindowOffset + kLowLag) << as::halt();
  return p;
}

as::Program upper_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
    << as::halt();
  return p;
}

as::Program burst_program() {
  as::Program p;
  p << as::advance(kLead) << as::play(kWaveReadout, 0x4000)
    << as::acquire(0, kWindowLength, 0, kWindowOffset + kBurstLag);
  for (unsigned k = 1; k <= kRefused; ++k) {
    p << as::acquire(k, kBadLength, 0, kWindowOffset + kBurstLag + kRefusedSpacing * k);
  }
  p << as::acquire(kRefused + 1, kSecondLength, 0, kWindowOffset + kBurstLag + kSecondDelay) << as::halt();
  return p;
}

// A packet as the transmitter's rules place it
struct Planned {
  uint64_t start = 0;
  uint64_t header = 0;
  uint64_t trailer = 0;
  unsigned drops = 0;
  std::vector<unsigned> channels;
};

struct Plan {
  std::vector<Planned> packets;
  unsigned drops = 0;
  unsigned drops_in_pass_over = 0;
  unsigned upper_drops = 0;
};

// Runs the transmitter rules over the cycles in which results reach it:
// queues of two per channel, a packet in every free cycle with the oldest
// result of the lowest sixteen candidates, a drop for a result that finds
// its queue full and is not taken, and every drop up to the start cycle in
// that packet's header
Plan plan_packets(const std::map<uint64_t, std::vector<unsigned>>& arrivals) {
  Plan plan;
  std::vector<unsigned> fill(kChannels, 0);
  uint64_t free_from = 0;
  unsigned unsent = 0;
  uint64_t cycle = arrivals.begin()->first;
  uint64_t last_arrival = arrivals.rbegin()->first;
  for (;; ++cycle) {
    std::vector<bool> arrive(kChannels, false);
    auto found = arrivals.find(cycle);
    if (found != arrivals.end()) {
      for (unsigned channel : found->second) arrive[channel] = true;
    }
    bool queued = std::any_of(fill.begin(), fill.end(), [](unsigned f) { return f != 0; });
    if (cycle > last_arrival && !queued) break;

    std::vector<bool> take(kChannels, false);
    bool passed = false;
    if (cycle >= free_from) {
      Planned packet;
      for (unsigned channel = 0; channel < kChannels; ++channel) {
        if (fill[channel] == 0 && !arrive[channel]) continue;
        if (packet.channels.size() < kPacketMost) {
          packet.channels.push_back(channel);
          take[channel] = true;
        } else {
          passed = true;
        }
      }
      if (!packet.channels.empty()) {
        packet.start = cycle;
        packet.header = cycle + 1;
        packet.trailer = packet.header + (packet.channels.size() + 1) / 2 + 1;
        free_from = packet.trailer;
        plan.packets.push_back(packet);
      }
    }

    unsigned drops_now = 0;
    for (unsigned channel = 0; channel < kChannels; ++channel) {
      if (take[channel]) {
        fill[channel] = fill[channel] == 0 ? 0 : fill[channel] - 1 + (arrive[channel] ? 1 : 0);
      } else if (arrive[channel]) {
        if (fill[channel] < kQueueDepth) {
          ++fill[channel];
        } else {
          ++drops_now;
          plan.upper_drops += channel >= kPacketMost;
          plan.drops_in_pass_over += passed;
        }
      }
    }
    plan.drops += drops_now;
    unsent += drops_now;
    if (!plan.packets.empty() && plan.packets.back().start == cycle) {
      plan.packets.back().drops = std::min(unsent, kDropFieldMost);
      unsent = 0;
    }
  }
  return plan;
}

std::string channel_list(const std::vector<unsigned>& channels) {
  if (channels.empty()) return "none";
  return std::to_string(channels.front()) + " to " + std::to_string(channels.back()) + " (" +
         std::to_string(channels.size()) + ")";
}

}  // namespace

KRK_TWO_CHIP_TEST(link_pass_drop) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);
  if (kChannels <= kPacketMost) {
    tb.fail("%u channels fit in one packet, so no channel is passed over", kChannels);
    return;
  }
  tb.progress("%u channels, channel %u bursts %u cycles after the others", kChannels, kBurstChannel, kBurstLag);

  // Readouts on every channel, each exported
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    setup_readout(full, channel);
    full.qubits.set_state(channel, (full.rng()() >> 13) & 1);
  }
  align_both(full);
  enable_link(full, kChannelMask);
  full.model.take_errors();
  full.model.take_results();

  for (unsigned s = 0; s < kSequencers; ++s) {
    as::Program program = s == kBurstChannel ? burst_program() : s < kPacketMost ? lower_program() : upper_program();
    full.load_program(s, program.words());
    full.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  }
  size_t first_packet = full.link.sent().size();
  start_both(full, kSequencerMask, 0);
  wait_both_stopped(full, kSequencerMask, 0, 6000);
  settle(full, 300);

  // Arrivals at the transmitter, one cycle after the discriminator
  std::map<uint64_t, std::vector<unsigned>> arrivals;
  std::map<unsigned, unsigned> results_of;
  unsigned inexact = 0;
  for (const model::Result& result : full.model.take_results()) {
    inexact += result.cycle != result.cycle_last;
    arrivals[result.cycle + 1].push_back(result.channel);
    ++results_of[result.channel];
  }
  tb.check(inexact == 0, "%u results known to the model only to a range of cycles", inexact);
  tb.check(!arrivals.empty(), "the model expects no result");
  if (arrivals.empty()) return;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    unsigned expected = channel == kBurstChannel ? kRefused + 2 : channel < kPacketMost ? 2 : 1;
    tb.check(results_of[channel] == expected, "channel %u: the model expects %u results, the programs give %u",
             channel, results_of[channel], expected);
  }
  tb.progress("results reach the transmitter from cycle %llu to %llu",
              static_cast<unsigned long long>(arrivals.begin()->first),
              static_cast<unsigned long long>(arrivals.rbegin()->first));

  // The plan must pass a full channel over in the cycle that it drops
  Plan plan = plan_packets(arrivals);
  tb.progress("plan: %zu packets, %u drops, %u of them in a cycle that passes channels over, %u of upper channels",
              plan.packets.size(), plan.drops, plan.drops_in_pass_over, plan.upper_drops);
  tb.check(plan.drops_in_pass_over > 0, "the plan drops no result in a cycle that passes channels over");

  // Packets at the transmit port against the plan
  const std::vector<SentPacket>& sent = full.link.sent();
  size_t packets = sent.size() - first_packet;
  tb.check(packets == plan.packets.size(), "%zu packets, expected %zu", packets, plan.packets.size());
  unsigned header_drops = 0;
  for (size_t n = 0; n < std::min(packets, plan.packets.size()); ++n) {
    const SentPacket& packet = sent[first_packet + n];
    const Planned& planned = plan.packets[n];
    std::vector<unsigned> channels;
    for (uint32_t entry : packet.entries) channels.push_back(model::LinkEntry::decode(entry).channel);
    header_drops += packet.drops;
    tb.check(channels == planned.channels, "packet %zu holds channels %s, expected %s", n,
             channel_list(channels).c_str(), channel_list(planned.channels).c_str());
    tb.check(packet.header_cycle == planned.header && packet.trailer_cycle == planned.trailer,
             "packet %zu: header in cycle %llu and trailer in %llu, expected %llu and %llu", n,
             static_cast<unsigned long long>(packet.header_cycle), static_cast<unsigned long long>(packet.trailer_cycle),
             static_cast<unsigned long long>(planned.header), static_cast<unsigned long long>(planned.trailer));
    tb.check(packet.drops == planned.drops, "packet %zu carries %u drops, expected %u", n, packet.drops,
             planned.drops);
    tb.progress("packet %zu: channels %s, header in cycle %llu, %u drops", n, channel_list(channels).c_str(),
                static_cast<unsigned long long>(packet.header_cycle), packet.drops);
  }

  // Drop count, the LINK cause and the rest against the models
  uint32_t drop_count = full.read(link_reg(KRK_LK_TX_DROP_COUNT));
  tb.check(drop_count == plan.drops, "TX_DROP_COUNT %u, expected %u", drop_count, plan.drops);
  tb.check(header_drops == plan.drops, "headers carry %u drops, expected %u", header_drops, plan.drops);
  uint32_t irq = full.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  tb.check(irq & KRK_IRQ_LINK, "LINK cause not raised by the drops (IRQ_STATUS 0x%03x)", irq);
  check_transmitter(full, "pass-over drop");
  check_receiver(drive, "pass-over drop");
  check_errors(full, "full chip");
  check_errors(drive, "drive-only chip");
  tb.progress("%u drops counted and carried in %zu headers", drop_count, packets);
}

}  // namespace krk::tests
