// Reference model: ingress, mixer, integrator and discriminator

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <optional>

#include "../records.h"
#include "impl.h"

namespace krk::model {

namespace {

constexpr long double kTwoPi = 6.283185307179586476925286766559L;
constexpr long double kRemainderSpan = 131072.0L;
// Slack for the rounding of the long double sums, in units of SI and of the
// accumulators
constexpr long double kSumSlack = 1e-3L;
constexpr long double kAccumulatorSlack = 0.05L;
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

int64_t wrap48(int64_t value) {
  uint64_t bits = static_cast<uint64_t>(value) & ((uint64_t{1} << 48) - 1);
  return static_cast<int64_t>(bits << 16) >> 16;
}

int64_t arithmetic_shift(int64_t value, unsigned shift) { return shift >= 63 ? (value < 0 ? -1 : 0) : value >> shift; }

}  // namespace

long double nco_cos(uint32_t phase) { return kNcoScale * std::cos(kTwoPi * phase / 4294967296.0L); }
long double nco_sin(uint32_t phase) { return kNcoScale * std::sin(kTwoPi * phase / 4294967296.0L); }

// Lanes that share a phase share a table value, so their errors are bounded
// together. At a frequency word of zero the table error moves SI by at most
// 1.07 times the magnitude of the sum of the six samples.
MixerSums mix(const std::array<int64_t, kLanes>& y, uint32_t phase, uint32_t step) {
  MixerSums sums;
  std::array<uint32_t, kLanes> phases{};
  std::array<int64_t, kLanes> shared{};
  unsigned distinct = 0;
  for (unsigned k = 0; k < kLanes; ++k) {
    uint32_t lane_phase = phase + k * step;
    sums.si += y[k] * nco_cos(lane_phase);
    sums.sq -= y[k] * nco_sin(lane_phase);

    // Group the lane with an earlier one of the same phase
    unsigned slot = 0;
    while (slot < distinct && phases[slot] != lane_phase) ++slot;
    if (slot == distinct) phases[distinct++] = lane_phase;
    shared[slot] += y[k];
  }
  for (unsigned slot = 0; slot < distinct; ++slot) {
    sums.table_bound += kNcoTableError * static_cast<double>(std::llabs(shared[slot]));
  }
  return sums;
}

// The chip's sum is an integer within the table bound of the exact one, and
// the remainder it carries in is anything from 0 to 2^17 - 1
MixerRange mixer_range(long double sum, double table_bound) {
  auto low_sum = static_cast<int64_t>(std::ceil(sum - table_bound - kSumSlack));
  auto high_sum = static_cast<int64_t>(std::floor(sum + table_bound + kSumSlack));
  int64_t span = int64_t{1} << kMixerShift;
  return MixerRange{arithmetic_shift(low_sum, kMixerShift), arithmetic_shift(high_sum + span - 1, kMixerShift)};
}

// Reported I or Q of an accumulator, and whether it clips
int64_t reported_value(int64_t acc, unsigned shift, bool* clip) {
  int64_t value = shift == 0 ? acc : arithmetic_shift(acc + (int64_t{1} << (shift - 1)), shift);
  if (clip) *clip = value > kIq24Max || value < kIq24Min;
  return std::clamp(value, kIq24Min, kIq24Max);
}

Discriminated discriminate(int64_t acc_i, int64_t acc_q, const DiscParams& params) {
  Discriminated out;
  bool clip_i = false;
  bool clip_q = false;
  out.i = static_cast<int32_t>(reported_value(acc_i, params.shift, &clip_i));
  out.q = static_cast<int32_t>(reported_value(acc_q, params.shift, &clip_q));
  out.clip = clip_i || clip_q;
  out.u = arithmetic_shift(int64_t{params.m00} * out.i + int64_t{params.m01} * out.q, 14);
  out.v = arithmetic_shift(int64_t{params.m10} * out.i + int64_t{params.m11} * out.q, 14);
  out.state = out.u < params.t0 ? 0 : (out.v < params.t1 ? 1 : 2);
  int64_t du = out.u - params.t0;
  int64_t dv = out.v - params.t1;
  out.erasure = (du < 0 ? -du : du) < params.margin || (out.state != 0 && (dv < 0 ? -dv : dv) < params.margin);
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
  if (t.pending && t.pending->cycle <= cycle + kTakeSlack) load_near = true;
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
    window.acc_i += value.si * weight.i - value.sq * weight.q;
    window.acc_q += value.si * weight.q + value.sq * weight.i;
    for (unsigned k = 0; k < kLanes; ++k) {
      window.lane_terms.push_back(
          LaneTerm{value.phase + k * value.step, int64_t{value.y[k]} * weight.i, int64_t{value.y[k]} * weight.q});
    }

    // An invalid sample mixes zeros and leaves the remainders as they were,
    // so only the weights of valid samples meet them
    if (!window.weighted) {
      window.first_weight = weight;
    } else {
      window.weight_steps += std::abs(weight.i - window.last_weight.i) + std::abs(weight.q - window.last_weight.q);
    }
    window.weighted = true;
    window.last_weight = weight;
    if (value.taint) window.flags |= FLAG_TAINT;
  } else {
    window.flags |= FLAG_INVALID;
  }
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
    // Bound the accumulators' distance from the ideal mixer. The table has
    // one value per phase however many lanes meet it, so the weighted lanes
    // are summed per phase before their magnitudes are taken. The carried
    // remainders R / 2^17 lie in [0, 1) and meet the first weight, each step
    // between the weights of valid samples and the negated last weight. These
    // factors sum to zero, so the remainders move an accumulator by at most
    // half the sum of their magnitudes.
    long double table = 0;
    std::sort(window.lane_terms.begin(), window.lane_terms.end(),
              [](const LaneTerm& a, const LaneTerm& b) { return a.phase < b.phase; });
    for (size_t n = 0; n < window.lane_terms.size();) {
      int64_t by_wi = 0;
      int64_t by_wq = 0;
      uint32_t phase = window.lane_terms[n].phase;
      for (; n < window.lane_terms.size() && window.lane_terms[n].phase == phase; ++n) {
        by_wi += window.lane_terms[n].by_wi;
        by_wq += window.lane_terms[n].by_wq;
      }
      table += std::llabs(by_wi) + std::llabs(by_wq);
    }
    table *= kNcoTableError / kRemainderSpan;
    long double remainder = 0;
    if (window.weighted) {
      const Weight& first = window.first_weight;
      const Weight& last = window.last_weight;
      remainder = 0.5L * (std::abs(first.i) + std::abs(first.q) + std::abs(last.i) + std::abs(last.q) +
                          window.weight_steps);
    }
    long double bound = table + remainder + kAccumulatorSlack;
    long double exact_i = window.acc_i / kRemainderSpan;
    long double exact_q = window.acc_q / kRemainderSpan;

