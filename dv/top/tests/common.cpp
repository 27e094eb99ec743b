// Shared steps of the top-level tests

#include "common.h"

#include <cmath>

#include "../ring.h"

namespace krk::tests {

uint32_t channel_frequency(unsigned channel) {
  // 2.5 % of the sample rate plus 1.4 % per channel
  double fraction = 0.025 + 0.014 * channel;
  return static_cast<uint32_t>(fraction * 4294967296.0);
}

void setup_readout(Harness& tb, unsigned channel, double amplitude, unsigned weights) {
  ChannelTone tone;
  tone.feedline = feedline_of(channel);
  tone.frequency = channel_frequency(channel);
  tone.amplitude = {amplitude, amplitude, amplitude};
  tone.phase = {0.0, 2.0 * M_PI / 3.0, -2.0 * M_PI / 3.0};
  tb.converter.set_tone(channel, tone);

  QubitConfig qubit;
  qubit.readout_wave = kWaveReadout;
  qubit.x_wave = kWaveX;
  qubit.time_of_flight = kTimeOfFlight;
  qubit.readout_length = kReadoutLength;
  tb.qubits.configure(channel, qubit);
  tb.qubits.set_enabled(channel, true);

  // States land at angles 0 and +-120 degrees, S = 96 * amplitude from the
  // origin with flat weights of 8192 over 128 cycles and a shift of 21
  double scale = 96.0 * amplitude * weights / 128.0;
  ChannelSetup setup;
  setup.feedline = feedline_of(channel);
  setup.frequency = tone.frequency;
  setup.phase = 0;
  setup.shift = 21;
  setup.m00 = -16384;
  setup.m01 = 0;
  setup.m10 = 0;
  setup.m11 = -16384;
  setup.threshold0 = 0;
  setup.threshold1 = 0;
  setup.margin = static_cast<uint32_t>(0.1 * scale);
  tb.setup_channel(channel, setup);

  std::vector<std::complex<int>> flat(weights, std::complex<int>(8192, 0));
  tb.write_weights(channel, 0, flat);
}

void align(Harness& tb, uint64_t value) { tb.align(value); }

void collect_ring_records(Harness& tb, std::vector<ErrorRecord>& errors, std::vector<ResultRecord>& results) {
  tb.default_ring()->on_record([&errors, &results](const std::array<uint32_t, 4>& words) {
    ErrorRecord record = decode_error(words.data());
    if (record.type == RECORD_ERROR) errors.push_back(record);
    ResultRecord result = decode_result(words.data());
    if (result.type == RECORD_RESULT) results.push_back(result);
  });
}

uint64_t start(Harness& tb, uint32_t mask, uint64_t lead) {
  uint64_t time = tb.ts() + lead;
  tb.start_at(mask, time);
  tb.progress("start of sequencers 0x%04x at timestamp %llu", mask, static_cast<unsigned long long>(time));
  tb.run_until_ts(time + 1);
  return time;
}

void wait_stopped(Harness& tb, uint32_t mask, uint64_t max_cycles) {
  auto model_stopped = [&] {
    for (unsigned s = 0; s < kSequencers; ++s) {
      unsigned state = tb.model.sequencer(s).state;
      if (((mask >> s) & 1) && (state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING || state == KRK_SEQ_BARRIER)) {
        return false;
      }
    }
    return true;
  };
  tb.wait_until(model_stopped, max_cycles, "the model's sequencers to stop");
  if (tb.options().loopback) return;
  tb.wait_until(
      [&] {
        for (unsigned s = 0; s < kSequencers; ++s) {
          if (!((mask >> s) & 1)) continue;
          unsigned state = tb.sequencer_state(s);
          if (state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING || state == KRK_SEQ_BARRIER) return false;
        }
        return true;
      },
      max_cycles, "sequencers to stop");
}

void settle(Harness& tb, uint64_t cycles) { tb.tick(cycles); }

uint64_t write_latency(Harness& tb, uint32_t addr, uint32_t data) {
  uint64_t issued = tb.cycle();
  tb.write(addr, data);
  uint64_t latency = tb.last_write_accept() - issued;
  tb.progress("writes are accepted %llu cycles after their issue", static_cast<unsigned long long>(latency));
  return latency;
}

void write_accepted_in(Harness& tb, uint32_t addr, uint32_t data, uint64_t h, uint64_t latency,
                       const std::string& what) {
  if (tb.cycle() + latency > h) {
    tb.fail("%s: write for cycle %llu issued too late", what.c_str(), static_cast<unsigned long long>(h));
    return;
  }
  tb.tick(h - latency - tb.cycle());
  tb.write(addr, data);
  tb.check(tb.last_write_accept() == h, "%s: write accepted in cycle %llu, planned for %llu", what.c_str(),
           static_cast<unsigned long long>(tb.last_write_accept()), static_cast<unsigned long long>(h));
}

uint64_t sync_load_at(Harness& tb, uint64_t value, uint64_t shows_ts) {
  constexpr unsigned kSyncWidth = 4;
  uint64_t shows = tb.cycle_of_ts(shows_ts);
  uint64_t edge = shows - kSyncWidth - 1;
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value - kSyncWidth - 1));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>((value - kSyncWidth - 1) >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, kSyncWidth);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  if (tb.cycle() >= edge) tb.fail("load to %llu set up too late", static_cast<unsigned long long>(value));
  tb.sync.pulse(edge, kSyncWidth + 1);
  while (tb.cycle() <= shows) tb.tick();
  tb.check(tb.model.last_load_cycle() == shows && tb.ts() == value + (tb.cycle() - shows),
           "model did not load %llu in cycle %llu", static_cast<unsigned long long>(value),
           static_cast<unsigned long long>(shows));
  tb.progress("timestamp load to %llu shows in cycle %llu, epoch %u", static_cast<unsigned long long>(value),
              static_cast<unsigned long long>(shows), tb.model.epoch());
  return shows;
}

