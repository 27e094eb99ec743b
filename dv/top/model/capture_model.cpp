// Reference model: capture buffer

#include <algorithm>

#include "impl.h"
#include "krk_regs.h"

namespace krk::model {

namespace {

constexpr size_t kRecordCycles = 3 * KRK_CAP_ENTRIES;

void set_field(std::array<uint32_t, 3>& words, unsigned lsb, unsigned width, uint32_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned position = lsb + bit;
    if ((value >> bit) & 1) words[position / 32] |= 1u << (position % 32);
  }
}

int64_t shift_right(int64_t value, unsigned shift) { return value >> shift; }

int64_t to_entry(int64_t value) { return shift_right(value + (int64_t{1} << (kMixerFraction - 1)), kMixerFraction); }

// Ingress state that a mixer entry reads, from before the cycle's update
struct IngressState {
  int64_t dc = 0;
  uint32_t frozen_run = 0;
  std::array<int16_t, 6> last_code{};
  std::array<uint32_t, 6> run_length{};
};

// What the entries of one port cycle are made from, for every source
struct CaptureSources {
  uint64_t cycle = 0;
  std::array<AdcCycle, kFeedlines> adc{};
  std::array<IngressState, kFeedlines> ingress{};
  std::array<Nco, kChannels> nco{};
  uint64_t last_load_cycle = 0;
  bool timebase_known = false;
};

// Port cycles kept for a start write that also changes the source
constexpr size_t kRecentCycles = 16;

CaptureEntry make_entry(unsigned select, const CaptureSources& sources) {
  CaptureEntry entry;

  // Raw feedline, from bit 8 alone with two feedlines and from bits 9:8 with
  // three, where a select of 3 gives entries of zero
  unsigned raw_select = select & (kFeedlines > 2 ? 3u : 1u);
  const AdcCycle& raw = sources.adc[raw_select < kFeedlines ? raw_select : 0];
  if (raw.valid && raw_select < kFeedlines) {
    for (unsigned lane = 0; lane < 6; ++lane) {
      set_field(entry.raw, 12 * lane, 12, static_cast<uint16_t>(raw.sample[lane]) & 0xfff);
      set_field(entry.raw, 72 + lane, 1, (raw.overrange >> lane) & 1);
    }
  }

  // Mixer output. A channel that the size lacks gives entries with the valid
  // bit clear.
  bool present = select < kChannels;
  const Nco& n = sources.nco[present ? select : 0];
  unsigned feedline = n.feedline % kFeedlines;
  const AdcCycle& adc = sources.adc[feedline];
  const IngressState& g = sources.ingress[feedline];
  entry.valid = present && adc.valid;
  entry.mixer_known = !present || (n.known && sources.timebase_known);
  if (entry.valid) {
    int64_t correction = shift_right(g.dc + (int64_t{1} << 15), 16);
    uint32_t base = n.phase_latched +
                    static_cast<uint32_t>(6ull * n.frequency_latched * (sources.cycle - sources.last_load_cycle));
    std::array<int64_t, kLanes> y{};
    for (unsigned lane = 0; lane < kLanes; ++lane) {
      int16_t x = adc.sample[lane];
      bool same = g.run_length[lane] > 0 && x == g.last_code[lane];
      uint32_t run = same ? std::min<uint32_t>(g.run_length[lane] + 1, 65535) : 1;
      bool frozen = g.frozen_run != 0 && run >= g.frozen_run;
      entry.taint |= ((adc.overrange >> lane) & 1) || x == -2048 || x == 2047 || frozen;
      y[lane] = x - correction;
    }

    // Round each value that the table allows to the integrator's scale
    MixerOutput mixed = mix(y, base, n.frequency_latched);
    entry.i_low = to_entry(mixed.i_low);
    entry.i_high = to_entry(mixed.i_high);
    entry.q_low = to_entry(mixed.q_low);
    entry.q_high = to_entry(mixed.q_high);
  }
  return entry;
}

}  // namespace

struct Capture {
  unsigned select = 0;
  unsigned trigger = 0;
  bool soft_reset = false;
  bool armed = false;
  bool waiting = false;
  bool busy = false;
  bool done = false;
  bool start_exact = false;
  uint64_t start_cycle = 0;
  uint64_t start_ts = 0;
  std::deque<std::pair<uint64_t, CaptureEntry>> record;
  std::deque<CaptureSources> recent;
};

void Chip::Impl::reset_capture() {
  if (!capture) capture = std::make_shared<Capture>();
  *capture = Capture{};
}