    Discriminated d = discriminate(wrap48(std::llroundl(exact_i)), wrap48(std::llroundl(exact_q)), params);
    result.i = d.i;
    result.q = d.q;
    result.state = d.state;
    result.u = static_cast<double>(d.u);
    result.v = static_cast<double>(d.v);
    if (d.erasure) result.flags |= FLAG_ERASURE;
    if (d.clip) result.flags |= FLAG_CLIP;

    // Take the reported values that accumulators within the bound give, then
    // mark whatever they could change
    auto spread = [&](long double exact, int64_t value) {
      int64_t low = reported_value(static_cast<int64_t>(std::ceil(exact - bound)), params.shift, nullptr);
      int64_t high = reported_value(static_cast<int64_t>(std::floor(exact + bound)), params.shift, nullptr);
      return static_cast<double>(std::max(value - low, high - value));
    };
    double tolerance = std::max(spread(exact_i, d.i), spread(exact_q, d.q));
    if (!window.iq_known) tolerance = 1e12;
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
    if (std::fabs(std::fabs(static_cast<double>(d.i)) - kIq24Max) <= tolerance ||
        std::fabs(std::fabs(static_cast<double>(d.q)) - kIq24Max) <= tolerance) {
      result.flags_uncertain |= FLAG_CLIP;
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
      MixerSums sums = mix(y[f], base, n.frequency_latched);
      sample.value.si = sums.si;
      sample.value.sq = sums.sq;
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