uint32_t read_reg(Harness& tb, unsigned sequencer, unsigned r) { return tb.read(krk_seq_reg(sequencer, KRK_SQ_REG(r))); }

void set_late_fire(Harness& tb, unsigned sequencer, bool on) {
  tb.write(krk_seq_reg(sequencer, KRK_SQ_CTRL), on ? KRK_SQ_CTRL_LATE_FIRE : 0);
}

void check_sequencer(Harness& tb, unsigned sequencer, const std::string& what) {
  model::SequencerView view = tb.model.sequencer(sequencer);
  std::string name = what + ", sequencer " + std::to_string(sequencer);
  uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
  tb.check((status & 7) == view.state, "%s: state %u, expected %u", name.c_str(), status & 7, view.state);
  if (view.state == KRK_SEQ_HALTED) {
    unsigned cause = (status >> KRK_SQ_STATUS_CAUSE_LSB) & 0xff;
    tb.check(cause == view.cause, "%s: halt cause 0x%02x, expected 0x%02x", name.c_str(), cause, view.cause);
  }
  for (unsigned r = 1; r < 16; ++r) {
    uint32_t value = read_reg(tb, sequencer, r);
    tb.check(value == view.regs[r], "%s: r%u = 0x%08x, expected 0x%08x", name.c_str(), r, value, view.regs[r]);
  }
  for (unsigned f = 0; f < 4; ++f) {
    uint32_t value = tb.read(krk_seq_reg(sequencer, KRK_SQ_FRAME(f))) & 0xffff;
    tb.check(value == view.frames[f], "%s: f%u = 0x%04x, expected 0x%04x", name.c_str(), f, value, view.frames[f]);
  }
  uint64_t cursor = tb.read(krk_seq_reg(sequencer, KRK_SQ_CURSOR_LO));
  cursor |= uint64_t{tb.read(krk_seq_reg(sequencer, KRK_SQ_CURSOR_HI))} << 32;
  unsigned phase = tb.read(krk_seq_reg(sequencer, KRK_SQ_CURSOR_PHASE)) & 7;
  tb.check(cursor == view.cursor && phase == view.cursor_phase, "%s: cursor {%llu, %u}, expected {%llu, %u}",
           name.c_str(), static_cast<unsigned long long>(cursor), phase,
           static_cast<unsigned long long>(view.cursor), view.cursor_phase);
  uint32_t tq_late = tb.read(krk_seq_reg(sequencer, KRK_SQ_TQ_LATE_COUNT));
  tb.check(tq_late == view.tq_late, "%s: TQ_LATE_COUNT %u, expected %u", name.c_str(), tq_late, view.tq_late);
  uint32_t tq_miss = tb.read(krk_seq_reg(sequencer, KRK_SQ_TQ_CANCEL_MISS));
  tb.check(tq_miss == view.tq_cancel_miss, "%s: TQ_CANCEL_MISS %u, expected %u", name.c_str(), tq_miss,
           view.tq_cancel_miss);
  if (kFullBuild) {
    uint32_t aq_late = tb.read(krk_seq_reg(sequencer, KRK_SQ_AQ_LATE_COUNT));
    tb.check(aq_late == view.aq_late, "%s: AQ_LATE_COUNT %u, expected %u", name.c_str(), aq_late, view.aq_late);
    uint32_t aq_miss = tb.read(krk_seq_reg(sequencer, KRK_SQ_AQ_CANCEL_MISS));
    tb.check(aq_miss == view.aq_cancel_miss, "%s: AQ_CANCEL_MISS %u, expected %u", name.c_str(), aq_miss,
             view.aq_cancel_miss);
  }
  // An entry may fire while the read is under way
  unsigned before = tb.model.sequencer(sequencer).tq_occupancy;
  uint32_t tq_status = tb.read(krk_seq_reg(sequencer, KRK_SQ_TQ_STATUS));
  unsigned after = tb.model.sequencer(sequencer).tq_occupancy;
  unsigned occupancy = tq_status & 0x1f;
  tb.check(occupancy <= before && occupancy >= after, "%s: trigger queue holds %u, expected %u to %u", name.c_str(),
           occupancy, after, before);
}