void Chip::Impl::capture_write(uint32_t offset, uint32_t data) {
  Capture& k = *capture;
  if (offset != KRK_CAP_CTRL) return;
  k.select = (data >> KRK_CAP_CTRL_SELECT_LSB) & kFormatIndexMask;
  k.trigger = (data >> KRK_CAP_CTRL_TRIGGER_LSB) & kFormatIndexMask;
  k.soft_reset = data & KRK_CAP_CTRL_SOFT_RESET;

  // Software reset wins over a start or an arm in the same write
  if (k.soft_reset) {
    k.armed = k.waiting = k.busy = k.done = false;
    return;
  }

  // A register start happens at once, in a cycle the ports do not show.
  // Entry 0 holds the source that the start write selects, and its port
  // cycle can come before the write is in force here, so the entries of the
  // last few port cycles are made again from the new source.
  if (data & KRK_CAP_CTRL_START) {
    for (const CaptureSources& sources : k.recent) {
      for (auto slot = k.record.rbegin(); slot != k.record.rend() && slot->first >= sources.cycle; ++slot) {
        if (slot->first == sources.cycle) slot->second = make_entry(k.select, sources);
      }
    }
    k.busy = true;
    k.armed = k.waiting = k.done = false;
    k.start_exact = false;
    k.start_cycle = cycle;
    k.start_ts = now_ts();
  }
  if (data & KRK_CAP_CTRL_ON_WINDOW) {
    // The model places an acquire take only to a few cycles, so an arm right
    // after one may or may not see it
    for (const Window& window : channels[k.trigger < kChannels ? k.trigger : 0].held) {
      if (k.trigger >= kChannels) break;
      if (window.acquire.taken_cycle + kTakeSlack + 1 >= cycle) {
        fail("capture armed next to an acquire take on channel " + std::to_string(k.trigger) +
             ", so whether it starts the capture is not fixed");
      }
    }
    k.armed = true;
    k.waiting = k.busy = k.done = false;
  }
}

void Chip::Impl::capture_sample(const PortInputs& inputs) {
  Capture& k = *capture;

  // Sources of this port cycle, with the ingress state before its update
  CaptureSources sources;
  sources.cycle = cycle;
  sources.adc = inputs.adc;
  for (unsigned f = 0; f < kFeedlines; ++f) {
    const Ingress& g = ingress[f];
    sources.ingress[f] = IngressState{g.dc, g.frozen_run, g.last_code, g.run_length};
  }
  sources.nco = nco;
  sources.last_load_cycle = timebase.last_load_cycle;
  sources.timebase_known = timebase.known;
  CaptureEntry entry = make_entry(k.select, sources);
  k.recent.push_back(sources);
  if (k.recent.size() > kRecentCycles) k.recent.pop_front();

  k.record.emplace_back(cycle, entry);
  if (k.record.size() > kRecordCycles) k.record.pop_front();

  // Capture progress by port cycle
  if (k.waiting && cycle >= k.start_cycle) {
    k.waiting = false;
    k.busy = true;
  }
  if (k.busy && cycle >= k.start_cycle + KRK_CAP_ENTRIES - 1) {
    k.busy = false;
    k.done = true;
  }
}

size_t Chip::Impl::capture_trigger_held() const {
  if (!full || capture->trigger >= kChannels) return 0;
  return channels[capture->trigger].held.size();
}

void Chip::Impl::capture_acquires(size_t held_before) {
  Capture& k = *capture;
  // An arm on a channel that the size lacks never starts
  if (!full || !k.armed || k.soft_reset || k.trigger >= kChannels) return;
  const Channel& c = channels[k.trigger];
  if (c.held.size() <= held_before) return;

  // The newest acquire sets the start point, refused or not
  uint32_t deadline = c.held.back().acquire.deadline;
  int64_t ahead = serial_difference(deadline, now32());
  k.armed = false;
  k.waiting = true;
  if (ahead >= 0) {
    k.start_exact = true;
    k.start_cycle = cycle + static_cast<uint64_t>(ahead);
    k.start_ts = now_ts() + static_cast<uint64_t>(ahead);
  } else {
    k.start_exact = false;
    k.start_cycle = cycle;
    k.start_ts = now_ts();
  }
  note("capture start point " + std::to_string(deadline) + (k.start_exact ? "" : ", passed"));
}

CaptureView Chip::capture() const {
  const Capture& k = *impl_->capture;
  CaptureView view;
  view.armed = k.armed;
  view.waiting = k.waiting;
  view.busy = k.busy;
  view.done = k.done;
  view.start_exact = k.start_exact;
  view.start_cycle = k.start_cycle;
  view.start_ts = k.start_ts;
  return view;
}

std::optional<CaptureEntry> Chip::capture_entry(uint64_t cycle) const {
  const auto& record = impl_->capture->record;
  if (record.empty() || cycle < record.front().first || cycle > record.back().first) return std::nullopt;
  const auto& found = record[cycle - record.front().first];
  if (found.first != cycle) return std::nullopt;
  return found.second;
}

}  // namespace krk::model
