// Capture buffer

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdlib>
#include <limits>
#include <set>

#include "common.h"

namespace krk::tests {
namespace {

using Entry = std::array<uint32_t, 4>;
using Buffer = std::vector<Entry>;

constexpr unsigned kEntries = KRK_CAP_ENTRIES;

uint32_t capture_reg(uint32_t offset) { return KRK_WIN_CAPTURE + offset; }

uint32_t source_raw(unsigned feedline) { return feedline << KRK_CAP_CTRL_SELECT_LSB; }

uint32_t source_mixer(unsigned channel, unsigned trigger) {
  return KRK_CAP_CTRL_SOURCE_CHANNEL | (channel << KRK_CAP_CTRL_SELECT_LSB) | (trigger << KRK_CAP_CTRL_TRIGGER_LSB);
}

// Read with the cycles in which it was issued and answered
struct TimedRead {
  uint32_t data = 0;
  Resp resp = Resp::Okay;
  uint64_t first = 0;
  uint64_t last = 0;
};

TimedRead timed_read(Harness& tb, uint32_t addr) {
  size_t index = tb.axil.issue_read(addr);
  while (!tb.axil.operation(index).done) tb.tick();
  const AxiLiteMaster::Operation& operation = tb.axil.operation(index);
  return TimedRead{operation.data, operation.resp, operation.issue_cycle, operation.done_cycle};
}

// Write that also returns the cycle of its response
uint64_t timed_write(Harness& tb, uint32_t addr, uint32_t data) {
  tb.write(addr, data);
  return tb.cycle() - 1;
}

uint64_t read_start_time(Harness& tb) {
  uint64_t low = tb.read(capture_reg(KRK_CAP_START_TIME_LO));
  uint64_t high = tb.read(capture_reg(KRK_CAP_START_TIME_HI));
  return low | (high << 32);
}

// Every stride-th entry from entry 0, with word 3 checked for zero
Buffer read_buffer(Harness& tb, unsigned stride, const std::string& what) {
  Buffer buffer(kEntries);
  unsigned nonzero = 0;
  for (unsigned n = 0; n < kEntries; n += stride) {
    for (unsigned w = 0; w < 4; ++w) buffer[n][w] = tb.read(KRK_CAPTURE_ADDR(n, w));
    if (buffer[n][3] != 0 && ++nonzero <= 4) {
      tb.fail("%s: entry %u word 3 reads 0x%08x, expected zero", what.c_str(), n, buffer[n][3]);
    }
  }
  tb.check(nonzero == 0, "%s: word 3 is non-zero in %u entries", what.c_str(), nonzero);
  return buffer;
}

// Raw entry packed from the converter's own record of the cycle
Entry raw_entry(const AdcCycle& adc) {
  Entry entry{};
  if (!adc.valid) return entry;
  unsigned __int128 bits = 0;
  for (unsigned k = 0; k < 6; ++k) {
    bits |= static_cast<unsigned __int128>(static_cast<uint16_t>(adc.sample[k]) & 0xfff) << (12 * k);
    bits |= static_cast<unsigned __int128>((adc.overrange >> k) & 1) << (72 + k);
  }
  for (unsigned w = 0; w < 3; ++w) entry[w] = static_cast<uint32_t>(bits >> (32 * w));
  return entry;
}

std::optional<Entry> converter_entry(Harness& tb, uint64_t cycle, unsigned feedline) {
  const auto& history = tb.converter.history();
  uint64_t first = tb.converter.history_first_cycle();
  if (history.empty() || cycle < first || cycle - first >= history.size()) return std::nullopt;
  return raw_entry(history[cycle - first][feedline]);
}

std::string entry_str(const Entry& entry) {
  char text[64];
  std::snprintf(text, sizeof text, "%08x_%08x_%08x", entry[2], entry[1], entry[0]);
  return text;
}

// Every stride-th entry against the converter's cycles from start_cycle on
unsigned check_raw(Harness& tb, const Buffer& buffer, uint64_t start_cycle, unsigned feedline, unsigned stride,
                   const std::string& what) {
  unsigned checked = 0;
  unsigned wrong = 0;
  for (unsigned n = 0; n < kEntries; n += stride) {
    std::optional<Entry> expected = converter_entry(tb, start_cycle + n, feedline);
    if (!expected) {
      tb.fail("%s: cycle %llu of entry %u was not recorded", what.c_str(),
              static_cast<unsigned long long>(start_cycle + n), n);
      return checked;
    }
    ++checked;
    bool same = buffer[n][0] == (*expected)[0] && buffer[n][1] == (*expected)[1] && buffer[n][2] == (*expected)[2];
    if (!same && ++wrong <= 8) {
      tb.fail("%s: entry %u (port cycle %llu) reads %s, expected %s", what.c_str(), n,
              static_cast<unsigned long long>(start_cycle + n), entry_str(buffer[n]).c_str(),
              entry_str(*expected).c_str());
    }
  }
  tb.check(wrong == 0, "%s: %u of %u entries differ from the converter", what.c_str(), wrong, checked);
  tb.progress("%s: %u entries checked against the converter, %u differ", what.c_str(), checked, wrong);
  return checked;
}

int64_t sign22(uint32_t value) { return static_cast<int64_t>(static_cast<int32_t>(value << 10) >> 10); }

using MixerEntries = std::vector<std::optional<model::CaptureEntry>>;

// The model keeps a few captures' worth of cycles, fewer than a read of the
// whole buffer takes, so its entries are copied out once the capture is done
MixerEntries model_entries(Harness& tb, uint64_t start_cycle) {
  MixerEntries entries;
  for (unsigned n = 0; n < kEntries; ++n) entries.push_back(tb.model.capture_entry(start_cycle + n));
  return entries;
}

// Every entry against the model's mixer output of its port cycle. Entries
// from open_first up to open_last may have none, after an NCO write that
// takes effect cleanly only at the next load.
void check_mixer(Harness& tb, const Buffer& buffer, const MixerEntries& entries, const std::string& what,
                 unsigned open_first = 0, unsigned open_last = 0) {
  unsigned wrong = 0;
  unsigned open = 0;
  unsigned tainted = 0;
  unsigned invalid = 0;
  unsigned spread = 0;
  unsigned exact = 0;
  int64_t peak = 0;
  for (unsigned n = 0; n < kEntries; ++n) {
    const std::optional<model::CaptureEntry>& expected = entries[n];
    if ((!expected || !expected->mixer_known) && n >= open_first && n < open_last) {
      ++open;
      continue;
    }
    if (!expected || !expected->mixer_known) {
      tb.fail("%s: the model has no mixer output for entry %u", what.c_str(), n);
      return;
    }
    const Entry& entry = buffer[n];
    int64_t i = sign22(entry[0] & 0x3fffff);
    int64_t q = sign22(((entry[0] >> 22) | (entry[1] << 10)) & 0x3fffff);
    bool taint = (entry[1] >> 12) & 1;
    bool valid = (entry[1] >> 13) & 1;
    bool upper_zero = (entry[1] >> 14) == 0 && entry[2] == 0;
    bool in_range = i >= expected->i_low && i <= expected->i_high && q >= expected->q_low && q <= expected->q_high;
    spread = std::max<unsigned>(spread, static_cast<unsigned>(std::max(expected->i_high - expected->i_low,
                                                                       expected->q_high - expected->q_low)));
    exact += expected->i_low == expected->i_high && expected->q_low == expected->q_high;
    peak = std::max<int64_t>({peak, std::llabs(i), std::llabs(q)});
    tainted += taint;
    invalid += !valid;
    bool same = in_range && taint == expected->taint && valid == expected->valid && upper_zero;
    if (!same && ++wrong <= 8) {
      tb.fail("%s: entry %u reads I %lld Q %lld taint %d valid %d (%s), expected I %lld to %lld Q %lld to %lld "
              "taint %d valid %d",
              what.c_str(), n, static_cast<long long>(i), static_cast<long long>(q), taint, valid,
              entry_str(entry).c_str(), static_cast<long long>(expected->i_low),
              static_cast<long long>(expected->i_high), static_cast<long long>(expected->q_low),
              static_cast<long long>(expected->q_high), expected->taint, expected->valid);
    }
  }
  tb.check(wrong == 0, "%s: %u of %u entries differ from the model", what.c_str(), wrong, kEntries);
  tb.progress("%s: %u entries checked against the model, %u differ, %u tainted, %u invalid, IQ up to %lld, "
              "%u known exactly, ranges up to %u wide",
              what.c_str(), kEntries - open, wrong, tainted, invalid, static_cast<long long>(peak), exact, spread + 1);
}

// Port cycle of entry 0 and feedline of a raw capture
struct RawCapture {
  uint64_t start_cycle;
  unsigned feedline;
};

// A capture cut short by a reset: entries below the cut hold the cut
// capture, the rest what the buffer held before
void check_cut(Harness& tb, const Buffer& buffer, RawCapture fresh_capture, RawCapture old_capture,
               uint32_t count_before, uint64_t most, const std::string& what) {
  unsigned last_new = 0;
  unsigned first_old = kEntries;
  unsigned neither = 0;
  unsigned misplaced = 0;
  for (unsigned n = 0; n < kEntries; ++n) {
    std::optional<Entry> fresh = converter_entry(tb, fresh_capture.start_cycle + n, fresh_capture.feedline);
    std::optional<Entry> old = converter_entry(tb, old_capture.start_cycle + n, old_capture.feedline);
    auto same = [&](const std::optional<Entry>& entry) {
      return entry && buffer[n][0] == (*entry)[0] && buffer[n][1] == (*entry)[1] && buffer[n][2] == (*entry)[2];
    };
    bool is_new = same(fresh);
    bool is_old = same(old);
    if (is_new && is_old) continue;
    if (!is_new && !is_old && ++neither <= 4) {
      tb.fail("%s: entry %u reads %s, neither the cut capture's %s nor the old %s", what.c_str(), n,
              entry_str(buffer[n]).c_str(), fresh ? entry_str(*fresh).c_str() : "?",
              old ? entry_str(*old).c_str() : "?");
    }
    if (is_new) {
      if (first_old < n) ++misplaced;
      last_new = n + 1;
    }
    if (is_old) first_old = std::min(first_old, n);
  }
  tb.check(neither == 0, "%s: %u entries are neither the cut capture's nor the old ones", what.c_str(), neither);
  tb.check(misplaced == 0, "%s: %u new entries lie above an old one", what.c_str(), misplaced);
  tb.check(last_new >= count_before && last_new <= most,
           "%s: new entries end at %u, COUNT was %u before the reset and at most %llu port cycles had passed",
           what.c_str(), last_new, count_before, static_cast<unsigned long long>(most));
  tb.progress("%s: %u new entries, COUNT %u before the reset", what.c_str(), last_new, count_before);
}

// STATUS and COUNT polled through a capture
struct Poll {
  TimedRead status;
  TimedRead count;
};

std::vector<Poll> watch_capture(Harness& tb, uint64_t max_cycles, const std::string& what) {
  std::vector<Poll> polls;
  uint64_t limit = tb.cycle() + max_cycles;
  while (tb.cycle() < limit) {
    Poll poll{timed_read(tb, capture_reg(KRK_CAP_STATUS)), timed_read(tb, capture_reg(KRK_CAP_COUNT))};
    polls.push_back(poll);
    if (poll.status.data & KRK_CAP_STATUS_DONE) return polls;
  }
  tb.fail("%s: no done in STATUS within %llu cycles", what.c_str(), static_cast<unsigned long long>(max_cycles));
  return polls;
}

// COUNT climbs by one entry per cycle behind the port cycle of entry 0 by
// a fixed latency, and done comes with the last entry
void check_polls(Harness& tb, const std::vector<Poll>& polls, uint64_t start_cycle, const std::string& what) {
  int64_t low = std::numeric_limits<int64_t>::min();
  int64_t high = std::numeric_limits<int64_t>::max();
  int64_t start = static_cast<int64_t>(start_cycle);
  uint32_t previous = 0;
  bool running = false;
  bool started = false;
  for (const Poll& poll : polls) {
    uint32_t status = poll.status.data;
    uint32_t count = poll.count.data;
    tb.check(poll.status.resp == Resp::Okay && poll.count.resp == Resp::Okay, "%s: STATUS or COUNT read refused",
             what.c_str());
    tb.check((status & ~7u) == 0, "%s: STATUS 0x%08x has reserved bits set", what.c_str(), status);

    // COUNT while armed is left open
    started |= (status & (KRK_CAP_STATUS_BUSY | KRK_CAP_STATUS_DONE)) != 0;
    if (!started) continue;
    tb.check(!((status & KRK_CAP_STATUS_BUSY) && (status & KRK_CAP_STATUS_DONE)), "%s: STATUS 0x%x is busy and done",
             what.c_str(), status);
    tb.check(count <= kEntries, "%s: COUNT %u above %u", what.c_str(), count, kEntries);
    tb.check(count >= previous, "%s: COUNT fell from %u to %u", what.c_str(), previous, count);
    if (status & KRK_CAP_STATUS_DONE) {
      tb.check(count == kEntries, "%s: COUNT %u after done, expected %u", what.c_str(), count, kEntries);
    }
    if (running) {
      tb.check(!(status & KRK_CAP_STATUS_ARMED), "%s: STATUS 0x%x armed after entries were written", what.c_str(),
               status);
    }
    running |= count > 0;
    previous = count;

    // COUNT(r) = clamp(r - start - latency + 1, 0, 2048) for the read cycle r
    int64_t first = static_cast<int64_t>(poll.count.first) - start + 1;
    int64_t last = static_cast<int64_t>(poll.count.last) - start + 1;
    if (count == 0) {
      low = std::max(low, first);
    } else if (count == kEntries) {
      high = std::min(high, last - static_cast<int64_t>(kEntries));
    } else {
      low = std::max(low, first - static_cast<int64_t>(count));
      high = std::min(high, last - static_cast<int64_t>(count));
    }
  }
  tb.check(low <= high, "%s: COUNT does not climb one entry per cycle (latency bounds %lld to %lld)", what.c_str(),
           static_cast<long long>(low), static_cast<long long>(high));
  tb.progress("%s: %zu polls of STATUS and COUNT, write latency %lld to %lld cycles", what.c_str(), polls.size(),
              static_cast<long long>(low), static_cast<long long>(high));
}

void expect_status(Harness& tb, uint32_t status, uint32_t count, const std::string& what) {
  tb.expect_read(capture_reg(KRK_CAP_STATUS), status, 0xffffffff, what + ": STATUS");
  tb.expect_read(capture_reg(KRK_CAP_COUNT), count, 0xffffffff, what + ": COUNT");
}

void expect_data_resp(Harness& tb, unsigned entry, Resp expected, const std::string& what) {
  uint32_t data = 0;
  tb.expect_resp(tb.read_resp(KRK_CAPTURE_ADDR(entry, 0), &data), expected, what + ": data window read");
  tb.expect_resp(tb.write_resp(KRK_CAPTURE_ADDR(entry, 1), 0x5a5a5a5a), Resp::Okay, what + ": data window write");
}

// Random codes over the whole range with overrange flags and invalid cycles,
// and every cycle listed in forced_invalid or forced_overrange
struct RawSource {
  std::mt19937_64 rng;
  std::vector<uint64_t> forced_invalid;
  std::vector<uint64_t> forced_overrange;