void check_last_result(Harness& tb, unsigned channel, const std::string& what) {
  ResultRecord observed = tb.read_last_result(channel);
  std::optional<model::Result> expected = tb.model.last_result(channel);
  if (!expected) {
    tb.check(observed.type == RECORD_NONE, "%s: LAST_RESULT(%u) holds %s, expected none", what.c_str(), channel,
             observed.str().c_str());
    return;
  }
  std::string why;
  if (!tb.scoreboard.compare(observed, *expected, &why)) {
    tb.fail("%s: LAST_RESULT(%u) is %s, expected %s (%s)", what.c_str(), channel, observed.str().c_str(),
            expected->str().c_str(), why.c_str());
  } else {
    tb.info("LAST_RESULT(%u) %s", channel, observed.str().c_str());
  }
}

void check_result_count(Harness& tb, unsigned channel) {
  uint32_t results = tb.read(krk_readout_reg(channel, KRK_RO_RESULT_COUNT));
  uint32_t refused = tb.read(krk_readout_reg(channel, KRK_RO_REFUSED_COUNT));
  tb.check(results == tb.model.result_count(channel), "channel %u: RESULT_COUNT %u, expected %u", channel, results,
           tb.model.result_count(channel));
  tb.check(refused == tb.model.refused_count(channel), "channel %u: REFUSED_COUNT %u, expected %u", channel, refused,
           tb.model.refused_count(channel));
}

void check_retired_alone(Harness& tb, unsigned channel, unsigned serial, uint32_t deadline, const std::string& name) {
  constexpr unsigned kCauseRetired = 0x61;
  unsigned retired = 0;
  for (const model::ExpectedError& record : tb.model.take_errors()) {
    bool ours = record.source == SOURCE_INTEGRATOR + channel && record.cause == kCauseRetired;
    tb.check(ours && record.detail == ((uint64_t{serial} << 32) | deadline), "model raised %s after the load",
             record.str().c_str());
    retired += ours;
  }
  tb.check(retired == 1, "model retired %u acquires, the plan retires %s alone", retired, name.c_str());
}

std::vector<model::Result> take_channel_results(Harness& tb, unsigned channel,
                                                const std::vector<unsigned>& serials) {
  std::vector<model::Result> own;
  for (const model::Result& result : tb.model.take_results()) {
    if (result.channel == channel) own.push_back(result);
  }
  tb.check(own.size() == serials.size(), "model made %zu results, expected %zu", own.size(), serials.size());
  for (size_t n = 0; n < own.size() && n < serials.size(); ++n) {
    tb.check(own[n].serial == serials[n], "result %zu has serial %u, expected %u", n, own[n].serial, serials[n]);
    tb.info("%s", own[n].str().c_str());
  }
  return own;
}

