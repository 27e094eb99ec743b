// Shared steps of the top-level tests

#include "common.h"

#include <cmath>

namespace krk::tests {

uint32_t channel_frequency(unsigned channel) {
  // 2.5 % of the sample rate plus 1.4 % per channel
  double fraction = 0.025 + 0.014 * channel;
  return static_cast<uint32_t>(fraction * 4294967296.0);
}

void setup_readout(Harness& tb, unsigned channel, double amplitude, unsigned weights) {
  ChannelTone tone;
  tone.feedline = channel & 1;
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
  setup.feedline = channel & 1;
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

uint64_t start(Harness& tb, uint32_t mask, uint64_t lead) {
  uint64_t time = tb.ts() + lead;
  tb.start_at(mask, time);
  tb.progress("start of sequencers 0x%04x at timestamp %llu", mask, static_cast<unsigned long long>(time));
  tb.run_until_ts(time + 1);
  return time;
}

void wait_stopped(Harness& tb, uint32_t mask, uint64_t max_cycles) {
  auto model_stopped = [&] {
    for (unsigned s = 0; s < 16; ++s) {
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
        for (unsigned s = 0; s < 16; ++s) {
          if (!((mask >> s) & 1)) continue;
          unsigned state = tb.sequencer_state(s);
          if (state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING || state == KRK_SEQ_BARRIER) return false;
        }
        return true;
      },
      max_cycles, "sequencers to stop");
}

void settle(Harness& tb, uint64_t cycles) { tb.tick(cycles); }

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
    uint64_t mask = expected.detail_mask & ((uint64_t{1} << 44) - 1);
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
  uint32_t done = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_DONE_STATUS) & 0xffff;
  tb.check(done == tb.model.seq_done_status(), "SEQ_DONE_STATUS 0x%04x, expected 0x%04x", done,
           tb.model.seq_done_status());
  uint32_t halted = tb.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS) & 0xffff;
  tb.check(halted == tb.model.seq_halt_status(), "SEQ_HALT_STATUS 0x%04x, expected 0x%04x", halted,
           tb.model.seq_halt_status());
  bool level = (tb.model.irq_status() & tb.model.irq_enable()) != 0;
  bool free = (loose & tb.model.irq_enable()) != 0;
  tb.tick(2);
  tb.check(tb.irq() == level || free, "irq_o is %d, expected %d", tb.irq(), level);
}

}  // namespace krk::tests