  void operator()(uint64_t cycle, unsigned, AdcCycle& adc) {
    for (auto& sample : adc.sample) sample = static_cast<int16_t>(static_cast<int>(rng() % 4096) - 2048);
    adc.overrange = 0;
    for (unsigned k = 0; k < 6; ++k) adc.overrange |= (rng() % 24 == 0) << k;
    adc.valid = rng() % 97 != 0;
    if (std::find(forced_invalid.begin(), forced_invalid.end(), cycle) != forced_invalid.end()) adc.valid = false;
    if (std::find(forced_overrange.begin(), forced_overrange.end(), cycle) != forced_overrange.end()) {
      adc.overrange = 0x3f;
    }
  }
};

void use_raw_source(Harness& tb, uint64_t seed, std::vector<uint64_t> invalid, std::vector<uint64_t> overrange) {
  auto source = std::make_shared<RawSource>();
  source->rng.seed(seed);
  source->forced_invalid = std::move(invalid);
  source->forced_overrange = std::move(overrange);
  tb.converter.set_source([source](uint64_t cycle, unsigned feedline, AdcCycle& adc) { (*source)(cycle, feedline, adc); });
  tb.converter.set_recording(true);
}

// Register start, then STATUS and COUNT through the capture
uint64_t register_capture(Harness& tb, uint32_t control, const std::string& what) {
  tb.write(capture_reg(KRK_CAP_CTRL), control);
  uint64_t issued = tb.cycle();
  uint64_t answered = timed_write(tb, capture_reg(KRK_CAP_CTRL), control | KRK_CAP_CTRL_START);
  std::vector<Poll> polls = watch_capture(tb, 6000, what);
  uint64_t start_ts = read_start_time(tb);
  uint64_t start_cycle = tb.cycle_of_ts(start_ts);
  tb.progress("%s: write issued in cycle %llu, answered in %llu, entry 0 holds port cycle %llu", what.c_str(),
              static_cast<unsigned long long>(issued), static_cast<unsigned long long>(answered),
              static_cast<unsigned long long>(start_cycle));
  tb.check(start_cycle + 16 >= issued && start_cycle <= answered + 16,
           "%s: START_TIME %llu (cycle %llu) is not at the start write (cycles %llu to %llu)", what.c_str(),
           static_cast<unsigned long long>(start_ts), static_cast<unsigned long long>(start_cycle),
           static_cast<unsigned long long>(issued), static_cast<unsigned long long>(answered));
  check_polls(tb, polls, start_cycle, what);
  expect_status(tb, KRK_CAP_STATUS_DONE, kEntries, what + " after done");
  return start_cycle;
}

}  // namespace

// Raw feedline, started by register
KRK_TEST(capture_raw, true) {
  // The test takes about 63,000 cycles. A tighter limit ends a hung capture
  // read within the mutant run's time limit.
  tb.set_watchdog(150000);
  align(tb);
  tb.axil.set_stall(0.1);

  // An invalid and an overranged cycle a few hundred cycles into the capture
  uint64_t base = tb.cycle() + 100;
  use_raw_source(tb, tb.rng()(), {base + 300, base + 301}, {base + 700});
  tb.tick(100);
  expect_status(tb, 0, 0, "before the capture");

  uint64_t start_cycle = register_capture(tb, source_raw(1), "raw feedline 1");
  Buffer buffer = read_buffer(tb, 1, "raw feedline 1");
  check_raw(tb, buffer, start_cycle, 1, 1, "raw feedline 1");
  tb.check(base + 300 >= start_cycle && base + 700 < start_cycle + kEntries,
           "raw feedline 1: the forced invalid and overrange cycles lie outside the capture");

  // Feedline 0 into the same buffer
  uint64_t second = register_capture(tb, source_raw(0), "raw feedline 0");
  Buffer again = read_buffer(tb, 7, "raw feedline 0");
  check_raw(tb, again, second, 0, 7, "raw feedline 0");
}

// Mixer output of one channel, started by the next acquire of another
KRK_TEST(capture_mixer, true) {
  constexpr unsigned kSource = 5;
  constexpr unsigned kTrigger = 3;
  constexpr unsigned kFeedline = feedline_of(kSource);
  constexpr unsigned kLead = 100;
  tb.set_watchdog(400000);
  setup_readout(tb, kTrigger);
  setup_readout(tb, kSource);

  // A fixed DC estimate shows that entries are taken after DC removal
  tb.converter.set_offset(kFeedline, 37.0);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_DC_VALUE), 37u << 16);
  tb.write(krk_ingress_reg(kFeedline, KRK_IN_FROZEN_RUN), 10);
  align(tb);
  tb.converter.set_recording(true);

  // Arm on the trigger channel
  uint32_t control = source_mixer(kSource, kTrigger);
  tb.write(capture_reg(KRK_CAP_CTRL), control);
  tb.write(capture_reg(KRK_CAP_CTRL), control | KRK_CAP_CTRL_ON_WINDOW);
  tb.expect_read(capture_reg(KRK_CAP_CTRL), control, 0xffffffff, "CTRL after the arm");
  expect_status(tb, KRK_CAP_STATUS_ARMED, 0, "armed");
  expect_data_resp(tb, 0, Resp::Slverr, "armed");

  // Readouts on both channels, one acquire on the trigger channel
  as::Program trigger;
  trigger << as::advance(kLead) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
          << as::halt();
  tb.load_program(kTrigger, trigger.words());
  as::Program source;
  source << as::advance(kLead + 300) << as::play(kWaveReadout, 0x4000) << as::acquire(1, kWindowLength, 0, kWindowOffset)
         << as::halt();
  tb.load_program(kSource, source.words());
  tb.qubits.set_state(kTrigger, 1);
  tb.qubits.set_state(kSource, 2);
  uint64_t start_ts = tb.ts() + 150;
  uint64_t deadline = start_ts + kLead + kWindowOffset;

  // Impairments inside the capture
  auto at = [&](uint64_t offset) { return tb.cycle_of_ts(deadline + offset); };
  tb.converter.add_overrange(kFeedline, 0x21, at(150), 3);
  tb.converter.add_valid_gap(kFeedline, at(600), 2);
  tb.converter.add_saturation(kFeedline, at(900), 2);
  tb.converter.add_frozen(kFeedline, 2, 321, at(1200), 16);
  tb.converter.add_valid_gap(kFeedline, at(2047), 1);

  tb.start_at((1u << kTrigger) | (1u << kSource), start_ts);
  tb.progress("sequencers start at timestamp %llu, acquire deadline %llu", static_cast<unsigned long long>(start_ts),
              static_cast<unsigned long long>(deadline));

  // Read the data window after the acquire has left its queue and before
  // the start point
  tb.run_until_ts(deadline - model::kAcqLead + 2);
  tb.axil.set_stall(0.0);
  TimedRead waiting = timed_read(tb, KRK_CAPTURE_ADDR(0, 0));
  tb.axil.set_stall(0.3);
  tb.check(waiting.resp == Resp::Slverr && waiting.last < tb.cycle_of_ts(deadline),
           "data window read in cycles %llu to %llu before the start point %llu answered %s, expected SLVERR",
           static_cast<unsigned long long>(waiting.first), static_cast<unsigned long long>(waiting.last),
           static_cast<unsigned long long>(tb.cycle_of_ts(deadline)), resp_name(waiting.resp));
  tb.check(tb.model.capture().waiting, "the model has no start point when the data window is read");
  std::vector<Poll> polls = watch_capture(tb, 8000, "mixer capture");
  uint64_t start_time = read_start_time(tb);
  model::CaptureView view = tb.model.capture();
  tb.check(start_time == deadline, "START_TIME %llu, expected the acquire deadline %llu",
           static_cast<unsigned long long>(start_time), static_cast<unsigned long long>(deadline));
  tb.check(view.start_exact && view.start_ts == deadline, "model start point %llu%s, expected %llu",
           static_cast<unsigned long long>(view.start_ts), view.start_exact ? "" : " (inexact)",
           static_cast<unsigned long long>(deadline));
  uint64_t start_cycle = tb.cycle_of_ts(deadline);
  check_polls(tb, polls, start_cycle, "mixer capture");
  expect_status(tb, KRK_CAP_STATUS_DONE, kEntries, "mixer capture after done");

  MixerEntries expected = model_entries(tb, start_cycle);
  Buffer buffer = read_buffer(tb, 1, "mixer capture");
  check_mixer(tb, buffer, expected, "mixer capture");

  // A timestamp load in mid-capture restarts the NCO under a tone
  tb.progress("timestamp load in mid-capture");
  tb.converter.inject(kSource, 1, tb.cycle(), 0, 3 * kEntries);
  tb.write(capture_reg(KRK_CAP_CTRL), control | KRK_CAP_CTRL_START);
  uint64_t load_start = tb.cycle_of_ts(read_start_time(tb));
  tb.tick(600);
  tb.align(kAlignValue + 1000000);
  uint64_t load_cycle = tb.model.last_load_cycle();
  tb.check(load_cycle > load_start && load_cycle < load_start + kEntries, "the load in cycle %llu missed the capture",
           static_cast<unsigned long long>(load_cycle));
  std::vector<Poll> load_polls = watch_capture(tb, 6000, "load in mid-capture");
  check_polls(tb, load_polls, load_start, "load in mid-capture");
  MixerEntries loaded = model_entries(tb, load_start);
  Buffer across = read_buffer(tb, 1, "load in mid-capture");
  check_mixer(tb, across, loaded, "load in mid-capture");
  wait_stopped(tb, (1u << kTrigger) | (1u << kSource), 4000);
  check_sequencer(tb, kTrigger, "mixer capture");
}