void check_timebase(Harness& tb, const std::string& what) {
  for (uint32_t offset : {KRK_TB_GLITCH_COUNT, KRK_TB_ALARM_COUNT, KRK_TB_MISSING_COUNT, KRK_TB_SYNC_COUNT,
                          KRK_TB_EPOCH, KRK_TB_STATUS}) {
    uint32_t value = tb.read(KRK_WIN_TIMEBASE + offset);
    uint32_t expected = tb.model.timebase_counter(offset);
    tb.check(value == expected, "%s: timebase register 0x%03x reads %u, expected %u", what.c_str(), offset, value,
             expected);
  }
  if (tb.model.aligned()) {
    uint64_t edge = tb.read(KRK_WIN_TIMEBASE + KRK_TB_EXPECTED_LO);
    edge |= uint64_t{tb.read(KRK_WIN_TIMEBASE + KRK_TB_EXPECTED_HI)} << 32;
    tb.check(edge == tb.model.expected_edge(), "%s: EXPECTED reads %llu, expected %llu", what.c_str(),
             static_cast<unsigned long long>(edge), static_cast<unsigned long long>(tb.model.expected_edge()));
  }
}

void check_errors(Harness& tb, const std::string& what) {
  uint32_t count = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT);
  uint32_t dropped = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  tb.check(count + dropped == tb.model.error_count(), "%s: %u error records collected and %u dropped, expected %llu",
           what.c_str(), count, dropped, static_cast<unsigned long long>(tb.model.error_count()));
  std::vector<model::ExpectedError> candidates = tb.model.last_error_candidates();
  if (candidates.empty()) return;
  ErrorRecord observed = tb.read_last_error();
  bool same = false;
  for (const model::ExpectedError& expected : candidates) {
    uint64_t mask = expected.detail_mask & kErrorDetailMask;
    same |= observed.type == RECORD_ERROR && observed.source == expected.source && observed.cause == expected.cause &&
            ((observed.detail ^ expected.detail) & mask) == 0;
  }
  tb.check(same, "%s: LAST_ERROR is %s, expected %s%s", what.c_str(), observed.str().c_str(),
           candidates.back().str().c_str(), candidates.size() > 1 ? " or another record of that cycle" : "");
  uint64_t now = tb.ts();
  tb.check(observed.timestamp <= now && now - observed.timestamp < 100000,
           "%s: LAST_ERROR timestamp %llu is not a recent cycle (now %llu)", what.c_str(),
           static_cast<unsigned long long>(observed.timestamp), static_cast<unsigned long long>(now));
}

void check_irq(Harness& tb) {
  uint32_t status = tb.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS) & 0x3ff;
  uint32_t loose = tb.model.irq_uncertain();
  tb.check(((status ^ tb.model.irq_status()) & ~loose) == 0, "IRQ_STATUS 0x%03x, expected 0x%03x (bits 0x%03x free)",
           status, tb.model.irq_status(), loose);
  uint32_t done = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS) & kFormatMask;
  tb.check(done == tb.model.seq_done_status(), "SEQ_DONE_STATUS 0x%04x, expected 0x%04x", done,
           tb.model.seq_done_status());
  uint32_t halted = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS) & kFormatMask;
  tb.check(halted == tb.model.seq_halt_status(), "SEQ_HALT_STATUS 0x%04x, expected 0x%04x", halted,
           tb.model.seq_halt_status());
  bool level = (tb.model.irq_status() & tb.model.irq_enable()) != 0;
  bool free = (loose & tb.model.irq_enable()) != 0;
  tb.tick(2);
  tb.check(tb.irq() == level || free, "irq_o is %d, expected %d", tb.irq(), level);
}

}  // namespace krk::tests

