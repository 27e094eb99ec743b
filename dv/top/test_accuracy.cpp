// Readout accuracy run on generated traces

#include <algorithm>
#include <array>
#include <complex>
#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "asm.h"
#include "harness.h"
#include "ring.h"
#include "verilated.h"

namespace krk {
namespace {

namespace as = assembler;

// Serials a 4-bit ACQUIRE field names, used in turn
constexpr unsigned kSerials = 16;
constexpr uint64_t kAlignValue = 1000000;
constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;
// Cursor advance before the first ACQUIRE, so that every acquire is pushed
// well ahead of its queue's lead
constexpr unsigned kStartAdvance = 256;
// Cycles after the last window sample at which a round is done
constexpr unsigned kReadDelay = 24;

struct ChannelPlan {
  bool used = false;
  ChannelSetup setup;
  std::vector<std::complex<int>> weights;
};

struct Plan {
  unsigned rounds = 0;
  unsigned period = 0;
  unsigned length = 0;
  unsigned first = 0;
  unsigned background = 0;
  uint64_t cycles = 0;
  std::array<int32_t, kFeedlines> dc_value{};
  unsigned frozen_run = 0;
  std::array<ChannelPlan, kChannels> channels;
};

bool read_plan(const std::string& path, Plan& plan, std::string& error) {
  std::ifstream stream(path);
  if (!stream) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(stream, line)) {
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key) || key[0] == '#') continue;
    if (key == "rounds") {
      fields >> plan.rounds;
    } else if (key == "period") {
      fields >> plan.period;
    } else if (key == "length") {
      fields >> plan.length;
    } else if (key == "first") {
      fields >> plan.first;
    } else if (key == "background") {
      fields >> plan.background;
    } else if (key == "cycles") {
      fields >> plan.cycles;
    } else if (key == "frozen_run") {
      fields >> plan.frozen_run;
    } else if (key == "dc_value") {
      unsigned feedline = 0;
      fields >> feedline;
      if (feedline < kFeedlines) fields >> plan.dc_value[feedline];
    } else if (key == "channel") {
      unsigned index = kChannels;
      int m00 = 0, m01 = 0, m10 = 0, m11 = 0;
      fields >> index;
      if (index >= kChannels) {
        error = "channel index out of range: " + line;
        return false;
      }
      ChannelSetup& channel = plan.channels[index].setup;
      fields >> channel.feedline >> channel.frequency >> channel.phase >> channel.shift >> m00 >> m01 >> m10 >> m11 >>
          channel.threshold0 >> channel.threshold1 >> channel.margin;
      channel.m00 = static_cast<int16_t>(m00);
      channel.m01 = static_cast<int16_t>(m01);
      channel.m10 = static_cast<int16_t>(m10);
      channel.m11 = static_cast<int16_t>(m11);
      plan.channels[index].used = true;
    } else if (key == "weights") {
      unsigned index = kChannels;
      fields >> index;
      if (index >= kChannels) {
        error = "weight channel out of range: " + line;
        return false;
      }
      int wi = 0;
      int wq = 0;
      while (fields >> wi >> wq) plan.channels[index].weights.emplace_back(wi, wq);
    } else {
      error = "unknown plan line: " + line;
      return false;
    }
    if (fields.fail() && !fields.eof()) {
      error = "malformed plan line: " + line;
      return false;
    }
  }
  if (plan.rounds == 0 || plan.length == 0 || plan.period < plan.length || plan.background == 0 ||
      plan.cycles < plan.first + uint64_t{plan.rounds - 1} * plan.period + plan.length) {
    error = "plan lacks rounds, period, length, background or cycles";
    return false;
  }
  for (unsigned c = 0; c < kChannels; ++c) {
    const ChannelPlan& channel = plan.channels[c];
    if (channel.used && channel.weights.size() != plan.length) {
      error = "channel " + std::to_string(c) + " has " + std::to_string(channel.weights.size()) + " weights";
      return false;
    }
  }
  return true;
}

bool read_samples(const std::string& path, uint64_t cycles, std::vector<int16_t>& samples, std::string& error) {
  std::ifstream stream(path, std::ios::binary);
  if (!stream) {
    error = "cannot open " + path;
    return false;
  }
  samples.resize(cycles * kFeedlines * kLanes);
  stream.read(reinterpret_cast<char*>(samples.data()), static_cast<std::streamsize>(samples.size() * 2));
  if (static_cast<size_t>(stream.gcount()) != samples.size() * 2) {
    error = path + " holds fewer than " + std::to_string(cycles) + " cycles";
    return false;
  }
  return true;
}