// Access rules, restart, arming, software reset and hardware reset
KRK_TEST(capture_rules, true) {
  tb.set_watchdog(900000);
  tb.axil.set_stall(0.1);
  tb.expect_read(capture_reg(KRK_CAP_CTRL), 0, 0xffffffff, "CTRL after reset");
  expect_status(tb, 0, 0, "after reset");
  uint32_t data = 0;
  tb.expect_resp(tb.read_resp(KRK_CAPTURE_ADDR(100, 2), &data), Resp::Okay, "idle data window read");
  tb.expect_read(KRK_CAPTURE_ADDR(100, 3), 0, 0xffffffff, "idle word 3");
  tb.expect_resp(tb.read_resp(KRK_CAPTURE_ADDR(100, 0) + 2, &data), Resp::Slverr, "unaligned data window read");
  align(tb);
  use_raw_source(tb, tb.rng()(), {}, {});

  // A completed capture to compare against
  tb.progress("reference capture");
  uint64_t first_start = register_capture(tb, source_raw(0), "reference capture");
  Buffer reference = read_buffer(tb, 1, "reference capture");
  check_raw(tb, reference, first_start, 0, 1, "reference capture");

  // Writes to the data window are answered and change nothing
  for (unsigned entry : {0u, 1000u, kEntries - 1}) {
    for (unsigned w = 0; w < 4; ++w) {
      tb.expect_resp(tb.write_resp(KRK_CAPTURE_ADDR(entry, w), 0xa5a5a5a5u ^ entry), Resp::Okay, "data window write");
      tb.expect_read(KRK_CAPTURE_ADDR(entry, w), reference[entry][w], 0xffffffff, "entry after a data window write");
    }
  }

  // Restart while busy
  tb.progress("restart while busy");
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1));
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1) | KRK_CAP_CTRL_START);
  uint64_t early_start = tb.cycle_of_ts(read_start_time(tb));
  expect_data_resp(tb, 7, Resp::Slverr, "busy");
  tb.check((tb.read(capture_reg(KRK_CAP_STATUS)) & 7) == KRK_CAP_STATUS_BUSY, "STATUS not busy in a capture");
  tb.wait_until([&] { return tb.read(capture_reg(KRK_CAP_COUNT)) >= 700; }, 3000, "COUNT to reach 700");
  uint64_t restart_start = register_capture(tb, source_raw(1), "restarted capture");
  tb.check(restart_start > early_start + 700, "restart: entry 0 holds cycle %llu, the first start held %llu",
           static_cast<unsigned long long>(restart_start), static_cast<unsigned long long>(early_start));
  Buffer restarted = read_buffer(tb, 3, "restarted capture");
  check_raw(tb, restarted, restart_start, 1, 3, "restarted capture");

  // Software reset after done: the buffer survives
  tb.progress("software reset after a capture");
  Buffer kept = read_buffer(tb, 5, "before the software reset");
  tb.write(capture_reg(KRK_CAP_CTRL), KRK_CAP_CTRL_SOFT_RESET);
  tb.expect_read(capture_reg(KRK_CAP_CTRL), KRK_CAP_CTRL_SOFT_RESET, 0xffffffff, "CTRL in software reset");
  expect_status(tb, 0, 0, "software reset after done");
  expect_data_resp(tb, 5, Resp::Slverr, "software reset");
  tb.write(capture_reg(KRK_CAP_CTRL), KRK_CAP_CTRL_SOFT_RESET | KRK_CAP_CTRL_START | source_raw(1));
  tb.tick(50);
  expect_status(tb, 0, 0, "start during software reset");
  tb.write(capture_reg(KRK_CAP_CTRL), KRK_CAP_CTRL_SOFT_RESET | KRK_CAP_CTRL_ON_WINDOW);
  expect_status(tb, 0, 0, "arm during software reset");

  // Access in the first cycle after the release
  tb.axil.set_stall(0.0);
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1));
  TimedRead after = timed_read(tb, KRK_CAPTURE_ADDR(5, 0));
  tb.check(after.resp == Resp::Okay && after.data == kept[5][0],
           "first read after the software reset: %s 0x%08x, expected OKAY 0x%08x", resp_name(after.resp), after.data,
           kept[5][0]);
  tb.axil.set_stall(0.1);
  expect_status(tb, 0, 0, "after the software reset");
  Buffer survived = read_buffer(tb, 5, "after the software reset");
  unsigned changed = 0;
  for (unsigned n = 0; n < kEntries; n += 5) changed += survived[n] != kept[n];
  tb.check(changed == 0, "software reset changed %u entries of the buffer", changed);

  // Software reset in mid-capture
  tb.progress("software reset in mid-capture");
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(0));
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(0) | KRK_CAP_CTRL_START);
  uint64_t cut_start = tb.cycle_of_ts(read_start_time(tb));
  tb.wait_until([&] { return tb.read(capture_reg(KRK_CAP_COUNT)) >= 500; }, 3000, "COUNT to reach 500");
  uint32_t count_before = tb.read(capture_reg(KRK_CAP_COUNT));
  tb.write(capture_reg(KRK_CAP_CTRL), KRK_CAP_CTRL_SOFT_RESET | source_raw(0));
  uint64_t cut_cycle = tb.cycle();
  expect_status(tb, 0, 0, "software reset in mid-capture");
  expect_data_resp(tb, 0, Resp::Slverr, "software reset in mid-capture");
  tb.tick(200);
  expect_status(tb, 0, 0, "software reset held");

  // Read STATUS in the first cycle after the release
  tb.axil.set_stall(0.0);
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(0));
  tb.expect_read(capture_reg(KRK_CAP_STATUS), 0, 0xffffffff, "STATUS in the first cycle after the release");
  tb.axil.set_stall(0.1);
  tb.tick(3000);
  expect_status(tb, 0, 0, "released without a start");

  // Entries below the cut hold the new capture and the rest the restarted one
  Buffer cut = read_buffer(tb, 1, "after the cut capture");
  check_cut(tb, cut, {cut_start, 0}, {restart_start, 1}, count_before, cut_cycle - cut_start + 1,
            "software reset in mid-capture");

  // Start in the first cycle after a release
  tb.write(capture_reg(KRK_CAP_CTRL), KRK_CAP_CTRL_SOFT_RESET);
  tb.axil.set_stall(0.0);
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1));
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1) | KRK_CAP_CTRL_START);
  tb.axil.set_stall(0.1);
  std::vector<Poll> polls = watch_capture(tb, 6000, "start after the release");
  uint64_t release_start = tb.cycle_of_ts(read_start_time(tb));
  check_polls(tb, polls, release_start, "start after the release");
  Buffer released = read_buffer(tb, 11, "start after the release");
  check_raw(tb, released, release_start, 1, 11, "start after the release");

  // Arming clears done, stops a running capture, and a refused acquire
  // still sets the start point
  tb.progress("arming");
  constexpr unsigned kTrigger = 2;
  uint32_t armed = source_raw(0) | (kTrigger << KRK_CAP_CTRL_TRIGGER_LSB);
  tb.write(capture_reg(KRK_CAP_CTRL), armed);
  tb.write(capture_reg(KRK_CAP_CTRL), armed | KRK_CAP_CTRL_ON_WINDOW);
  tb.expect_read(capture_reg(KRK_CAP_STATUS), KRK_CAP_STATUS_ARMED, 0xffffffff, "STATUS after arming a done capture");

  // Drop the arm with a software reset before the register start
  tb.write(capture_reg(KRK_CAP_CTRL), armed | KRK_CAP_CTRL_SOFT_RESET);
  tb.write(capture_reg(KRK_CAP_CTRL), armed);
  expect_status(tb, 0, 0, "arm dropped by the software reset");
  tb.write(capture_reg(KRK_CAP_CTRL), armed | KRK_CAP_CTRL_START);
  tb.wait_until([&] { return tb.read(capture_reg(KRK_CAP_COUNT)) >= 300; }, 3000, "COUNT to reach 300");
  tb.write(capture_reg(KRK_CAP_CTRL), armed | KRK_CAP_CTRL_ON_WINDOW);
  uint32_t stopped = tb.read(capture_reg(KRK_CAP_COUNT));
  tb.expect_read(capture_reg(KRK_CAP_CTRL), armed, 0xffffffff, "CTRL after the arm");
  tb.check(stopped < kEntries, "COUNT %u after arming a running capture", stopped);
  tb.progress("COUNT reads %u after arming a running capture", stopped);
  tb.expect_read(capture_reg(KRK_CAP_STATUS), KRK_CAP_STATUS_ARMED, 0xffffffff, "STATUS after arming a running capture");
  tb.tick(100);
  tb.expect_read(capture_reg(KRK_CAP_COUNT), stopped, 0xffffffff, "COUNT 100 cycles after arming");
  expect_data_resp(tb, 3, Resp::Slverr, "armed");

  as::Program refused;
  refused << as::advance(100) << as::acquire(1, 40, 0, 60) << as::halt();
  tb.load_program(kTrigger, refused.words());
  uint64_t sequence_start = start(tb, 1u << kTrigger);
  uint64_t deadline = sequence_start + 160;
  std::vector<Poll> armed_polls = watch_capture(tb, 6000, "capture on a refused acquire");
  uint64_t start_time = read_start_time(tb);
  tb.check(start_time == deadline, "refused acquire: START_TIME %llu, expected %llu",
           static_cast<unsigned long long>(start_time), static_cast<unsigned long long>(deadline));
  model::CaptureView view = tb.model.capture();
  tb.check(view.start_exact && view.start_ts == deadline, "refused acquire: model start point %llu, expected %llu",
           static_cast<unsigned long long>(view.start_ts), static_cast<unsigned long long>(deadline));
  tb.check(tb.read(krk_readout_reg(kTrigger, KRK_RO_REFUSED_COUNT)) == 1, "the acquire of length 40 was not refused");
  uint64_t armed_start = tb.cycle_of_ts(deadline);
  check_polls(tb, armed_polls, armed_start, "capture on a refused acquire");
  Buffer on_window = read_buffer(tb, 1, "capture on a refused acquire");
  check_raw(tb, on_window, armed_start, 0, 1, "capture on a refused acquire");

  check_errors(tb, "capture rules");

  // Hardware reset in mid-capture: control clears and the buffer survives
  tb.progress("hardware reset in mid-capture");
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1));
  tb.write(capture_reg(KRK_CAP_CTRL), source_raw(1) | KRK_CAP_CTRL_START);
  uint64_t reset_start = tb.cycle_of_ts(read_start_time(tb));
  tb.wait_until([&] { return tb.read(capture_reg(KRK_CAP_COUNT)) >= 400; }, 3000, "COUNT to reach 400");
  uint32_t count_at_reset = tb.read(capture_reg(KRK_CAP_COUNT));
  uint64_t reset_cycle = tb.cycle();
  tb.axil.set_stall(0.0);
  tb.reset();
  TimedRead first = timed_read(tb, KRK_CAPTURE_ADDR(0, 0));
  tb.check(first.resp == Resp::Okay, "first data read after rst_ni answered %s", resp_name(first.resp));
  tb.progress("first data read after rst_ni issued in cycle %llu, answered in %llu",
              static_cast<unsigned long long>(first.first), static_cast<unsigned long long>(first.last));
  tb.axil.set_stall(0.1);
  tb.expect_read(capture_reg(KRK_CAP_CTRL), 0, 0xffffffff, "CTRL after rst_ni");
  expect_status(tb, 0, 0, "after rst_ni");
  tb.tick(2500);
  expect_status(tb, 0, 0, "2,500 cycles after rst_ni");
  Buffer after_reset = read_buffer(tb, 1, "after rst_ni");
  check_cut(tb, after_reset, {reset_start, 1}, {armed_start, 0}, count_at_reset, reset_cycle - reset_start + 1,
            "rst_ni in mid-capture");
}