namespace krk::tests {

std::vector<FeedlineFault> draw_feedline_faults(Harness& tb, const FeedlineFaultRates& rates, uint64_t first,
                                                uint64_t last, FeedlineFaultCounts* counts) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::vector<FeedlineFault> faults;
  std::vector<FeedlineFault> frozen;
  FeedlineFaultCounts drawn;
  double frozen_edge = rates.saturation + rates.frozen;
  double gap_edge = frozen_edge + rates.gap;
  double overrange_edge = gap_edge + rates.overrange;
  for (uint64_t cycle = first; cycle < last; ++cycle) {
    for (unsigned f = 0; f < kFeedlines; ++f) {
      double draw = uniform(tb.rng());
      if (draw < rates.saturation) {
        uint64_t length = 1 + tb.rng()() % 20;
        tb.converter.add_saturation(f, cycle, length);
        faults.push_back(FeedlineFault{f, cycle, cycle + length - 1, FLAG_TAINT});
        ++drawn.saturation;
      } else if (draw < frozen_edge) {
        int16_t code = static_cast<int16_t>(static_cast<int>(tb.rng()() % 1600) - 800);
        uint64_t length = 40 + tb.rng()() % 300;
        tb.converter.add_frozen(f, static_cast<unsigned>(tb.rng()() % 6), code, cycle, length);
        frozen.push_back(FeedlineFault{f, cycle, cycle + length - 1, FLAG_TAINT});
        ++drawn.frozen;
      } else if (draw < gap_edge) {
        uint64_t length = 1 + tb.rng()() % 4;
        tb.converter.add_valid_gap(f, cycle, length);
        faults.push_back(FeedlineFault{f, cycle, cycle + length - 1, FLAG_INVALID});
        ++drawn.gap;
      } else if (draw < overrange_edge) {
        uint64_t length = 1 + tb.rng()() % 8;
        tb.converter.add_overrange(f, static_cast<uint8_t>(1u << (tb.rng()() % 6)), cycle, length);
        faults.push_back(FeedlineFault{f, cycle, cycle + length - 1, FLAG_TAINT});
        ++drawn.overrange;
      }
    }
  }

  // Keep the frozen runs that nothing else on their feedline breaks
  auto overlaps = [](const FeedlineFault& a, const FeedlineFault& b) {
    return a.feedline == b.feedline && a.first <= b.last && a.last >= b.first;
  };
  std::vector<FeedlineFault> others = faults;
  for (const FeedlineFault& run : frozen) {
    bool broken = false;
    for (const FeedlineFault& other : others) broken |= overlaps(other, run);
    for (const FeedlineFault& other : frozen) broken |= &other != &run && overlaps(other, run);
    if (!broken) faults.push_back(FeedlineFault{run.feedline, run.first + rates.frozen_run - 1, run.last, FLAG_TAINT});
  }
  if (counts) *counts = drawn;
  return faults;
}

uint32_t flags_owed(const model::Result& result, const std::vector<FeedlineFault>& faults,
                    const std::vector<uint64_t>& loads, unsigned window_length) {
  // A load this close before the first sample still counts as in the lead
  constexpr uint64_t kLeadMargin = 3;
  if (result.flags & FLAG_REFUSED) return 0;
  uint64_t last = result.cycle - model::kDiscriminatorOut;
  uint64_t first = last - window_length + 1;
  uint32_t flags = 0;
  for (const FeedlineFault& fault : faults) {
    if (fault.feedline == feedline_of(result.channel) && fault.first <= last && fault.last >= first) flags |= fault.flag;
  }
  for (uint64_t load : loads) {
    if (load + kLeadMargin >= first && load <= last) flags |= FLAG_SYNC;
  }
  return flags;
}

ResultAudit::ResultAudit(Harness& tb, const std::vector<FeedlineFault>& faults)
    : tb_(tb), faults_(faults), last_load_(tb.model.last_load_cycle()) {
  tb_.model.take_results();
}

std::vector<AuditedResult> ResultAudit::take() {
  if (tb_.model.last_load_cycle() != last_load_) {
    last_load_ = tb_.model.last_load_cycle();
    loads_.push_back(last_load_);
  }
  std::vector<AuditedResult> audited;
  for (const model::Result& result : tb_.model.take_results()) {
    ++results_;
    for (unsigned bit = 0; bit < 8; ++bit) kinds_[bit] += (result.flags >> bit) & 1;
    uint32_t owed = flags_owed(result, faults_, loads_);
    if ((owed & ~result.flags & ~result.flags_uncertain) != 0) {
      ++unflagged_;
      tb_.fail("result %s lacks the flags %s of its bad input", result.str().c_str(),
               flags_str(owed & ~result.flags).c_str());
    }
    audited.push_back(AuditedResult{result, owed & ~result.flags_uncertain});
  }
  return audited;
}

SyncStorm::SyncStorm(Harness& tb, double glitch_rate, unsigned width, int max_offset)
    : tb_(tb), glitch_rate_(glitch_rate), width_(width), max_offset_(max_offset) {}

