// Record traffic for the ring tests

#include "ring_traffic.h"

#include "ring.h"
#include "tests/common.h"

namespace krk {

namespace as = assembler;

void setup_record_channels(Harness& tb, uint32_t mask, unsigned weights) {
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    if (!((mask >> channel) & 1)) continue;
    tests::setup_readout(tb, channel, 120.0, weights);
    QubitConfig qubit = tb.qubits.config(channel);
    qubit.readout_length = 5000;
    tb.qubits.configure(channel, qubit);
    tb.qubits.set_state(channel, channel % 3);
  }
}

as::Program window_program(Harness& tb, const WindowPlan& plan) {
  as::Program program;
  program << as::li(1, plan.repeats) << as::advance(100) << as::play(tests::kWaveReadout, 0x4000)
          << as::advance(tests::kWindowOffset);
  program.label("pairs");
  for (unsigned pair = 0; pair < plan.pairs; ++pair) {
    unsigned serial = (2 * pair) & 15;
    program << as::acquire(serial, plan.length, 0, 0) << as::acquire(serial + 1, plan.length, 0, plan.length / 2);
    if (pair == 0 && plan.refused_window) program << as::acquire(15, plan.length, 0, plan.length / 4);
    if (pair == 1) {
      for (unsigned k = 0; k < plan.refused_burst; ++k) program << as::acquire(15, plan.length, 0, plan.length / 6 + 4 * k);
    }
    unsigned step = plan.step + (plan.jitter ? static_cast<unsigned>(tb.rng()() % (plan.jitter + 1)) : 0);
    program << as::advance(step);
  }
  program.emit(as::dbnz(1, 0), "pairs");
  program << as::halt();
  return program;
}

uint64_t start_windows(Harness& tb, uint32_t mask, const WindowPlan& plan) {
  for (unsigned s = 0; s < kSequencers; ++s) {
    if ((mask >> s) & 1) tb.load_program(s, window_program(tb, plan).words());
  }
  if (!tb.aligned()) tests::align(tb);
  return tests::start(tb, mask, 200);
}

LinkPeer::LinkPeer(Harness& tb, RingReader& ring) : tb_(tb), ring_(ring) {
  tb.write(KRK_WIN_LINK + KRK_LK_RX_CTRL, KRK_LK_RX_CTRL_ENABLE);
  tb.link_source = [this](LinkSignals& link, uint64_t cycle) { drive(link, cycle); };
}

LinkPeer::~LinkPeer() { tb_.link_source = nullptr; }

void LinkPeer::send(uint32_t mask, unsigned packets) {
  mask_ = mask;
  packets_ = packets;
}

void LinkPeer::build() {
  // Pick up to 16 channels of the mask, going on after the last one sent
  uint32_t picked = 0;
  unsigned count = 0;
  unsigned first = next_channel_;
  for (unsigned step = 0; step < kChannels && count < model::kLinkMaxResults; ++step) {
    unsigned channel = (first + step) % kChannels;
    if (!((mask_ >> channel) & 1)) continue;
    picked |= 1u << channel;
    ++count;
    next_channel_ = (channel + 1) % kChannels;
  }

  // Entries with random serials, states and flags, opened a while ago
  std::vector<model::LinkEntry> entries;
  in_flight_.clear();
  uint64_t now = tb_.ts();
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    if (!((picked >> channel) & 1)) continue;
    model::Result result;
    result.channel = channel;
    result.serial = static_cast<unsigned>(tb_.rng()() & 15);
    result.state = static_cast<unsigned>(tb_.rng()() % 3);
    uint32_t entry_flags = (tb_.rng()() % 4 == 0) ? static_cast<uint32_t>(tb_.rng()() & 0x3f) : 0;
    result.flags = (entry_flags & 0x1f) | ((entry_flags & 0x20) ? FLAG_CLIP : 0) | FLAG_REMOTE;
    result.open_time = now - 200 - tb_.rng()() % 800;
    result.iq_checked = false;
    in_flight_.push_back(result);
    model::LinkEntry entry;
    entry.channel = channel;
    entry.serial = result.serial;
    entry.state = result.state;
    entry.flags = entry_flags;
    entry.open_low = static_cast<unsigned>(result.open_time & model::kLinkTimeMask);
    entries.push_back(entry);
  }

  // Header, result words and trailer
  std::vector<uint64_t> words = model::link_packet(sequence_++, entries);
  for (size_t n = 0; n < words.size(); ++n) words_.push_back(Word{words[n], n == 0, n + 1 == words.size()});
  --packets_;
}

void LinkPeer::drive(LinkSignals& link, uint64_t cycle) {
  if (words_.empty() && packets_ > 0 && mask_ != 0 && tb_.aligned() && cycle >= next_header_) build();
  if (words_.empty()) return;
  Word word = words_.front();
  words_.pop_front();
  link.rx_valid = true;
  link.rx_sop = word.sop;
  link.rx_data = word.data;
  if (!word.trailer) return;

  // The receiver releases the packet five cycles after its trailer
  ++sent_;
  next_header_ = cycle + 1 + gap_;
  for (model::Result result : in_flight_) {
    if (!((recorded_ >> result.channel) & 1)) continue;
    result.cycle = cycle + 5;
    result.cycle_last = cycle + 5;
    result.epoch = tb_.model.epoch();
    ring_.expect_remote(result);
  }
}

void run_until_stopped(Harness& tb, RingReader& ring, uint32_t mask, uint64_t max_cycles) {
  uint64_t limit = tb.cycle() + max_cycles;
  auto running = [&] {
    for (unsigned s = 0; s < kSequencers; ++s) {
      if (!((mask >> s) & 1)) continue;
      model::SequencerView view = tb.model.sequencer(s);
      bool active = view.state == KRK_SEQ_RUNNING || view.state == KRK_SEQ_WAITING || view.state == KRK_SEQ_BARRIER;
      if (active || view.aq_occupancy > 0) return true;
    }
    return false;
  };
  while (running()) {
    if (tb.cycle() >= limit) {
      tb.fail("sequencers 0x%04x still running after %llu cycles", mask, static_cast<unsigned long long>(max_cycles));
      return;
    }
    ring.run(256);
  }
}

}  // namespace krk