namespace {

// Loads the timestamp through SYNC_ARM so that the load shows in cycle edge,
// with no jump
void sync_load_in(Harness& tb, uint64_t edge) {
  constexpr unsigned kSyncWidth = 4;
  uint64_t value = tb.model.ts_at(edge) - kSyncWidth - 1;
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, kSyncWidth);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM);
  tb.sync.pulse(edge - kSyncWidth - 1, kSyncWidth + 1);
}

// Mixer capture of a channel whose NCO stands still, so that a DC level on
// its feedline shows in I at about 6 x 64 per code, with the sign of the
// cosine of the phase. Either a DC_VALUE write removes a DC of its own in
// mid-capture, or PHASE writes meet three sync loads: one written in
// c_L - 4 and taken, one written in c_L - 3 and not taken, and a load with
// no write that takes the second one.
void write_cycles(Harness& tb, bool dc_case) {
  constexpr unsigned kChannel = 5;
  constexpr unsigned kFeedline = feedline_of(kChannel);
  constexpr int kDc = 300;
  constexpr int64_t kStep = 6 * kDc * 32;
  constexpr uint32_t kTurned = 0x80000000u;
  constexpr uint64_t kInForce = 4;
  constexpr uint64_t kDcApplies = 3;
  const char* what = dc_case ? "DC_VALUE" : "PHASE";
  tb.set_watchdog(200000);
  tb.axil.set_stall(0.0);

  setup_readout(tb, kChannel);
  tb.write(krk_nco_reg(kChannel, KRK_NCO_FREQ), 0);
  tb.write(krk_nco_reg(kChannel, KRK_NCO_PHASE), 0);
  if (!dc_case) tb.converter.set_offset(kFeedline, kDc);
  align(tb);
  uint64_t latency = write_latency(tb, KRK_WIN_GLOBAL + KRK_SCRATCH, 0x5a5a0002);

  // Capture the channel from a register start. Entry 0 can hold a port
  // cycle from before the start write, so the source is set well ahead.
  uint32_t control = source_mixer(kChannel, 0);
  tb.write(capture_reg(KRK_CAP_CTRL), control);
  tb.tick(100);
  tb.write(capture_reg(KRK_CAP_CTRL), control | KRK_CAP_CTRL_START);
  uint64_t start_cycle = tb.cycle_of_ts(read_start_time(tb));

  // Write DC_VALUE to apply from the sample of the edge, or PHASE for
  // three loads. A load that shows in c_L takes a PHASE written in c_L - 4
  // but not one written in c_L - 3.
  const uint64_t edges[3] = {start_cycle + 600, start_cycle + 1100, start_cycle + 1600};
  if (dc_case) {
    write_accepted_in(tb, krk_ingress_reg(kFeedline, KRK_IN_DC_VALUE), static_cast<uint32_t>(kDc) << 16,
                      edges[0] - kDcApplies, latency, what);
  } else {
    const uint32_t phases[2] = {kTurned, 0};
    for (unsigned n = 0; n < 3; ++n) {
      sync_load_in(tb, edges[n]);
      if (n < 2) write_accepted_in(tb, krk_nco_reg(kChannel, KRK_NCO_PHASE), phases[n], edges[n] - kInForce + n,
                                   latency, what);
      if (tb.cycle() <= edges[n]) tb.tick(edges[n] + 1 - tb.cycle());
      tb.check(tb.model.last_load_cycle() == edges[n], "the model loads in cycle %llu, planned for %llu",
               static_cast<unsigned long long>(tb.model.last_load_cycle()),
               static_cast<unsigned long long>(edges[n]));
    }
  }
  tb.progress("%s edges from cycle %llu, capture from %llu", what, static_cast<unsigned long long>(edges[0]),
              static_cast<unsigned long long>(start_cycle));

  std::vector<Poll> polls = watch_capture(tb, 4000, what);
  check_polls(tb, polls, start_cycle, what);
  MixerEntries expected = model_entries(tb, start_cycle);
  Buffer buffer = read_buffer(tb, 1, what);
  unsigned open_first = static_cast<unsigned>(edges[1] - start_cycle) + 1;
  unsigned open_last = static_cast<unsigned>(edges[2] - start_cycle);
  check_mixer(tb, buffer, expected, what, dc_case ? 0 : open_first, dc_case ? 0 : open_last);

  // Check the edges from the entries alone: the DC step, or the sign of I
  auto i_of = [&](uint64_t cycle) { return sign22(buffer[cycle - start_cycle][0] & 0x3fffff); };
  if (dc_case) {
    int64_t into_edge = i_of(edges[0]) - i_of(edges[0] - 1);
    int64_t before_edge = i_of(edges[0] - 1) - i_of(edges[0] - 2);
    tb.check(-into_edge > kStep && std::llabs(before_edge) < kStep,
             "%s: I falls by %lld into cycle %llu and by %lld into the cycle before, expected the step at h + 3", what,
             static_cast<long long>(-into_edge), static_cast<unsigned long long>(edges[0]),
             static_cast<long long>(-before_edge));
  } else {
    tb.check(i_of(edges[0] - 1) > kStep && i_of(edges[0]) < -kStep,
             "%s: I is %lld before the first load and %lld at it, expected the turn at c_L", what,
             static_cast<long long>(i_of(edges[0] - 1)), static_cast<long long>(i_of(edges[0])));
    tb.check(i_of(edges[1]) < -kStep, "%s: I is %lld at the second load, expected the phase kept", what,
             static_cast<long long>(i_of(edges[1])));
    tb.check(i_of(edges[2]) > kStep, "%s: I is %lld at the third load, expected the phase written before it", what,
             static_cast<long long>(i_of(edges[2])));
  }
  for (unsigned n = 0; n < (dc_case ? 1 : 3); ++n) {
    tb.progress("%s: I moves from %lld to %lld into cycle %llu", what, static_cast<long long>(i_of(edges[n] - 1)),
                static_cast<long long>(i_of(edges[n])), static_cast<unsigned long long>(edges[n]));
  }
}

}  // namespace