bool SyncStorm::hazard(uint64_t load_cycle) {
  if (tb_.model.load_hazard(load_cycle)) return true;
  return tb_.has_peer() && tb_.peer().model.load_hazard(load_cycle);
}

void SyncStorm::step() {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  uint64_t expected = tb_.model.expected_edge();
  int64_t lead = static_cast<int64_t>(expected - tb_.ts());

  // Pulse for the next expected edge
  if (expected != handled_ && lead < 80 && lead > max_offset_ + 8) {
    handled_ = expected;
    double choice = uniform(tb_.rng());
    if (choice < 0.1) {
      tb_.sync.pulse(tb_.cycle_of_ts(expected), width_ - 2);
      ++glitches_;
      ++missing_;
      return;
    }
    if (choice < 0.6) {
      for (unsigned attempt = 0; attempt < 8; ++attempt) {
        int offset = static_cast<int>(tb_.rng()() % max_offset_) + 1;
        if (tb_.rng()() & 1) offset = -offset;
        uint64_t edge = tb_.cycle_of_ts(expected + offset);
        if (hazard(edge + width_ + 1)) continue;
        tb_.sync.pulse(edge, width_ + 2);
        ++(offset < 0 ? early_ : late_);
        quiet_until_ = edge + 40;
        return;
      }
      ++kept_;
    }
    tb_.sync.pulse(tb_.cycle_of_ts(expected), width_ + 2);
    ++on_time_;
    quiet_until_ = tb_.cycle_of_ts(expected) + 40;
    return;
  }

  // Stray glitches, clear of the pulses above
  bool clear = (lead > 150 || lead < -150) && tb_.cycle() > quiet_until_;
  if (clear && uniform(tb_.rng()) < glitch_rate_ * kStep) {
    tb_.sync.pulse(tb_.cycle() + 2, 1 + static_cast<unsigned>(tb_.rng()() % (width_ - 1)));
    quiet_until_ = tb_.cycle() + 20;
    ++glitches_;
  }
}

void SyncStorm::report() const {
  tb_.progress("sync pulses: %u on time, %u early, %u late, %u off-cycle kept on time near a window, %u glitches, "
               "%u left missing",
               on_time_, early_, late_, kept_, glitches_, missing_);
}

void check_sequencer_known(Harness& tb, unsigned sequencer, const std::string& what) {
  model::SequencerView view = tb.model.sequencer(sequencer);
  std::string name = what + ", sequencer " + std::to_string(sequencer);
  uint32_t status = tb.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
  unsigned state = status & KRK_SQ_STATUS_STATE_MASK;
  tb.check(state == view.state, "%s: state %u, expected %u", name.c_str(), state, view.state);
  if (view.state == KRK_SEQ_HALTED) {
    unsigned cause = (status >> KRK_SQ_STATUS_CAUSE_LSB) & 0xff;
    tb.check(cause == view.cause, "%s: halt cause 0x%02x, expected 0x%02x", name.c_str(), cause, view.cause);
  }
  for (unsigned r = 1; r < 16; ++r) {
    uint32_t value = read_reg(tb, sequencer, r);
    uint32_t known = ~view.regs_unknown[r];
    tb.check(((value ^ view.regs[r]) & known) == 0, "%s: r%u = 0x%08x, expected 0x%08x (bits 0x%08x open)",
             name.c_str(), r, value, view.regs[r], view.regs_unknown[r]);
  }
  uint32_t tq_late = tb.read(krk_seq_reg(sequencer, KRK_SQ_TQ_LATE_COUNT));
  tb.check(tq_late == view.tq_late, "%s: TQ_LATE_COUNT %u, expected %u", name.c_str(), tq_late, view.tq_late);
  if (tb.full()) {
    uint32_t aq_late = tb.read(krk_seq_reg(sequencer, KRK_SQ_AQ_LATE_COUNT));
    tb.check(aq_late == view.aq_late, "%s: AQ_LATE_COUNT %u, expected %u", name.c_str(), aq_late, view.aq_late);
  }
}

as::Program reset_loop(unsigned rounds) {
  as::Program p;
  p << as::li(9, rounds) << as::advance(100);
  p.label("loop") << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset, true, 0)
                  << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 0, 40)
                  << as::play_if(1, 1, kWaveX, 0x7fff, 30) << as::advance(100);
  p.emit(as::dbnz(9, 0), "loop");
  p << as::halt();
  return p;
}

}  // namespace krk::tests
