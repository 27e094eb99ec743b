// Capture started by the write that selects its source

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "common.h"

namespace krk::tests {
namespace {

using Entry = std::array<uint32_t, 3>;

constexpr unsigned kEntries = KRK_CAP_ENTRIES;
constexpr unsigned kMixerChannel = 5;
constexpr unsigned kShownEntries = 3;
constexpr unsigned kReportedMisses = 8;

uint32_t capture_reg(uint32_t offset) { return KRK_WIN_CAPTURE + offset; }

struct Source {
  bool mixer = false;
  unsigned index = 0;
  uint32_t control() const {
    return (mixer ? KRK_CAP_CTRL_SOURCE_CHANNEL : 0) | (index << KRK_CAP_CTRL_SELECT_LSB);
  }
  std::string str() const {
    return (mixer ? "mixer channel " : "raw feedline ") + std::to_string(index);
  }
};

std::string entry_str(const Entry& entry) {
  char text[40];
  std::snprintf(text, sizeof text, "%08x_%08x_%08x", entry[2], entry[1], entry[0]);
  return text;
}

// Uniform codes on every lane, drawn apart for each feedline, with a few
// overranged lanes and invalid cycles
void use_noise(Harness& tb, uint64_t seed) {
  auto rng = std::make_shared<std::mt19937_64>(seed);
  tb.converter.set_source([rng](uint64_t, unsigned, AdcCycle& adc) {
    for (auto& sample : adc.sample) sample = static_cast<int16_t>(static_cast<int>((*rng)() % 4096) - 2048);
    adc.overrange = 0;
    for (unsigned k = 0; k < 6; ++k) adc.overrange |= ((*rng)() % 32 == 0) << k;
    adc.valid = (*rng)() % 101 != 0;
  });
  tb.converter.set_recording(true);
}

// Raw entry of a feedline's port cycle, from the converter's own record
std::optional<Entry> converter_entry(Harness& tb, uint64_t cycle, unsigned feedline) {
  const auto& history = tb.converter.history();
  uint64_t first = tb.converter.history_first_cycle();
  if (history.empty() || cycle < first || cycle - first >= history.size()) return std::nullopt;
  const AdcCycle& adc = history[cycle - first][feedline];
  Entry entry{};
  if (!adc.valid) return entry;
  unsigned __int128 bits = 0;
  for (unsigned k = 0; k < 6; ++k) {
    bits |= static_cast<unsigned __int128>(static_cast<uint16_t>(adc.sample[k]) & 0xfff) << KRK_CAP_RAW_SAMPLE_LSB(k);
    bits |= static_cast<unsigned __int128>((adc.overrange >> k) & 1) << KRK_CAP_RAW_OVERRANGE_LSB(k);
  }
  for (unsigned w = 0; w < 3; ++w) entry[w] = static_cast<uint32_t>(bits >> (32 * w));
  return entry;
}

// A mixer entry is zero above its valid bit, where a raw entry holds
// samples and overrange flags
bool mixer_shaped(const Entry& entry) { return (entry[1] >> 14) == 0 && entry[2] == 0; }

int64_t sign22(uint32_t value) { return static_cast<int64_t>(static_cast<int32_t>(value << 10) >> 10); }

// Whether an entry holds the model's mixer output within its ranges
bool mixer_matches(const Entry& entry, const model::CaptureEntry& expected) {
  int64_t i = sign22(entry[0] & 0x3fffff);
  int64_t q = sign22(((entry[0] >> 22) | (entry[1] << 10)) & 0x3fffff);
  bool taint = (entry[1] >> 12) & 1;
  bool valid = (entry[1] >> 13) & 1;
  bool in_range = i >= expected.i_low && i <= expected.i_high && q >= expected.q_low && q <= expected.q_high;
  return in_range && taint == expected.taint && valid == expected.valid && mixer_shaped(entry);
}

std::string mixer_str(const model::CaptureEntry& expected) {
  char text[128];
  std::snprintf(text, sizeof text, "I %lld to %lld Q %lld to %lld taint %d valid %d",
                static_cast<long long>(expected.i_low), static_cast<long long>(expected.i_high),
                static_cast<long long>(expected.q_low), static_cast<long long>(expected.q_high), expected.taint,
                expected.valid);
  return text;
}

// What an entry of a source should read: the converter's cycle for a raw
// feedline and the model's mixer output for a channel
struct Expected {
  std::optional<Entry> raw;
  std::optional<model::CaptureEntry> model;
};

bool matches(const Source& source, const Entry& entry, const Expected& expected) {
  if (!expected.model) return false;
  if (source.mixer) return expected.model->mixer_known && mixer_matches(entry, *expected.model);
  if (!expected.raw) return false;
  Entry words{expected.model->raw[0], expected.model->raw[1], expected.model->raw[2]};
  return entry == *expected.raw && entry == words;
}

std::string expected_str(const Source& source, const Expected& expected) {
  if (!expected.model) return "nothing the model kept";
  if (source.mixer) return mixer_str(*expected.model);
  return expected.raw ? entry_str(*expected.raw) : "a cycle the converter did not record";
}

uint64_t read_start_time(Harness& tb) {
  uint64_t low = tb.read(capture_reg(KRK_CAP_START_TIME_LO));
  uint64_t high = tb.read(capture_reg(KRK_CAP_START_TIME_HI));
  return low | (high << 32);
}

// One write selects the source and starts the capture. Every entry, entry 0
// included, must hold the new source, and none the one it replaced.
void capture_in_one_write(Harness& tb, const Source& previous, const Source& source) {
  std::string what = source.str() + " after " + previous.str();
  tb.progress("%s: CTRL 0x%03x in one write", what.c_str(), source.control() | KRK_CAP_CTRL_START);

  // Start and wait for done
  uint64_t issued = tb.cycle();
  tb.write(capture_reg(KRK_CAP_CTRL), source.control() | KRK_CAP_CTRL_START);
  uint64_t accepted = tb.last_write_accept();
  tb.wait_until([&] { return (tb.read(capture_reg(KRK_CAP_STATUS)) & KRK_CAP_STATUS_DONE) != 0; }, 4000,
                "capture done");
  tb.expect_read(capture_reg(KRK_CAP_CTRL), source.control(), 0xffffffff, what + ": CTRL");
  tb.expect_read(capture_reg(KRK_CAP_COUNT), kEntries, 0xffffffff, what + ": COUNT");
  uint64_t start_ts = read_start_time(tb);
  uint64_t start_cycle = tb.cycle_of_ts(start_ts);
  tb.progress("%s: write issued in cycle %llu and accepted in %llu, START_TIME %llu is port cycle %llu",
              what.c_str(), static_cast<unsigned long long>(issued), static_cast<unsigned long long>(accepted),
              static_cast<unsigned long long>(start_ts), static_cast<unsigned long long>(start_cycle));
  tb.check(start_cycle + 16 >= accepted && start_cycle <= accepted + 16,
           "%s: START_TIME is port cycle %llu, not near the start write accepted in %llu", what.c_str(),
           static_cast<unsigned long long>(start_cycle), static_cast<unsigned long long>(accepted));

  // Copy what each entry should hold, for the new source and the old one,
  // before the model forgets the cycles
  std::vector<Expected> expected(kEntries);
  for (unsigned n = 0; n < kEntries; ++n) {
    uint64_t cycle = start_cycle + n;
    if (!source.mixer) expected[n].raw = converter_entry(tb, cycle, source.index);
    expected[n].model = tb.model.capture_entry(cycle);
  }
  std::vector<std::optional<Entry>> old_raw(kShownEntries);
  for (unsigned n = 0; n < kShownEntries && !previous.mixer; ++n) {
    old_raw[n] = converter_entry(tb, start_cycle + n, previous.index);
  }

  // Read every entry
  std::vector<Entry> buffer(kEntries);
  for (unsigned n = 0; n < kEntries; ++n) {
    for (unsigned w = 0; w < 3; ++w) buffer[n][w] = tb.read(KRK_CAPTURE_ADDR(n, w));
  }

  // Show the first entries, and which source they hold
  for (unsigned n = 0; n < kShownEntries; ++n) {
    bool fresh = matches(source, buffer[n], expected[n]);
    bool stale = previous.mixer ? !fresh && mixer_shaped(buffer[n]) : old_raw[n] && buffer[n] == *old_raw[n];
    tb.progress("%s: entry %u (port cycle %llu) reads %s, %s", what.c_str(), n,
                static_cast<unsigned long long>(start_cycle + n), entry_str(buffer[n]).c_str(),
                fresh ? "the new source" : stale ? "the source before the write" : "neither source");
    tb.check(fresh, "%s: entry %u (port cycle %llu) reads %s%s, expected %s of %s", what.c_str(), n,
             static_cast<unsigned long long>(start_cycle + n), entry_str(buffer[n]).c_str(),
             stale ? ", the source before the write" : "", expected_str(source, expected[n]).c_str(),
             source.str().c_str());
  }

  // Every entry against the converter or the model
  unsigned wrong = 0;
  for (unsigned n = kShownEntries; n < kEntries; ++n) {
    if (matches(source, buffer[n], expected[n])) continue;
    if (++wrong <= kReportedMisses) {
      tb.fail("%s: entry %u (port cycle %llu) reads %s, expected %s", what.c_str(), n,
              static_cast<unsigned long long>(start_cycle + n), entry_str(buffer[n]).c_str(),
              expected_str(source, expected[n]).c_str());
    }
  }
  tb.check(wrong == 0, "%s: %u of entries %u to %u differ", what.c_str(), wrong, kShownEntries, kEntries - 1);
  tb.progress("%s: %u entries checked against the %s, %u of entries %u to %u differ", what.c_str(), kEntries,
              source.mixer ? "model" : "converter and the model", wrong, kShownEntries, kEntries - 1);
}

}  // namespace

// Raw to raw from reset, raw to raw back, raw to mixer and mixer to raw,
// each in the write that starts the capture
KRK_TEST(capture_source_start, true) {
  tb.set_watchdog(800000);
  setup_readout(tb, kMixerChannel);
  align(tb);
  use_noise(tb, tb.rng()());
  tb.expect_read(capture_reg(KRK_CAP_CTRL), 0, 0xffffffff, "CTRL after reset");
  tb.tick(100);

  const std::vector<Source> sources = {{false, 0}, {false, 1}, {false, 0}, {true, kMixerChannel}, {false, 0}};
  for (size_t n = 1; n < sources.size(); ++n) capture_in_one_write(tb, sources[n - 1], sources[n]);
  check_errors(tb, "captures started by the source write");
}

}  // namespace krk::tests