// One ACQUIRE every period cycles, serials 0 to 15 in turn
as::Program acquire_program(const Plan& plan) {
  as::Program p;
  unsigned groups = plan.rounds / kSerials;
  unsigned rest = plan.rounds % kSerials;
  p << as::advance(kStartAdvance);
  if (groups > 0) {
    p << as::li(1, groups);
    p.label("group");
    for (unsigned serial = 0; serial < kSerials; ++serial) {
      p << as::acquire(serial, plan.length, 0, 0) << as::advance(plan.period);
    }
    p.emit(as::dbnz(1, 0), "group");
  }
  for (unsigned serial = 0; serial < rest; ++serial) {
    p << as::acquire(serial, plan.length, 0, 0) << as::advance(plan.period);
  }
  p << as::halt();
  return p;
}

}  // namespace

KRK_TEST(accuracy, true) {
  // Plan and samples from the trace generator
  const char* argument = Verilated::threadContextp()->commandArgsPlusMatch("accuracy=");
  std::string directory = argument && *argument ? std::string(argument).substr(10) : "";
  if (directory.empty()) {
    tb.fail("no trace directory: run with +accuracy=DIR, as dv/py/accuracy.py does");
    return;
  }
  Plan plan;
  std::string error;
  std::vector<int16_t> samples;
  if (!read_plan(directory + "/plan.txt", plan, error) ||
      !read_samples(directory + "/samples.bin", plan.cycles, samples, error)) {
    tb.fail("%s", error.c_str());
    return;
  }
  std::FILE* output = std::fopen((directory + "/hardware.txt").c_str(), "w");
  if (!output) {
    tb.fail("cannot write %s/hardware.txt", directory.c_str());
    return;
  }
  uint32_t mask = 0;
  for (unsigned c = 0; c < kChannels; ++c) mask |= plan.channels[c].used ? 1u << c : 0;
  tb.progress("%u rounds on channels 0x%04x, windows of %u cycles every %u", plan.rounds, mask, plan.length,
              plan.period);
  size_t weights = 0;
  for (const ChannelPlan& channel : plan.channels) weights += channel.weights.size();
  tb.set_watchdog(100000 + 10 * weights);

  // Drive the trace from the load cycle on, and noise from its head before
  bool started = false;
  uint64_t origin = 0;
  tb.converter.set_noise(0.0);
  tb.converter.set_source([&](uint64_t cycle, unsigned feedline, AdcCycle& adc) {
    uint64_t row = started && cycle >= origin && cycle - origin < plan.cycles ? cycle - origin
                                                                              : cycle % plan.background;
    adc.valid = true;
    adc.overrange = 0;
    for (unsigned k = 0; k < kLanes; ++k) adc.sample[k] = samples[(row * kFeedlines + feedline) * kLanes + k];
  });

  // Every result comes from the ring, so the register bus keeps its random
  // stalls
  RingReader* ring = tb.default_ring();
  if (!ring) {
    tb.fail("the accuracy run needs the default ring");
    tb.converter.set_source(nullptr);
    std::fclose(output);
    return;
  }
  std::map<std::pair<unsigned, uint64_t>, ResultRecord> on_ring;
  ring->on_record([&](const std::array<uint32_t, 4>& words) {
    uint32_t raw[4] = {words[0], words[1], words[2], words[3]};
    ResultRecord record = decode_result(raw);
    if (record.type == RECORD_RESULT) on_ring[{record.channel, record.open_time & kOpenMask}] = record;
  });

  // Fixed DC estimates, channels and weights
  for (unsigned f = 0; f < kFeedlines; ++f) {
    tb.write(krk_ingress_reg(f, KRK_IN_DC_VALUE), static_cast<uint32_t>(plan.dc_value[f]));
    tb.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), plan.frozen_run);
  }
  for (unsigned c = 0; c < kChannels; ++c) {
    if (!plan.channels[c].used) continue;
    tb.setup_channel(c, plan.channels[c].setup);
    tb.write_weights(c, 0, plan.channels[c].weights);
  }
  tb.progress("channels and %zu weights loaded", weights);

  // Programs, then the load that starts every NCO at its phase offset
  as::Program program = acquire_program(plan);
  for (unsigned s = 0; s < kSequencers; ++s) {
    if (!((mask >> s) & 1)) continue;
    tb.load_program(s, program.words());
    tb.write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
  }
  tb.align(kAlignValue);
  tb.set_watchdog(100000 + plan.first + uint64_t{plan.rounds} * plan.period);
  origin = tb.model.last_load_cycle();
  started = true;
  uint64_t origin_ts = tb.model.ts_at(origin);
  tb.start_at(mask, origin_ts + plan.first - kStartAdvance);
  std::fprintf(output, "origin %llu\n", static_cast<unsigned long long>(origin_ts));

  // Run every round, then wait for the last records to reach the ring
  unsigned channels = static_cast<unsigned>(__builtin_popcount(mask));
  size_t wanted = size_t{plan.rounds} * channels;
  unsigned report_every = std::max(1u, plan.rounds / 10);
  for (unsigned round = 0; round < plan.rounds; ++round) {
    uint64_t open = origin_ts + plan.first + uint64_t{round} * plan.period;
    tb.run_until_ts(open + plan.length - 1 + kReadDelay);
    if ((round + 1) % report_every == 0 || round + 1 == plan.rounds) {
      tb.progress("round %u of %u done, %zu records on the ring", round + 1, plan.rounds, on_ring.size());
    }
  }
  tb.wait_until([&] { return on_ring.size() >= wanted; }, 20000, "the last records on the ring");

  // Predictions of the transaction-level model, by channel and opening time
  std::map<std::pair<unsigned, uint64_t>, model::Result> predicted;
  for (const model::Result& result : tb.model.take_results()) {
    predicted[{result.channel, result.open_time & kOpenMask}] = result;
  }

  uint64_t model_mismatches = 0;
  double widest_tolerance = 0;
  for (unsigned round = 0; round < plan.rounds; ++round) {
    uint64_t open = origin_ts + plan.first + uint64_t{round} * plan.period;
    for (unsigned c = 0; c < kChannels; ++c) {
      if (!((mask >> c) & 1)) continue;
      auto taken = on_ring.find({c, open & kOpenMask});
      if (taken == on_ring.end()) {
        tb.fail("round %u: no record of channel %u opened at %llu on the ring", round, c,
                static_cast<unsigned long long>(open));
        continue;
      }
      const ResultRecord& record = taken->second;
      std::fprintf(output, "result %u %u %u %u %u %u 0x%03x %u %lld %d %d\n", round, c, record.type, record.channel,
                   record.serial, record.state, record.flags, record.epoch,
                   static_cast<long long>((record.open_time - origin_ts) & kOpenMask), record.i, record.q);
      tb.check(record.serial == round % kSerials, "round %u: channel %u record is %s, expected serial %u", round, c,
               record.str().c_str(), round % kSerials);

      // Cross-check against the transaction-level model as well
      auto found = predicted.find({c, open & kOpenMask});
      std::string why;
      if (found == predicted.end()) {
        ++model_mismatches;
        tb.fail("round %u: the model predicts no result of channel %u opened at %llu", round, c,
                static_cast<unsigned long long>(open));
      } else {
        widest_tolerance = std::max(widest_tolerance, found->second.iq_tolerance);
        if (!tb.scoreboard.compare(record, found->second, &why)) {
          ++model_mismatches;
          tb.fail("round %u: channel %u is %s, the model expects %s (%s)", round, c, record.str().c_str(),
                  found->second.str().c_str(), why.c_str());
        }
        predicted.erase(found);
      }
    }
  }
  tb.check(on_ring.size() == wanted, "%zu local records on the ring, expected %zu", on_ring.size(), wanted);
  ring->on_record(nullptr);

  // Every window yielded one result, and nothing else went wrong
  for (unsigned c = 0; c < kChannels; ++c) {
    if (!((mask >> c) & 1)) continue;
    uint32_t results = tb.result_count(c);
    uint32_t refused = tb.read(krk_readout_reg(c, KRK_RO_REFUSED_COUNT));
    uint32_t late = tb.read(krk_seq_reg(c, KRK_SQ_AQ_LATE_COUNT));
    unsigned state = tb.sequencer_state(c);
    std::fprintf(output, "count %u %u %u %u\n", c, results, refused, late);
    tb.check(results == plan.rounds && refused == 0 && late == 0,
             "channel %u: RESULT_COUNT %u, REFUSED_COUNT %u, AQ_LATE_COUNT %u, expected %u, 0 and 0", c, results,
             refused, late, plan.rounds);
    tb.check(state == KRK_SEQ_DONE, "sequencer %u ends in state %u, expected done", c, state);
  }
  const std::pair<uint32_t, const char*> counters[] = {{KRK_IN_OVERRANGE_COUNT, "OVERRANGE_COUNT"},
                                                       {KRK_IN_FULLSCALE_COUNT, "FULLSCALE_COUNT"},
                                                       {KRK_IN_FROZEN_COUNT, "FROZEN_COUNT"},
                                                       {KRK_IN_INVALID_COUNT, "INVALID_COUNT"}};
  for (unsigned f = 0; f < kFeedlines; ++f) {
    for (const auto& [offset, name] : counters) {
      tb.expect_read(krk_ingress_reg(f, offset), 0, 0xffffffff, "feedline " + std::to_string(f) + " " + name);
    }
  }
  tb.expect_read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT, 0, 0xffffffff, "ERROR_COUNT");

  // Match the whole ring while the trace, which lives in this scope, still
  // drives the converter
  tb.close_default_ring();
  tb.converter.set_source(nullptr);
  std::fprintf(output, "model_mismatches %llu\n", static_cast<unsigned long long>(model_mismatches));
  std::fprintf(output, "end\n");
  std::fclose(output);
  tb.progress("all rounds read, %llu disagreements with the transaction-level model, IQ tolerances up to %.0f LSB",
              static_cast<unsigned long long>(model_mismatches), widest_tolerance);
}

}  // namespace krk
