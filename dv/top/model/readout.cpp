// Reference model: ingress, mixer, integrator and discriminator

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <numeric>
#include <optional>
#include <utility>

#include "../records.h"
#include "impl.h"

namespace krk::model {

namespace {

constexpr long double kTwoPi = 6.283185307179586476925286766559L;
// Widen each table limit by 1e-9 LSB, so that the rounding of
// the long double cosine never drops an allowed value
constexpr long double kTableSlack = 1e-9L;
// Slack for the rounding of the long double sums, in accumulator units
constexpr long double kAccumulatorSlack = 0.05L;
constexpr long double kProductUnit = 1.0L / 131072.0L;
// A paced result waits for the record path's credit and the ten-cycle gap
// unless a window of its channel is due within seven cycles. The model does
// not follow the credits, so such a result may leave this much later than
// the results ahead of it allow. Window results keep their latency.
constexpr uint64_t kPacedDelay = 48;
constexpr uint64_t kPaceGap = 10;
constexpr uint64_t kWindowDueCycles = 7;
// A result is discriminated this many cycles before it enters the
// discriminator, when the model has heard of every COMMIT that can apply to it
constexpr uint64_t kCommitKnown = 2;
constexpr int64_t kIq24Max = (1 << 23) - 1;
constexpr int64_t kIq24Min = -(1 << 23);

int64_t arithmetic_shift(int64_t value, unsigned shift) { return shift >= 63 ? (value < 0 ? -1 : 0) : value >> shift; }

}  // namespace

long double nco_cos(uint32_t phase) { return kNcoScale * std::cos(kTwoPi * phase / 4294967296.0L); }
long double nco_sin(uint32_t phase) { return kNcoScale * std::sin(kTwoPi * phase / 4294967296.0L); }

TableValue table_value(uint32_t phase) {
  TableValue value;
  value.cos = nco_cos(phase);
  value.sin = nco_sin(phase);
  value.cos_low = static_cast<int64_t>(std::ceil(value.cos - kNcoTableError - kTableSlack));
  value.cos_high = static_cast<int64_t>(std::floor(value.cos + kNcoTableError + kTableSlack));
  value.sin_low = static_cast<int64_t>(std::ceil(value.sin - kNcoTableError - kTableSlack));
  value.sin_high = static_cast<int64_t>(std::floor(value.sin + kNcoTableError + kTableSlack));
  return value;
}

namespace {

int64_t round_mixer(int64_t sum) { return arithmetic_shift(sum + (int64_t{1} << (kMixerShift - 1)), kMixerShift); }

int64_t drop_fraction(int64_t product) { return arithmetic_shift(product, kMixerFraction); }

// Range of the integrator's product of a weight with i or q from low to high
std::pair<int64_t, int64_t> product_range(int64_t low, int64_t high, int64_t weight) {
  int64_t a = drop_fraction(low * weight);
  int64_t b = drop_fraction(high * weight);
  return {std::min(a, b), std::max(a, b)};
}

// Most that dropping the fraction of a product with this weight can lose,
// in units of 2^-17. The product is a multiple of gcd(weight, 128).
int64_t fraction_loss(int64_t weight) {
  int64_t step = std::gcd(weight < 0 ? -weight : weight, int64_t{1} << kMixerFraction);
  return ((int64_t{1} << kMixerFraction) - step) << kMixerShift;
}

// Adds the range of factor times a mixer rounding error, 1024 i - SI, which
// lies from -511 to 512
void add_rounding(int64_t factor, int64_t& low, int64_t& high) {
  int64_t half = int64_t{1} << (kMixerShift - 1);
  int64_t a = (1 - half) * factor;
  int64_t b = half * factor;
  low += std::min(a, b);
  high += std::max(a, b);
}

struct Range {
  long double low = 0;
  long double high = 0;
  void add(long double error_low, long double error_high, long double factor) {
    low += std::min(error_low * factor, error_high * factor);
    high += std::max(error_low * factor, error_high * factor);
  }
};

// Table error of every phase that the terms meet, times their weighted
// lanes, in units of 2^-17. The table has one value per phase however many
// lanes meet it, so the terms are summed per phase before the error applies.
void add_table_error(std::vector<LaneTerm>& terms, bool cosine, Range& acc_i, Range& acc_q) {
  std::sort(terms.begin(), terms.end(), [](const LaneTerm& a, const LaneTerm& b) { return a.phase < b.phase; });
  for (size_t n = 0; n < terms.size();) {
    int64_t by_wi = 0;
    int64_t by_wq = 0;
    uint32_t phase = terms[n].phase;
    for (; n < terms.size() && terms[n].phase == phase; ++n) {
      by_wi += terms[n].by_wi;
      by_wq += terms[n].by_wq;
    }
    TableValue t = table_value(phase);
    if (cosine) {
      acc_i.add(t.cos_low - t.cos, t.cos_high - t.cos, by_wi);
      acc_q.add(t.cos_low - t.cos, t.cos_high - t.cos, by_wq);
    } else {
      acc_i.add(t.sin_low - t.sin, t.sin_high - t.sin, by_wq);
      acc_q.add(t.sin_low - t.sin, t.sin_high - t.sin, -by_wi);
    }
  }
}

// Reported point with its projections, state and erasure
struct Discriminated {
  int32_t i = 0;
  int32_t q = 0;
  bool clip = false;
  int64_t u = 0;
  int64_t v = 0;
  unsigned state = 0;
  bool erasure = false;
};

Discriminated place(int64_t i, int64_t q, bool clip, const DiscParams& params) {
  Discriminated out;
  out.i = static_cast<int32_t>(i);
  out.q = static_cast<int32_t>(q);
  out.clip = clip;
  out.u = arithmetic_shift(int64_t{params.m00} * out.i + int64_t{params.m01} * out.q, 14);
  out.v = arithmetic_shift(int64_t{params.m10} * out.i + int64_t{params.m11} * out.q, 14);
  out.state = out.u < params.t0 ? 0 : (out.v < params.t1 ? 1 : 2);
  int64_t du = out.u - params.t0;
  int64_t dv = out.v - params.t1;
  out.erasure = (du < 0 ? -du : du) < params.margin || (out.state != 0 && (dv < 0 ? -dv : dv) < params.margin);
  return out;
}

// Reported I or Q of an accumulator before saturation
int64_t scaled_value(int64_t acc, unsigned shift) {
  return shift == 0 ? acc : arithmetic_shift(acc + (int64_t{1} << (shift - 1)), shift);
}

constexpr int64_t saturate(int64_t value) { return std::clamp(value, kIq24Min, kIq24Max); }

// Reported values of an accumulator range, and whether they clip
struct ReportedRange {
  int64_t low = 0;
  int64_t high = 0;
  bool clip_sure = false;
  bool clip_maybe = false;
};

ReportedRange report_range(int64_t low, int64_t high, unsigned shift) {
  int64_t first = scaled_value(low, shift);
  int64_t last = scaled_value(high, shift);
  ReportedRange range;
  range.low = saturate(first);
  range.high = saturate(last);
  range.clip_sure = last < kIq24Min || first > kIq24Max;
  range.clip_maybe = first < kIq24Min || last > kIq24Max;
  return range;
}

}  // namespace

// Lanes that share a phase share a table value, so at a frequency word of
// zero the table error moves SI by at most 1.07 times the magnitude of the
// sum of the six samples
MixerOutput mix(const std::array<int64_t, kLanes>& y, uint32_t phase, uint32_t step) {
  std::array<uint32_t, kLanes> phases{};
  std::array<int64_t, kLanes> shared{};
  unsigned distinct = 0;
  for (unsigned k = 0; k < kLanes; ++k) {
    uint32_t lane_phase = phase + k * step;
    unsigned slot = 0;
    while (slot < distinct && phases[slot] != lane_phase) ++slot;
    if (slot == distinct) phases[distinct++] = lane_phase;
    shared[slot] += y[k];
  }

  // Sum the ideal products and the range of the chip's integer sums
  MixerOutput out;
  int64_t si_low = 0;
  int64_t si_high = 0;
  int64_t sq_low = 0;
  int64_t sq_high = 0;
  for (unsigned slot = 0; slot < distinct; ++slot) {
    int64_t sample = shared[slot];
    if (sample == 0) continue;
    TableValue t = table_value(phases[slot]);
    out.si += sample * t.cos;
    out.sq -= sample * t.sin;
    si_low += std::min(sample * t.cos_low, sample * t.cos_high);
    si_high += std::max(sample * t.cos_low, sample * t.cos_high);
    sq_low += std::min(-sample * t.sin_low, -sample * t.sin_high);
    sq_high += std::max(-sample * t.sin_low, -sample * t.sin_high);
  }
  out.i_low = round_mixer(si_low);
  out.i_high = round_mixer(si_high);
  out.q_low = round_mixer(sq_low);
  out.q_high = round_mixer(sq_high);
  return out;
}

// An acquire stays in the order store through the cycle in which its result
// leaves, so the store takes the next acquire from the cycle after
bool Chip::Impl::acquire_store_full(unsigned channel) const {
  size_t held = 0;
  for (const Window& window : channels[channel].held) {
    if (!window.left || cycle <= window.leave_first) ++held;
  }
  return held >= kAcqOrderDepth;
}

// Idle context A, idle context B, then a booking behind the newest window of
// A or B. A context stays busy until its result leaves; near that cycle the
// model tries both ways. An acquire taken from the port once the order store
// has room follows the result that made the room, so a window whose result
// the store no longer counts has left. A retired window keeps its context in
// the cycle it is retired. With late_ended set, a window that took its last
// sample within the sample delay and the take slack still holds the run slot.
int Chip::Impl::choose_context(const Channel& c, const AcquireEvent& acquire, bool count_leaving,
                               bool late_ended) const {
  bool length_ok =
      acquire.length >= kWindowMin && acquire.length <= kWindowMax && acquire.base + acquire.length <= kWeightDepth;
  if (!length_ok) return -1;
  std::array<std::vector<size_t>, 2> windows;
  for (size_t n = 0; n < c.held.size(); ++n) {
    const Window& window = c.held[n];
    if (window.refused && !(window.retired && window.retire_cycle == cycle)) continue;
    if (window.left) {
      bool busy = cycle + kTakeSlack < window.leave_first;
      bool maybe = cycle <= window.leave_last + kTakeSlack;
      if (acquire.take_loose && cycle > window.leave_first) continue;
      if (!busy && !(maybe && count_leaving)) continue;
    }
    windows[window.context].push_back(n);
  }
  if (windows[0].empty()) return 0;
  if (windows[1].empty()) return 1;

  // A window ends at its opening time plus N, or at D plus N before it opens
  auto end_of = [](const Window& window) {
    uint32_t first = window.opened ? static_cast<uint32_t>(window.open_ts) : window.acquire.deadline;
    return first + window.acquire.length;
  };
  // The booking slot is free while at most one window of the context has not
  // taken its last sample, since a finished window waits for its result in
  // the accumulators
  auto booking_free = [&](const std::vector<size_t>& own) {
    size_t running = 0;
    for (size_t n : own) {
      const Window& window = c.held[n];
      bool ending = late_ended && window.done && window.last_cycle + kSampleDelay + kTakeSlack >= cycle;
      if (!window.done || ending) ++running;
    }
    return running <= 1;
  };
  for (int context = 0; context < 2; ++context) {
    const std::vector<size_t>& own = windows[context];
    const std::vector<size_t>& other = windows[1 - context];
    if (!booking_free(own)) continue;
    const Window& newest = c.held[own.back()];
    if (serial_difference(end_of(newest), acquire.deadline) > 0) continue;
    bool older_clear = true;
    for (size_t n : other) {
      const Window& window = c.held[n];
      if (n > own.back()) continue;
      if (!window.opened || serial_difference(end_of(window), acquire.deadline - 3) > 0) older_clear = false;
    }
    if (older_clear) return context;
  }
  return -1;
}

void Chip::Impl::take_acquire(unsigned channel, const AcquireEvent& acquire) {
  Channel& c = channels[channel];
  Window window;
  window.acquire = acquire;
  window.acquire.taken_cycle = cycle;
  window.epoch = timebase.epoch;

  // Loads counted from the take cycle on; a load within the take slack may
  // fall on either side of the integrator's own take
  const Timebase& t = timebase;
  window.acquire.loads_before = t.load_total - (t.loaded_this_cycle ? 1 : 0);
  bool load_near = t.load_total > 0 && t.last_load_cycle + 1 >= cycle;
  if (!t.pending.empty() && t.pending.front().cycle <= cycle + kTakeSlack) load_near = true;
  window.acquire.loads_uncertain = load_near;

  int chosen = choose_context(c, acquire, false, false);
  int chosen_leaving = choose_context(c, acquire, true, false);
  if (chosen != chosen_leaving) {
    fail("channel " + std::to_string(channel) + ": acquire serial " + std::to_string(acquire.serial) +
         " is taken while a result leaves, so its context is not fixed");
  }
  if (chosen != choose_context(c, acquire, false, true)) {
    fail("channel " + std::to_string(channel) + ": acquire serial " + std::to_string(acquire.serial) +
         " is taken while a window of its context ends, so its context is not fixed");
  }

  if (chosen < 0) {
    window.refused = true;
    window.done = true;
    window.flags = FLAG_ERASURE | FLAG_REFUSED;
    window.ready_cycle = cycle + 1;
    window.ready_cycle_last = cycle + 12;
    c.refused_count = saturating_increment(c.refused_count);
    raise_error(SOURCE_INTEGRATOR + channel, CAUSE_REFUSED,
                (uint64_t{acquire.serial} << 32) | acquire.deadline);
    note("channel " + std::to_string(channel) + " refused acquire serial " + std::to_string(acquire.serial));
  } else {
    window.context = chosen;

    if (acquire.late) window.flags |= FLAG_LATE;
    if (timebase.loaded_this_cycle) window.flags_uncertain |= FLAG_SYNC;
    c.held.push_back(window);

    // A window opens only on a sample that was at the port in the cycle its
    // acquire was taken or later. The readout step has already mixed the
    // sample of this cycle, so integrate it here. When the take is known
    // only to a range, so are the opening sample and the sums.
    Window& placed = c.held.back();
    if (c.word_retire_cycle[chosen] == cycle) need_first_word(placed, cycle);
    if (c.last_sample && c.last_sample->first == cycle) {
      integrate(c, placed, cycle, c.last_sample->second);
      if (placed.opened && (acquire.take_loose || acquire.taken_last > cycle)) {
        placed.open_uncertain = true;
        placed.iq_known = false;
        if (!acquire.take_loose) placed.open_spread = timebase.at(acquire.taken_last) - placed.open_ts;
      }
    }
    return;
  }
  c.held.push_back(window);
}

// A deadline lies far ahead of a load when it is more than ACQ_LEAD cycles
// after the new timestamp. Exactly 2^31 cycles counts as far ahead, because
// such a deadline never reads as reached.
static bool far_ahead(uint32_t deadline, uint32_t loaded) {
  int32_t ahead = serial_difference(deadline, loaded);
  return ahead > static_cast<int32_t>(kAcqLead) || ahead == INT32_MIN;
}

// The word of a window that takes the place of a retired run window is read
// in the next first-word slot of its context after the retiring cycle and is
// held from the second cycle after the read
void Chip::Impl::need_first_word(Window& window, uint64_t retire_cycle) {
  if (window.context < 0) return;
  unsigned slot = 2 + static_cast<unsigned>(window.context);
  if (word_origin) {
    uint64_t read = retire_cycle + 1;
    while (((read - *word_origin) & 3) != slot) ++read;
    window.word_from = read + 2;
    window.word_from_last = read + 2;
  } else {
    window.word_from = retire_cycle + 3;
    window.word_from_last = retire_cycle + 6;
  }
  note("channel " + std::to_string(window.acquire.channel) + " acquire serial " +
       std::to_string(window.acquire.serial) + " reads its first weight word again, held from cycle " +
       std::to_string(*window.word_from) + (word_origin ? "" : " at the earliest"));
}

// In the cycle after a load, acquires whose window has not opened and whose
// deadline lies far ahead of the new timestamp are retired
void Chip::Impl::retire_held(unsigned channel) {
  Channel& c = channels[channel];
  uint32_t loaded = static_cast<uint32_t>(timebase.at(timebase.last_load_cycle));
  uint64_t first_seen = cycle - kSampleDelay;

  // The integrator sees a sample six cycles after the port. A window that
  // the model opened on a sample that reaches the integrator in this cycle
  // or later had not opened there, so undo the opening and replay it.
  std::vector<std::pair<size_t, uint64_t>> replay;
  for (size_t n = 0; n < c.held.size(); ++n) {
    Window& window = c.held[n];
    if (window.refused || window.done || !window.opened || window.open_cycle < first_seen) continue;
    if (window.open_uncertain || !window.before_open) {
      fail("channel " + std::to_string(channel) + " acquire serial " + std::to_string(window.acquire.serial) +
           " opens next to a load on a sample the model does not fix, so whether it is retired is not fixed");
      continue;
    }
    uint64_t opened_on = window.open_cycle;
    Window saved = *window.before_open;
    window = saved;
    replay.emplace_back(n, opened_on);
  }

  // The run window of each context is its oldest that has samples to take
  std::array<std::optional<size_t>, 2> run;
  for (size_t n = 0; n < c.held.size(); ++n) {
    const Window& window = c.held[n];
    if (window.refused || window.done || window.context < 0) continue;
    if (!run[window.context]) run[window.context] = n;
  }

  std::array<bool, 2> retired_in{};
  for (size_t n = 0; n < c.held.size(); ++n) {
    Window& window = c.held[n];
    if (window.refused || window.done) continue;
    const AcquireEvent& acquire = window.acquire;
    std::string name = "channel " + std::to_string(channel) + " acquire serial " + std::to_string(acquire.serial);

    if (!far_ahead(acquire.deadline, loaded)) continue;
    int32_t ahead = serial_difference(acquire.deadline, loaded);

    // A window whose opening sample the model places only to a range may
    // have opened after the load
    if (window.opened) {
      if (window.open_uncertain && window.open_cycle + kSampleDelay + kTakeSlack >= cycle) {
        fail(name + " opens next to a load, so whether it is retired is not fixed");
      }
      continue;
    }
    if (ahead == static_cast<int32_t>(kAcqLead) + 1) {
      fail(name + " lies ACQ_LEAD + 1 cycles after the load, so whether it is retired is not fixed");
    }
    if (window.context >= 0) retired_in[window.context] = true;
    if (window.context >= 0 && run[window.context] == n) {
      // Mark the window behind a retired run window, which has no first word
      for (size_t m = n + 1; m < c.held.size(); ++m) {
        if (c.held[m].context != window.context || c.held[m].refused) continue;
        if (!far_ahead(c.held[m].acquire.deadline, loaded)) need_first_word(c.held[m], cycle);
        break;
      }
    }

    window.retired = true;
    window.retire_cycle = cycle;
    window.refused = true;
    window.done = true;
    c.refused_count = saturating_increment(c.refused_count);
    window.flags = FLAG_ERASURE | FLAG_REFUSED | FLAG_SYNC;
    if (acquire.late) window.flags_uncertain |= FLAG_LATE;
    window.ready_cycle = cycle;
    window.ready_cycle_last = cycle + 12;
    raise_error(SOURCE_INTEGRATOR + channel, CAUSE_RETIRED, (uint64_t{acquire.serial} << 32) | acquire.deadline);
    note(name + " is retired by the load");
  }

  // A run window retired with nothing behind it leaves the word to an
  // acquire taken in this cycle
  for (int context = 0; context < 2; ++context) {
    if (!run[context] || !c.held[*run[context]].retired) continue;
    bool behind = false;
    for (size_t m = *run[context] + 1; m < c.held.size(); ++m) {
      behind |= c.held[m].context == context && !c.held[m].refused;
    }
    if (!behind) c.word_retire_cycle[context] = cycle;
  }

  // A word read due in this cycle moves to the next slot of its context
  // when a window of that context is retired here
  for (Window& window : c.held) {
    if (!window.word_from || window.context < 0 || !retired_in[window.context] || window.opened) continue;
    if (*window.word_from == cycle + 2 && window.word_from_last == cycle + 2) {
      window.word_from = cycle + 6;
      window.word_from_last = cycle + 6;
    } else if (*window.word_from <= cycle + 2 && window.word_from_last >= cycle + 2) {
      window.word_from_last += 4;
    }
  }

  // Replay the samples that reach the integrator from this cycle on for the
  // undone windows and for those that now wait for their word
  for (size_t n = 0; n < c.held.size(); ++n) {
    const Window& window = c.held[n];
    if (window.word_from && !window.opened && !window.refused &&
        std::none_of(replay.begin(), replay.end(), [n](const auto& entry) { return entry.first == n; })) {
      replay.emplace_back(n, first_seen);
    }
  }
  std::sort(replay.begin(), replay.end());
  for (const auto& [sample_cycle, sample] : c.recent_samples) {
    if (sample_cycle >= cycle) break;
    for (const auto& [n, from] : replay) {
      if (sample_cycle >= from) advance_window(c, c.held[n], sample_cycle, sample);
    }
  }

  // An acquire held at its queue's port by a full order store is retired
  // like the held ones, behind them in the window order
  if (!full) return;
  Sequencer& s = sequencers[channel];
  Queue& aq = s.acquire;
  auto waiting = port_waiting(aq);
  if (waiting == aq.entries.end() || !acquire_store_full(channel)) return;
  Event head = *waiting;
  std::string name = "channel " + std::to_string(channel) + " acquire serial " + std::to_string(head.serial);
  if (!far_ahead(head.deadline, loaded)) return;
  int32_t ahead = serial_difference(head.deadline, loaded);
  if (ahead == static_cast<int32_t>(kAcqLead) + 1) {
    fail(name + " at the queue's port lies ACQ_LEAD + 1 cycles after the load, so whether it is retired is not "
         "fixed");
  }
  Window window;
  window.acquire.channel = channel;
  window.acquire.serial = head.serial;
  window.acquire.length = head.length;
  window.acquire.base = head.base;
  window.acquire.id = head.id;
  window.acquire.deadline = head.deadline;
  window.acquire.late = true;
  window.acquire.taken_cycle = cycle;
  window.acquire.loads_before = timebase.load_total;
  window.acquire.loads_uncertain = true;
  window.epoch = timebase.epoch;
  window.retired = true;
  window.stranded = true;
  window.retire_cycle = cycle;
  window.refused = true;
  window.done = true;
  window.flags = FLAG_ERASURE | FLAG_REFUSED | FLAG_SYNC;
  window.flags_uncertain = FLAG_LATE;
  window.ready_cycle = cycle;
  window.ready_cycle_last = cycle + 12;
  c.refused_count = saturating_increment(c.refused_count);
  c.held.push_back(window);
  raise_error(SOURCE_INTEGRATOR + channel, CAUSE_RETIRED, (uint64_t{head.serial} << 32) | head.deadline);
  note(name + " held at its queue's port is retired by the load");
  leave_queue(s, aq, waiting, cycle);
}

// A window opens only once the previous window of its context has taken its
// last sample and that window's result is the next to leave, which the
// integrator tests when the sample reaches it
bool Chip::Impl::waits_to_open(const Channel& c, const Window& window, uint64_t sample_cycle) const {
  if (waits_for_previous(c, window, sample_cycle)) return true;
  if (!window.word_from) return false;

  // A window that took the place of a retired run window also waits for its
  // first weight word
  uint64_t seen = sample_cycle + kSampleDelay;
  if (seen < *window.word_from) return true;
  if (seen < window.word_from_last) {
    fail("channel " + std::to_string(window.acquire.channel) + " acquire serial " +
         std::to_string(window.acquire.serial) +
         " waits for its first weight word in a slot whose phase is not measured, so its opening is not fixed");
  }
  return false;
}

bool Chip::Impl::waits_for_previous(const Channel& c, const Window& window, uint64_t sample_cycle) const {
  const Window* previous = nullptr;
  const Window* ahead = nullptr;
  const Window* entry_before = nullptr;
  for (const Window& entry : c.held) {
    if (&entry == &window) break;
    if (!entry.refused && entry.context == window.context) {
      previous = &entry;
      ahead = entry_before;
    }
    entry_before = &entry;
  }
  if (!previous) return false;
  if (!previous->done || previous->last_cycle >= sample_cycle) return true;
  if (!ahead) return false;

  // The latest cycle of a result behind a paced one carries the pacing slack
  // on, although the paced results ahead of a window leave before it is
  // complete. Its earliest cycle is the one the rules give.
  uint64_t at = sample_cycle + kSampleDelay;
  return !ahead->left || ahead->leave_first >= at;
}

namespace {

// Adds the products of one valid sample to the accumulator ranges. The i
// and q parts are taken apart, because the cosine and the sine come from
// values of their own.
void accumulate(Window& window, const ComplexSample& value, const Weight& weight) {
  const MixerOutput& m = value.mixed;
  int64_t wi = weight.i;
  int64_t wq = weight.q;

  // Box of the products
  auto [i_wi_low, i_wi_high] = product_range(m.i_low, m.i_high, wi);
  auto [i_wq_low, i_wq_high] = product_range(m.i_low, m.i_high, wq);
  auto [q_wq_low, q_wq_high] = product_range(m.q_low, m.q_high, wq);
  auto [q_wi_low, q_wi_high] = product_range(m.q_low, m.q_high, wi);
  window.box_low_i += i_wi_low - q_wq_high;
  window.box_high_i += i_wi_high - q_wq_low;
  window.box_low_q += i_wq_low + q_wi_low;
  window.box_high_q += i_wq_high + q_wi_high;

  // Part of i
  if (m.i_low == m.i_high) {
    window.exact_i += drop_fraction(m.i_low * wi);
    window.exact_q += drop_fraction(m.i_low * wq);
  } else {
    window.ideal_i += m.si * wi * kProductUnit;
    window.ideal_q += m.si * wq * kProductUnit;
    add_rounding(wi, window.offset_low_i, window.offset_high_i);
    add_rounding(wq, window.offset_low_q, window.offset_high_q);
    window.offset_low_i -= fraction_loss(wi);
    window.offset_low_q -= fraction_loss(wq);
    for (unsigned k = 0; k < kLanes; ++k) {
      window.cos_terms.push_back(LaneTerm{value.phase + k * value.step, value.y[k] * wi, value.y[k] * wq});
    }
  }

  // Part of q
  if (m.q_low == m.q_high) {
    window.exact_i -= drop_fraction(m.q_low * wq);
    window.exact_q += drop_fraction(m.q_low * wi);
  } else {
    window.ideal_i -= m.sq * wq * kProductUnit;
    window.ideal_q += m.sq * wi * kProductUnit;
    add_rounding(-wq, window.offset_low_i, window.offset_high_i);
    add_rounding(wi, window.offset_low_q, window.offset_high_q);
    window.offset_high_i += fraction_loss(wq);
    window.offset_low_q -= fraction_loss(wi);
    for (unsigned k = 0; k < kLanes; ++k) {
      window.sin_terms.push_back(LaneTerm{value.phase + k * value.step, value.y[k] * wi, value.y[k] * wq});
    }
  }
}

}  // namespace

void Chip::Impl::integrate(Channel& c, Window& window, uint64_t sample_cycle, const TimedSample& sample) {
  const AcquireEvent& acquire = window.acquire;
  if (window.done) return;

  // Open on the first sample after the deadline was reached, which stays
  // reached while the window waits for its context
  if (!window.opened) {
    if (!window.due && !reached(static_cast<uint32_t>(sample.ts), acquire.deadline)) return;
    window.due = true;
    if (waits_to_open(c, window, sample_cycle)) return;
    window.before_open.reset();
    window.before_open = std::make_shared<Window>(window);
    window.opened = true;
    window.open_cycle = sample_cycle;
    window.open_ts = sample.ts;
    window.epoch = sample.epoch;

    // A window that opens on a sample after its deadline is late
    if (static_cast<uint32_t>(sample.ts) != acquire.deadline) window.flags |= FLAG_LATE;
  }
  if (!sample.value.phase_known) window.iq_known = false;

  const Weight& weight = c.weights[(acquire.base + window.integrated) & 1023];
  if (!weight.known) window.iq_known = false;
  const ComplexSample& value = sample.value;
  if (value.valid) {
    accumulate(window, value, weight);
    if (value.taint) window.flags |= FLAG_TAINT;
  } else {
    window.flags |= FLAG_INVALID;
  }

  // Add the 1 of acc_q, also for an invalid cycle, which mixes zeros
  window.exact_q += 1;
  window.box_low_q += 1;
  window.box_high_q += 1;
  ++window.integrated;
  if (window.integrated == acquire.length) {
    window.done = true;
    window.last_cycle = sample_cycle;
    window.ready_cycle = sample_cycle + kIntegratorOut;
    window.ready_cycle_last = sample_cycle + kIntegratorOut;
  }
}

// One sample of a port cycle for one window
void Chip::Impl::advance_window(Channel& c, Window& window, uint64_t sample_cycle, const TimedSample& sample) {
  if (window.refused || window.done || sample_cycle < window.acquire.taken_cycle) return;

  // A load from the cycle the acquire was taken to the last sample flags
  // the window; the integrated samples stay known when the count runs on.
  // A window that has not opened yet takes only samples mixed after the
  // load, whose phases restart exactly, so its sums stay known.
  if (timebase.loads_between(sample_cycle - 1, sample_cycle) > 0) {
    bool jump = timebase.at(sample_cycle) != timebase.at(sample_cycle - 1) + 1;
    if (jump && window.opened) window.iq_known = false;
    if (sample_cycle > window.acquire.taken_cycle + 1) {
      window.flags |= FLAG_SYNC;
    } else {
      window.flags_uncertain |= FLAG_SYNC;
    }
  }
  integrate(c, window, sample_cycle, sample);

  // A window that opens on D within its take range may open later
  const AcquireEvent& acquire = window.acquire;
  if (window.opened && window.open_cycle == sample_cycle && !acquire.take_loose && sample_cycle <= acquire.taken_last) {
    window.open_uncertain = true;
    window.iq_known = false;
    window.open_spread = timebase.at(acquire.taken_last) - window.open_ts;
  }
}

void Chip::Impl::finish_result(unsigned channel, Window& window, uint64_t leave_first, uint64_t leave_last) {
  Channel& c = channels[channel];

  // Take the set in force when the result enters the discriminator
  while (!c.commits.empty() && c.commits.front().cycle <= leave_first) {
    c.active = c.commits.front().params;
    c.commits.pop_front();
  }
  Result result;
  result.channel = channel;
  result.serial = window.acquire.serial;
  result.epoch = window.epoch;
  result.flags = window.flags;
  result.flags_uncertain = window.flags_uncertain;
  result.cycle = leave_first + 6;
  result.cycle_last = leave_last + 6;
  // Whether a stranded acquire counts as taken before or after the load
  // that retires it is open
  result.epoch_certain = !window.stranded;

  // Extend D to the timestamp nearest the one of the take cycle, which a load
  // since then does not move
  if (window.refused) {
    uint64_t taken = timebase.at(window.acquire.taken_cycle);
    result.open_time = taken + serial_difference(window.acquire.deadline, static_cast<uint32_t>(taken));
    result.state = 0;
    result.i = result.q = 0;
  } else {
    result.open_time = window.open_ts;
    if (window.open_spread) {
      result.open_time_slack = *window.open_spread;
    } else if (window.open_uncertain) {
      result.open_time = window.open_ts - 7;
      result.open_time_slack = 8;
    }
    const DiscParams& params = c.active;
    if (!c.commits.empty() && c.commits.front().cycle <= leave_last) {
      fail("channel " + std::to_string(channel) + ": a COMMIT meets result serial " + std::to_string(result.serial) +
           ", whose discriminator cycle is not fixed");
    }
    // Intersect the box with the bound from the ideal mixer and its errors
    Range table_i;
    Range table_q;
    add_table_error(window.cos_terms, true, table_i, table_q);
    add_table_error(window.sin_terms, false, table_i, table_q);
    auto bounded = [&](int64_t box_low, int64_t box_high, int64_t exact, long double ideal, const Range& table,
                       int64_t offset_low, int64_t offset_high) {
      long double low = exact + ideal + (table.low + offset_low) * kProductUnit - kAccumulatorSlack;
      long double high = exact + ideal + (table.high + offset_high) * kProductUnit + kAccumulatorSlack;
      std::pair<int64_t, int64_t> range{std::max(box_low, static_cast<int64_t>(std::ceil(low))),
                                        std::min(box_high, static_cast<int64_t>(std::floor(high)))};
      if (range.first > range.second) {
        fail("channel " + std::to_string(channel) + ": the accumulator bounds of result serial " +
             std::to_string(result.serial) + " do not meet");
        range = {box_low, box_high};
      }
      return range;
    };
    auto [low_i, high_i] = bounded(window.box_low_i, window.box_high_i, window.exact_i, window.ideal_i, table_i,
                                   window.offset_low_i, window.offset_high_i);
    auto [low_q, high_q] = bounded(window.box_low_q, window.box_high_q, window.exact_q, window.ideal_q, table_q,
                                   window.offset_low_q, window.offset_high_q);

    // Report the middle of the values that the accumulators can give, and
    // mark whatever the rest could change
    ReportedRange range_i = report_range(low_i, high_i, params.shift);
    ReportedRange range_q = report_range(low_q, high_q, params.shift);
    int64_t middle_i = arithmetic_shift(range_i.low + range_i.high, 1);
    int64_t middle_q = arithmetic_shift(range_q.low + range_q.high, 1);
    Discriminated d = place(middle_i, middle_q, range_i.clip_sure || range_q.clip_sure, params);
    result.i = d.i;
    result.q = d.q;
    result.state = d.state;
    result.u = static_cast<double>(d.u);
    result.v = static_cast<double>(d.v);
    if (d.erasure) result.flags |= FLAG_ERASURE;
    if (d.clip) result.flags |= FLAG_CLIP;
    if (!d.clip && (range_i.clip_maybe || range_q.clip_maybe)) result.flags_uncertain |= FLAG_CLIP;

    double tolerance = static_cast<double>(std::max({middle_i - range_i.low, range_i.high - middle_i,
                                                     middle_q - range_q.low, range_q.high - middle_q}));
    if (!window.iq_known) {
      tolerance = 1e12;
      result.flags_uncertain |= FLAG_CLIP;
    }
    result.iq_tolerance = tolerance;
    result.iq_checked = window.iq_known;
    double spread_u = (std::abs(params.m00) + std::abs(params.m01)) * tolerance / 16384.0 + 1.0;
    double spread_v = (std::abs(params.m10) + std::abs(params.m11)) * tolerance / 16384.0 + 1.0;
    double du = std::fabs(static_cast<double>(d.u) - params.t0);
    double dv = std::fabs(static_cast<double>(d.v) - params.t1);
    if (du <= spread_u || (d.state != 0 && dv <= spread_v)) result.state_certain = false;
    // A point well inside the first margin is an erasure whatever its state
    bool erasure_sure = du + spread_u < params.margin;
    if (!erasure_sure && (std::fabs(du - params.margin) <= spread_u ||
                          (d.state != 0 && std::fabs(dv - params.margin) <= spread_v) || !result.state_certain)) {
      result.flags_uncertain |= FLAG_ERASURE;
    }
  }

  // Hand to the router two cycles after the discriminator
  BusResult bus;
  bus.serial = result.serial;
  bus.state = result.state;
  bus.state_certain = result.state_certain;
  bus.flags = result.flags;
  bus.flags_uncertain = result.flags_uncertain;
  bus.epoch = result.epoch;
  bus.open_cycle = static_cast<uint32_t>(result.open_time);
  bus.cycle = result.cycle + 2;
  bus.cycle_last = result.cycle_last + 2;
  bus.loads_before = window.acquire.loads_before;
  bus.loads_uncertain = window.acquire.loads_uncertain;
  bus.full = result;
  bus_local[channel].push_back(bus);
  results.push_back(result);
  note("result " + result.str());
}

void Chip::Impl::emit_results(unsigned channel) {
  Channel& c = channels[channel];

  // Integrator output cycle of a window that has opened, when it is fixed
  auto window_ready = [](const Window& window) -> std::optional<uint64_t> {
    if (window.refused) return std::nullopt;
    if (window.done) {
      if (window.ready_cycle != window.ready_cycle_last) return std::nullopt;
      return window.ready_cycle;
    }
    if (!window.opened || window.open_uncertain) return std::nullopt;
    return window.open_cycle + window.acquire.length - 1 + kIntegratorOut;
  };

  // A window result that is complete, or will be within seven cycles, sends
  // the paced results ahead of it at once
  auto window_due = [&](uint64_t at) {
    for (const Window& window : c.held) {
      if (window.left) continue;
      std::optional<uint64_t> ready = window_ready(window);
      if (ready && *ready <= at + kWindowDueCycles) return true;
    }
    return false;
  };

  // A window of the channel that is held and whose output cycle is not
  // fixed yet may release the paced results ahead of it at any time
  auto window_unknown = [&] {
    for (const Window& window : c.held) {
      if (!window.left && !window.refused && !window_ready(window)) return true;
    }
    return false;
  };

  // Results leave in acquire order, one per cycle; the window keeps its
  // context until then
  for (Window& window : c.held) {
    if (window.left) continue;
    if (!window.done) break;
    uint64_t first = std::max(window.ready_cycle, c.last_leave + 1);
    uint64_t last = std::max(window.ready_cycle_last, c.last_leave_late + 1);

    // Retired results also avoid the integrator's take cycles, so only a
    // refused one sent by a window due is exact
    bool sent_by_window = !window.retired && first == last && window_due(first);
    if (window.refused && !sent_by_window) {
      // Hold a paced result to the gap after the previous result, unless a
      // window comes due before that and sends it at once
      uint64_t gap_first = c.has_left ? std::max(first, c.last_leave + kPaceGap) : first;
      uint64_t gap_last = c.has_left ? std::max(last, c.last_leave_late + kPaceGap) : last;
      uint64_t due = first;
      while (due < gap_first && !window_due(due)) ++due;
      if (!window.retired && first == last && due < gap_first) {
        first = due;
        last = due;
      } else {
        if (!window_unknown()) first = due;
        last = std::max(last, gap_last) + kPacedDelay;
      }
    }
    c.last_leave = first;
    c.last_leave_late = last;
    c.has_left = true;
    window.left = true;
    window.leave_first = first;
    window.leave_last = last;
    c.leaving.push_back(Leaving{window, first, last});
  }

  // Discriminate once every COMMIT that can meet the result is known
  while (!c.leaving.empty() && c.leaving.front().first <= cycle + kCommitKnown) {
    Leaving leaving = c.leaving.front();
    c.leaving.pop_front();
    finish_result(channel, leaving.window, leaving.first, leaving.last);
  }
  while (!c.held.empty() && c.held.front().left && c.held.front().leave_last + kTakeSlack < cycle) {
    c.held.pop_front();
  }
}

void Chip::Impl::step_readout(const PortInputs& inputs) {
  // Ingress
  std::array<std::array<int64_t, kLanes>, kFeedlines> y{};
  std::array<std::array<bool, kLanes>, kFeedlines> taint{};
  std::array<bool, kFeedlines> valid{};
  for (unsigned f = 0; f < kFeedlines; ++f) {
    Ingress& g = ingress[f];
    const AdcCycle& adc = inputs.adc[f];
    valid[f] = adc.valid;

    // Waiting frozen-lane records leave round-robin, in invalid cycles too
    auto send_frozen_record = [&] {
      if (g.report_pending == 0) return;
      unsigned lane = g.report_next;
      while (!((g.report_pending >> lane) & 1)) lane = (lane + 1) % 6;
      g.report_pending &= ~(1u << lane);
      g.report_next = (lane + 1) % 6;
      uint64_t detail = (uint64_t{lane} << 12) | (static_cast<uint16_t>(g.report_code[lane]) & 0xfff);
      raise_error(SOURCE_INGRESS + f, CAUSE_FROZEN, detail);
      raise_irq(5);
    };
    if (!adc.valid) {
      g.invalid_count = saturating_increment(g.invalid_count);
      send_frozen_record();
      continue;
    }
    int64_t correction = arithmetic_shift(g.dc + (int64_t{1} << 15), 16);
    int64_t error_sum = 0;
    for (unsigned k = 0; k < 6; ++k) {
      int16_t x = adc.sample[k];

      // Frozen-lane run, saturating at 65,535
      if (g.run_length[k] > 0 && x == g.last_code[k]) {
        g.run_length[k] = std::min<uint32_t>(g.run_length[k] + 1, 65535);
      } else {
        g.run_length[k] = 1;
        g.last_code[k] = x;
        g.frozen[k] = false;
      }
      // A lane is frozen while its run reaches FROZEN_RUN and freezes when it
      // becomes frozen within a run, also after a FROZEN_RUN write. A lane
      // whose record is still waiting shares it, with the newer code.
      bool frozen = g.frozen_run != 0 && g.run_length[k] >= g.frozen_run;
      if (frozen && !g.frozen[k]) {
        g.frozen_count = saturating_increment(g.frozen_count);
        g.report_pending |= 1u << k;
        g.report_code[k] = x;
      }
      g.frozen[k] = frozen;

      bool overrange = (adc.overrange >> k) & 1;
      bool fullscale = x == -2048 || x == 2047;
      if (overrange) g.overrange_count = saturating_increment(g.overrange_count);
      if (fullscale) g.fullscale_count = saturating_increment(g.fullscale_count);
      taint[f][k] = overrange || fullscale || g.frozen[k];
      y[f][k] = x - correction;
      if (!taint[f][k]) error_sum += int64_t{x} * 65536 - g.dc;
    }
    if (g.run) g.dc += arithmetic_shift(error_sum, g.shift);
    send_frozen_record();
  }

  // Mixer for channels with acquires queued or held, then the integrator
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    Channel& c = channels[channel];
    if (c.held.empty() && sequencers[channel].acquire.entries.empty()) {
      c.last_sample.reset();
      c.recent_samples.clear();
      continue;
    }

    TimedSample sample;
    sample.ts = now_ts();
    sample.epoch = timebase.epoch;
    const Nco& n = nco[channel];
    unsigned f = n.feedline % kFeedlines;
    sample.value.valid = valid[f];
    sample.value.phase_known = n.known;
    if (sample.value.valid) {
      uint32_t base =
          n.phase_latched + static_cast<uint32_t>(6ull * n.frequency_latched * (cycle - timebase.last_load_cycle));
      sample.value.mixed = mix(y[f], base, n.frequency_latched);
      sample.value.phase = base;
      sample.value.step = n.frequency_latched;
      for (unsigned k = 0; k < kLanes; ++k) {
        sample.value.y[k] = static_cast<int16_t>(y[f][k]);
        sample.value.taint |= taint[f][k];
      }
    }
    c.last_sample.emplace(cycle, sample);
    c.recent_samples.emplace_back(cycle, sample);
    while (c.recent_samples.size() > kSampleDelay + 1) c.recent_samples.pop_front();

    if (timebase.load_total > 0 && cycle == timebase.last_load_cycle + 1) retire_held(channel);
    for (Window& window : c.held) advance_window(c, window, cycle, sample);
    emit_results(channel);
  }
}

}  // namespace krk::model