// DC_VALUE applied from the sample of port cycle h + 3
KRK_TEST(capture_dc_write, true) { write_cycles(tb, true); }

// An NCO PHASE in force in the cycle in which a load shows
KRK_TEST(capture_phase_load, true) { write_cycles(tb, false); }

namespace {

// Integers within the table error of an ideal cosine or sine
std::vector<int64_t> table_values(long double ideal) {
  std::vector<int64_t> values;
  auto value = static_cast<int64_t>(std::ceil(ideal - model::kNcoTableError));
  for (; value <= ideal + model::kNcoTableError; ++value) values.push_back(value);
  return values;
}

int64_t reported(int64_t acc, unsigned shift) {
  int64_t value = (acc + (int64_t{1} << (shift - 1))) >> shift;
  return std::clamp<int64_t>(value, -(1 << 23), (1 << 23) - 1);
}

}  // namespace

// A still NCO on a noiseless DC level, at a phase and level where no
// allowed table value moves i or q, so that the model knows every capture
// entry and the result exactly. SI and SQ lie just below half an LSB of the
// integrator's scale, where (i + 64) >>> 7 rounds up and SI rounded at 2^17
// would round down, and the shift is small enough for the 1 added to acc_q
// in every cycle to show in Q. A run of 2^SHIFT invalid cycles inside the
// window mixes zeros and still adds that 1, which moves Q by exactly one LSB.
KRK_TEST(capture_exact, true) {
  constexpr unsigned kChannel = 6;
  constexpr unsigned kFeedline = feedline_of(kChannel);
  constexpr int64_t kLevel = 24;
  constexpr uint32_t kPhase = 0xe0000000u;
  constexpr unsigned kShift = 5;
  constexpr unsigned kLead = 100;
  constexpr unsigned kGap = 40;
  constexpr unsigned kGapLength = 1u << kShift;
  const std::string what = "exact capture";
  tb.set_watchdog(200000);

  tb.converter.set_noise(0.0);
  tb.converter.set_offset(kFeedline, static_cast<double>(kLevel));
  ChannelSetup setup;
  setup.feedline = kFeedline;
  setup.phase = kPhase;
  setup.shift = kShift;
  tb.setup_channel(kChannel, setup);

  // Draw weights whose products keep fractions, wi positive and wq negative
  std::vector<std::complex<int>> weights;
  for (unsigned n = 0; n < kWindowLength; ++n) {
    int wi = 20 + static_cast<int>(tb.rng()() % 81);
    int wq = -20 - static_cast<int>(tb.rng()() % 81);
    weights.emplace_back(wi, wq);
  }
  tb.write_weights(kChannel, 0, weights);
  align(tb);

  // Find i and q, and SI and SQ rounded at 2^17, under every allowed table value
  std::set<int64_t> i_values;
  std::set<int64_t> q_values;
  std::set<int64_t> i_coarse;
  std::set<int64_t> q_coarse;
  constexpr int64_t kSum = 6 * kLevel;
  for (int64_t value : table_values(model::nco_cos(kPhase))) {
    i_values.insert((kSum * value + 512) >> 10);
    i_coarse.insert((kSum * value + (1 << 16)) >> 17);
  }
  for (int64_t value : table_values(model::nco_sin(kPhase))) {
    q_values.insert((-kSum * value + 512) >> 10);
    q_coarse.insert((-kSum * value + (1 << 16)) >> 17);
  }
  bool fixed = i_values.size() == 1 && q_values.size() == 1 && i_coarse.size() == 1 && q_coarse.size() == 1;
  tb.check(fixed, "%s: the table error moves i, q or their values rounded at 2^17", what.c_str());
  if (!fixed) return;
  int64_t i = *i_values.begin();
  int64_t q = *q_values.begin();
  int64_t entry_i = (i + 64) >> 7;
  int64_t entry_q = (q + 64) >> 7;
  int64_t coarse_i = *i_coarse.begin();
  int64_t coarse_q = *q_coarse.begin();
  tb.check(entry_i != coarse_i && entry_q != coarse_q, "%s: the entries equal SI and SQ rounded at 2^17",
           what.c_str());
  tb.progress("%s: i %lld and q %lld give entries I %lld Q %lld, SI and SQ rounded at 2^17 give %lld and %lld",
              what.c_str(), static_cast<long long>(i), static_cast<long long>(q), static_cast<long long>(entry_i),
              static_cast<long long>(entry_q), static_cast<long long>(coarse_i), static_cast<long long>(coarse_q));

  // Integrate as specified, and from SI and SQ rounded at 2^17
  int64_t acc_i = 0;
  int64_t acc_q = 0;
  int64_t coarse_acc_i = 0;
  int64_t coarse_acc_q = 0;
  for (unsigned n = 0; n < kWindowLength; ++n) {
    acc_q += 1;
    coarse_acc_q += 1;
    if (n >= kGap && n < kGap + kGapLength) continue;
    int64_t wi = weights[n].real();
    int64_t wq = weights[n].imag();
    acc_i += ((i * wi) >> 7) - ((q * wq) >> 7);
    acc_q += ((i * wq) >> 7) + ((q * wi) >> 7);
    coarse_acc_i += coarse_i * wi - coarse_q * wq;
    coarse_acc_q += coarse_i * wq + coarse_q * wi;
  }
  int64_t expected_i = reported(acc_i, kShift);
  int64_t expected_q = reported(acc_q, kShift);
  int64_t without_one = reported(acc_q - kWindowLength, kShift);
  int64_t valid_only = reported(acc_q - kGapLength, kShift);
  int64_t rounded_i = reported(coarse_acc_i, kShift);
  int64_t rounded_q = reported(coarse_acc_q, kShift);
  tb.check(std::llabs(expected_i) < (1 << 23) - 1 && std::llabs(expected_q) < (1 << 23) - 1,
           "%s: the expected IQ (%lld, %lld) clips", what.c_str(), static_cast<long long>(expected_i),
           static_cast<long long>(expected_q));
  tb.check(without_one != expected_q && valid_only != expected_q && (rounded_i != expected_i || rounded_q != expected_q),
           "%s: the window does not tell the faults apart", what.c_str());
  tb.progress("%s: expected IQ (%lld, %lld), Q %lld without the 1 of acc_q and %lld with it in valid cycles alone, "
              "(%lld, %lld) from SI and SQ rounded at 2^17",
              what.c_str(), static_cast<long long>(expected_i), static_cast<long long>(expected_q),
              static_cast<long long>(without_one), static_cast<long long>(valid_only),
              static_cast<long long>(rounded_i), static_cast<long long>(rounded_q));

  // Capture the channel from its own window
  uint32_t control = source_mixer(kChannel, kChannel);
  tb.write(capture_reg(KRK_CAP_CTRL), control);
  tb.write(capture_reg(KRK_CAP_CTRL), control | KRK_CAP_CTRL_ON_WINDOW);
  as::Program program;
  program << as::advance(kLead) << as::acquire(1, kWindowLength, 0, kWindowOffset) << as::halt();
  tb.load_program(kChannel, program.words());
  uint64_t start_ts = tb.ts() + 150;
  uint64_t deadline = start_ts + kLead + kWindowOffset;
  tb.converter.add_valid_gap(kFeedline, tb.cycle_of_ts(deadline + kGap), kGapLength);
  tb.start_at(1u << kChannel, start_ts);
  std::vector<Poll> polls = watch_capture(tb, 8000, what);
  uint64_t start_time = read_start_time(tb);
  tb.check(start_time == deadline, "%s: START_TIME %llu, expected the acquire deadline %llu", what.c_str(),
           static_cast<unsigned long long>(start_time), static_cast<unsigned long long>(deadline));
  uint64_t start_cycle = tb.cycle_of_ts(deadline);
  check_polls(tb, polls, start_cycle, what);
  MixerEntries expected = model_entries(tb, start_cycle);
  Buffer buffer = read_buffer(tb, 1, what);
  check_mixer(tb, buffer, expected, what);

  // Check every entry against the values found here
  unsigned other = 0;
  for (unsigned n = 0; n < kEntries; ++n) {
    bool gap = n >= kGap && n < kGap + kGapLength;
    int64_t got_i = sign22(buffer[n][0] & 0x3fffff);
    int64_t got_q = sign22(((buffer[n][0] >> 22) | (buffer[n][1] << 10)) & 0x3fffff);
    other += got_i != (gap ? 0 : entry_i) || got_q != (gap ? 0 : entry_q);
  }
  tb.check(other == 0, "%s: %u of %u entries differ from I %lld Q %lld, or zero in the invalid cycles", what.c_str(),
           other, kEntries, static_cast<long long>(entry_i), static_cast<long long>(entry_q));

  // Check the result against the values found here and against the model
  wait_stopped(tb, 1u << kChannel, 4000);
  ResultRecord record = tb.read_last_result(kChannel);
  tb.check(record.type == RECORD_RESULT && record.i == expected_i && record.q == expected_q &&
               (record.flags & FLAG_INVALID),
           "%s: LAST_RESULT is %s, expected IQ (%lld, %lld) and the invalid flag", what.c_str(), record.str().c_str(),
           static_cast<long long>(expected_i), static_cast<long long>(expected_q));
  std::optional<model::Result> predicted = tb.model.last_result(kChannel);
  tb.check(predicted && predicted->iq_checked && predicted->iq_tolerance == 0 && predicted->i == expected_i &&
               predicted->q == expected_q,
           "%s: the model expects %s", what.c_str(), predicted ? predicted->str().c_str() : "no result");
  check_last_result(tb, kChannel, what);
  check_errors(tb, what);
  tb.progress("%s: LAST_RESULT %s", what.c_str(), record.str().c_str());
}

// Both capture windows are absent from the drive-only chip
KRK_TEST(capture_drive, false) {
  tb.set_watchdog(20000);
  tb.check(!kFullBuild, "capture_drive runs on the drive-only build");
  const uint32_t addresses[] = {capture_reg(KRK_CAP_CTRL),       capture_reg(KRK_CAP_STATUS),
                                capture_reg(KRK_CAP_START_TIME_LO), capture_reg(KRK_CAP_COUNT),
                                KRK_CAPTURE_ADDR(0, 0),             KRK_CAPTURE_ADDR(kEntries - 1, 3)};
  for (uint32_t addr : addresses) {
    uint32_t data = 0;
    Resp read = tb.read_resp(addr, &data);
    tb.check(read == Resp::Decerr, "read of 0x%06x answered %s, expected DECERR", addr, resp_name(read));
    Resp write = tb.write_resp(addr, KRK_CAP_CTRL_START);
    tb.check(write == Resp::Decerr, "write of 0x%06x answered %s, expected DECERR", addr, resp_name(write));
  }
  tb.progress("%zu capture addresses answered DECERR", sizeof addresses / sizeof addresses[0]);
}

}  // namespace krk::tests
