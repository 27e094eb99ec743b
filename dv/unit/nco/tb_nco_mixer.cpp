// NCO and mixer bank directed test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_set>

#include "Vkrk_nco_mixer.h"
#include "nco_model.h"
#include "tb_bits.h"
#include "verilated.h"
#include "verilated_cov.h"

// Size select, as in the RTL
#ifndef KRK_QUBITS
#define KRK_QUBITS 16
#endif

namespace {

constexpr int kChannels = KRK_QUBITS;
constexpr int kFeedlines = kChannels > 16 ? 3 : 2;
constexpr uint32_t kFeedlineField = kFeedlines > 2 ? 3u : 1u;
constexpr int kLanes = 6;
constexpr int kIngressWidth = 13;
constexpr int kSampleMax = 4095;
constexpr int kMixWidth = 29;
constexpr int kIngressLatency = 2;
constexpr int kMixerLatency = 4;
constexpr uint64_t kWatchdogCycles = 200000;

constexpr uint32_t kWindowNco = 0x3000;
constexpr uint32_t kStride = 0x20;
constexpr uint32_t kOffsetFreq = 0x0;
constexpr uint32_t kOffsetPhase = 0x4;
constexpr uint32_t kOffsetCtrl = 0x8;

constexpr int kRespOkay = 0;
constexpr int kRespDecerr = 3;

// Packed layouts (first struct field at the top)
constexpr int kIngressWordWidth = 1 + kLanes + kLanes * kIngressWidth;
constexpr int kSampleWidth = 2 + 2 * kMixWidth;

struct IngressWord {
  bool valid = false;
  int taint = 0;
  int sample[kLanes] = {};
};

struct Expected {
  uint64_t due = 0;
  bool check_flags[kChannels] = {};
  bool check_value[kChannels] = {};
  bool valid[kChannels] = {};
  bool taint[kChannels] = {};
  int64_t value_i[kChannels] = {};
  int64_t value_q[kChannels] = {};
  int positive_ties[kChannels] = {};
  int negative_ties[kChannels] = {};
  uint32_t phase[kChannels][kLanes] = {};
  int lanes_mixed[kChannels] = {};
};

struct Channel {
  uint32_t freq = 0;
  uint32_t offset = 0;
  int feedline = 0;
  uint32_t phase = 0;
  bool phase_known = false;
  bool flags_known = true;
};

struct PendingWrite {
  uint64_t effective;
  int channel;
  uint32_t offset;
  uint32_t data;
};

class Bench {
 public:
  Bench(int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vkrk_nco_mixer>(context_.get());
    rng_.seed(20261);

    // Give the asynchronous reset a falling edge
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
  }

  ~Bench() {
    top_->final();

    // Write coverage only when the run names a file, as the test rules do
    if (std::strlen(context_->commandArgsPlusMatch("verilator+coverage+file+")) > 0) {
      context_->coveragep()->write();
    }
  }

  // Traffic shape
  double load_chance = 0.0;
  double invalid_chance = 0.05;
  double taint_chance = 0.04;
  bool force_load = false;

  long errors = 0;
  long checked_values = 0;
  long positive_ties = 0;
  long negative_ties = 0;
  long loads = 0;

  uint64_t cycle() const { return cycle_; }
  uint32_t feedline(int channel) const { return static_cast<uint32_t>(channels_[channel].feedline); }

  int segments_reached() const {
    int count = 0;
    for (long visits : segment_visits_) count += visits > 0 ? 1 : 0;
    return count;
  }

  long fewest_segment_visits() const {
    long fewest = segment_visits_[0];
    for (long visits : segment_visits_) fewest = std::min(fewest, visits);
    return fewest;
  }

  void fail(const std::string& message) {
    if (errors < 20) {
      std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_),
                  message.c_str());
    }
    ++errors;
  }

  // Hold reset for some cycles while traffic continues
  void reset(int cycles) {
    in_reset_ = true;
    for (int i = 0; i < cycles; ++i) step();
    in_reset_ = false;
  }

  // One register access; the answer must come exactly two cycles later
  uint32_t access(bool write, uint32_t address, uint32_t data, int expected_resp) {
    request_valid_ = true;
    request_write_ = write;
    request_address_ = address;
    request_data_ = data;
    uint64_t issued = cycle_;
    step();
    request_valid_ = false;
    if (write && expected_resp == kRespOkay) {
      uint32_t local = address - kWindowNco;
      int channel = static_cast<int>(local / kStride);
      pending_writes_.push_back({issued + 2, channel, local % kStride, data});
      // A change takes effect cleanly only at the next load
      channels_[channel].phase_known = false;
      if (local % kStride == kOffsetCtrl) {
        channels_[channel].flags_known = false;
        for (Expected& entry : expected_) {
          entry.check_flags[channel] = false;
          entry.check_value[channel] = false;
        }
      }
    }
    for (int wait = 1; wait <= 3; ++wait) {
      step();
      if (!response_ack_) continue;
      if (wait != 2) fail("register answer not exactly two cycles after the request");
      if (response_resp_ != expected_resp) {
        fail("address 0x" + hex(address) + " answered " + std::to_string(response_resp_) +
             ", expected " + std::to_string(expected_resp));
      }
      return response_data_;
    }
    fail("no register answer for address 0x" + hex(address));
    return 0;
  }

  void write(int channel, uint32_t offset, uint32_t data) {
    access(true, kWindowNco + channel * kStride + offset, data, kRespOkay);
  }

  void expect_read(int channel, uint32_t offset, uint32_t expected) {
    uint32_t value = access(false, kWindowNco + channel * kStride + offset, 0, kRespOkay);
    if (value != expected) {
      fail("channel " + std::to_string(channel) + " offset 0x" + hex(offset) + " read 0x" +
           hex(value) + ", expected 0x" + hex(expected));
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // Run one cycle: drive, check the outputs of this cycle, then the edge
  void step() {
    apply_writes();
    drive_port_cycle();

    top_->rst_ni = in_reset_ ? 0 : 1;
    top_->reg_req_i = pack_request();
    top_->clk_i = 0;
    top_->eval();
    context_->timeInc(1);

    check_outputs();
    response_ack_ = (top_->reg_rsp_o >> 34) & 1u;
    response_resp_ = static_cast<int>((top_->reg_rsp_o >> 32) & 3u);
    response_data_ = static_cast<uint32_t>(top_->reg_rsp_o);

    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL watchdog expired after %llu cycles\n",
                  static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
  }

  void report_progress(const char* phase) {
    std::printf("cycle %6llu: %s done, %ld values checked (%ld ties above zero, %ld below), "
                "%ld loads, %ld errors\n",
                static_cast<unsigned long long>(cycle_), phase, checked_values, positive_ties,
                negative_ties, loads, errors);
    std::fflush(stdout);
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkrk_nco_mixer> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;

  Channel channels_[kChannels];
  std::deque<PendingWrite> pending_writes_;
  std::deque<IngressWord> ingress_delay_[kFeedlines];
  std::deque<Expected> expected_;
  std::unordered_set<uint32_t> phases_checked_;
  long segment_visits_[nco_model::kSegments] = {};

  bool request_valid_ = false;
  bool request_write_ = false;
  uint32_t request_address_ = 0;
  uint32_t request_data_ = 0;
  bool response_ack_ = false;
  int response_resp_ = 0;
  uint32_t response_data_ = 0;

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "%x", value);
    return text;
  }

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

  uint64_t pack_request() const {
    uint64_t word = 0;
    word |= static_cast<uint64_t>(request_valid_) << 57;
    word |= static_cast<uint64_t>(request_write_) << 56;
    word |= static_cast<uint64_t>(request_address_ & 0xFFFFFFu) << 32;
    word |= request_data_;
    return word;
  }

  // Registers written in cycle w are in force from cycle w + 2
  void apply_writes() {
    while (!pending_writes_.empty() && pending_writes_.front().effective <= cycle_) {
      const PendingWrite& write = pending_writes_.front();
      Channel& channel = channels_[write.channel];
      if (write.offset == kOffsetFreq) channel.freq = write.data;
      if (write.offset == kOffsetPhase) channel.offset = write.data;
      // A select of an absent feedline leaves the old one
      if (write.offset == kOffsetCtrl && (write.data & kFeedlineField) < kFeedlines) {
        channel.feedline = static_cast<int>(write.data & kFeedlineField);
      }
      pending_writes_.pop_front();
    }
  }

  // Invalid words carry zero samples, as from the ingress
  IngressWord random_word() {
    IngressWord word;
    word.valid = !chance(invalid_chance);
    std::uniform_int_distribution<int> value(-kSampleMax - 1, kSampleMax);
    for (int lane = 0; lane < kLanes; ++lane) {
      if (word.valid) word.sample[lane] = value(rng_);
      if (word.valid && chance(taint_chance)) word.taint |= 1 << lane;
    }
    return word;
  }

  // Count each checked lane phase once for its table segment
  void count_phases(const Expected& entry, int channel) {
    for (int lane = 0; lane < kLanes; ++lane) {
      if ((entry.lanes_mixed[channel] >> lane & 1) == 0) continue;
      uint32_t phase = entry.phase[channel][lane];
      if (!phases_checked_.insert(phase).second) continue;
      ++segment_visits_[(phase >> (32 - 2 - nco_model::kSegmentBits)) &
                        (nco_model::kSegments - 1)];
    }
  }

  bool write_pending(int channel) const {
    for (const PendingWrite& write : pending_writes_) {
      if (write.channel == channel) return true;
    }
    return false;
  }

  // Generate port cycle t: its load strobe now, its samples two cycles later
  void drive_port_cycle() {
    bool load = !in_reset_ && (force_load || chance(load_chance));
    force_load = false;

    // Phases of port cycle t from the registers in force now
    if (!in_reset_) {
      for (int index = 0; index < kChannels; ++index) {
        Channel& channel = channels_[index];
        if (load) {
          channel.phase = channel.offset;
          channel.phase_known = !write_pending(index);
          channel.flags_known = channel.phase_known;
        } else {
          channel.phase += 6u * channel.freq;
        }
      }
    }

    // Draw the port words. The ingress shares the reset, so its output is
    // invalid meanwhile.
    IngressWord words[kFeedlines];
    for (int feedline = 0; feedline < kFeedlines; ++feedline) {
      if (!in_reset_) words[feedline] = random_word();
      ingress_delay_[feedline].push_back(words[feedline]);
      while (ingress_delay_[feedline].size() > kIngressLatency + 1) {
        ingress_delay_[feedline].pop_front();
      }
    }

    // Time info: now in bits 66:3, epoch 2:1, load 0
    top_->time_info_i[0] = (static_cast<uint32_t>(cycle_) << 3) | (load ? 1u : 0u);
    top_->time_info_i[1] = static_cast<uint32_t>(cycle_ >> 29);
    top_->time_info_i[2] = 0;

    // Samples of port cycle t - 2 at the mixer input
    for (int feedline = 0; feedline < kFeedlines; ++feedline) {
      IngressWord word;
      if (ingress_delay_[feedline].size() == kIngressLatency + 1) {
        word = ingress_delay_[feedline].front();
      }
      int base = feedline * kIngressWordWidth;
      set_bits(top_->ingress_i.data(), base + kIngressWordWidth - 1, 1, word.valid);
      set_bits(top_->ingress_i.data(), base + kLanes * kIngressWidth, kLanes, word.taint);
      for (int lane = 0; lane < kLanes; ++lane) {
        set_bits(top_->ingress_i.data(), base + lane * kIngressWidth, kIngressWidth,
                 static_cast<uint64_t>(word.sample[lane]));
      }
    }

    // Clear the registers and every sample in flight in reset
    if (in_reset_) {
      for (Channel& channel : channels_) {
        channel = Channel();
      }
      pending_writes_.clear();
      expected_.clear();
      return;
    }
    if (load) ++loads;

    // Mix with the model's cosine and sine and round
    Expected entry;
    entry.due = cycle_ + kIngressLatency + kMixerLatency;
    for (int index = 0; index < kChannels; ++index) {
      Channel& channel = channels_[index];
      const IngressWord& word = words[channel.feedline];
      bool known = channel.flags_known && channel.phase_known;
      entry.check_flags[index] = channel.flags_known;
      entry.check_value[index] = known;
      entry.valid[index] = word.valid;
      entry.taint[index] = word.taint != 0;

      int64_t sum_i = 0;
      int64_t sum_q = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        if (!known || word.sample[lane] == 0) continue;
        uint32_t phase = channel.phase + static_cast<uint32_t>(lane) * channel.freq;
        nco_model::Value value = nco_model::sincos(phase);
        sum_i += static_cast<int64_t>(word.sample[lane]) * value.cos;
        sum_q -= static_cast<int64_t>(word.sample[lane]) * value.sin;
        entry.phase[index][lane] = phase;
        entry.lanes_mixed[index] |= 1 << lane;
      }
      entry.value_i[index] = nco_model::mix_round(sum_i);
      entry.value_q[index] = nco_model::mix_round(sum_q);
      for (int64_t sum : {sum_i, sum_q}) {
        if (!nco_model::mix_tie(sum)) continue;
        if (sum > 0) ++entry.positive_ties[index];
        if (sum < 0) ++entry.negative_ties[index];
      }
    }
    expected_.push_back(entry);
  }

  void check_outputs() {
    const Expected* entry = nullptr;
    while (!expected_.empty() && expected_.front().due < cycle_) expected_.pop_front();
    if (!expected_.empty() && expected_.front().due == cycle_) entry = &expected_.front();

    for (int index = 0; index < kChannels; ++index) {
      int base = index * kSampleWidth;
      bool valid = get_bits(top_->sample_o.data(), base + kSampleWidth - 1, 1);
      bool taint = get_bits(top_->sample_o.data(), base + kSampleWidth - 2, 1);
      int64_t value_i = sign_extend(get_bits(top_->sample_o.data(), base + kMixWidth, kMixWidth),
                                    kMixWidth);
      int64_t value_q = sign_extend(get_bits(top_->sample_o.data(), base, kMixWidth), kMixWidth);
      std::string where = "channel " + std::to_string(index);

      // Nothing is valid in reset or before the first sample after it
      if (entry == nullptr) {
        if (valid || taint) fail(where + ": output valid or tainted with no sample in flight");
        continue;
      }
      if (!entry->check_flags[index]) continue;
      if (valid != entry->valid[index]) fail(where + ": valid mismatch");
      if (taint != entry->taint[index]) fail(where + ": taint mismatch");
      if (!entry->check_value[index]) continue;

      ++checked_values;
      positive_ties += entry->positive_ties[index];
      negative_ties += entry->negative_ties[index];
      count_phases(*entry, index);
      if (value_i != entry->value_i[index] || value_q != entry->value_q[index]) {
        fail(where + ": i " + std::to_string(value_i) + " q " + std::to_string(value_q) +
             ", expected " + std::to_string(entry->value_i[index]) + " " +
             std::to_string(entry->value_q[index]));
      }
    }
  }
};

uint32_t random_word(std::mt19937_64& rng) { return static_cast<uint32_t>(rng()); }

// Program every channel with random words and spread them over the feedlines
void program_random(Bench& bench, std::mt19937_64& rng) {
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.write(channel, kOffsetFreq, random_word(rng));
    bench.write(channel, kOffsetPhase, random_word(rng));
    bench.write(channel, kOffsetCtrl, channel % kFeedlines);
  }
}

// Give every channel a new random frequency and offset, then load. A load
// restarts the phases, so without new words every load would revisit the
// same phases.
void retune(Bench& bench, std::mt19937_64& rng) {
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.write(channel, kOffsetFreq, random_word(rng));
    bench.write(channel, kOffsetPhase, random_word(rng));
  }
  bench.idle(3);
  bench.force_load = true;
}

// Traffic around a reset of two cycles, the shortest that the reset
// synchronizer gives
int run_short_reset(Bench& bench, std::mt19937_64& rng) {
  bench.reset(6);
  program_random(bench, rng);
  bench.idle(3);
  bench.force_load = true;
  bench.idle(300);
  bench.report_progress("traffic");

  bench.reset(2);
  bench.expect_read(0, kOffsetFreq, 0);
  program_random(bench, rng);
  bench.idle(3);
  bench.force_load = true;
  bench.idle(500);
  bench.report_progress("short reset in traffic");

  if (bench.checked_values < 10000) {
    bench.fail("too few checks: " + std::to_string(bench.checked_values) + " values");
  }
  if (bench.errors != 0) {
    std::printf("FAIL nco_mixer short reset: %ld errors\n", bench.errors);
    return 1;
  }
  std::printf("PASS nco_mixer short reset: %ld values checked, %llu cycles\n",
              bench.checked_values, static_cast<unsigned long long>(bench.cycle()));
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  std::mt19937_64 rng(7);
  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "--short-reset") == 0) return run_short_reset(bench, rng);
  }

  // Reset from random state, then an access in the first cycle after it
  bench.reset(6);
  bench.expect_read(5, kOffsetFreq, 0);
  bench.expect_read(15, kOffsetCtrl, 0);
  bench.report_progress("reset");

  // Program every channel and read the registers back
  uint32_t freq[kChannels];
  uint32_t offset[kChannels];
  const uint32_t special[] = {0x0ABCDFFFu, 0x7F3FFFFFu, 0x00000000u, 0x80000000u, 0x2AAAAAABu};
  for (int channel = 0; channel < kChannels; ++channel) {
    freq[channel] = channel < 5 ? special[channel] : random_word(rng);
    offset[channel] = random_word(rng);
    bench.write(channel, kOffsetFreq, freq[channel]);
    bench.write(channel, kOffsetPhase, offset[channel]);
    bench.write(channel, kOffsetCtrl, (channel / 3) % kFeedlines);
  }
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.expect_read(channel, kOffsetFreq, freq[channel]);
    bench.expect_read(channel, kOffsetPhase, offset[channel]);
    bench.expect_read(channel, kOffsetCtrl, (channel / 3) % kFeedlines);
  }
  bench.report_progress("register programming");

  // Selects of every value of the field, and of absent feedlines
  const int probe = kChannels - 1;
  for (uint32_t select : {0u, 3u, 1u, 3u, 2u, 3u, 0xFFFFFFFEu, 0xFFFFFFFFu, 0xFFFFFFFCu}) {
    bench.write(probe, kOffsetCtrl, select);
    bench.expect_read(probe, kOffsetCtrl, bench.feedline(probe));
  }
  if (kFeedlines > 2) {
    bench.write(probe, kOffsetCtrl, 2u);
    bench.write(probe, kOffsetCtrl, 3u);
    bench.expect_read(probe, kOffsetCtrl, 2u);
  }
  bench.write(probe, kOffsetCtrl, (probe / 3) % kFeedlines);
  bench.report_progress("feedline selects");

  // Unmapped offsets and channels answer DECERR and change nothing
  bench.access(true, kWindowNco + 0x00C, 0xFFFFFFFFu, kRespDecerr);
  bench.access(false, kWindowNco + 0x01C, 0, kRespDecerr);
  bench.access(true, kWindowNco + kChannels * kStride, 0x1u, kRespDecerr);
  bench.access(false, kWindowNco + 0xFFC, 0, kRespDecerr);
  bench.expect_read(0, kOffsetFreq, freq[0]);
  bench.report_progress("unmapped accesses");

  // Load, then random traffic with loads at random cycles
  bench.idle(3);
  bench.force_load = true;
  bench.idle(1);
  bench.load_chance = 1.0 / 300;
  bench.idle(1500);
  bench.report_progress("random traffic");

  // New random words before each of 24 loads
  for (int round = 0; round < 24; ++round) {
    retune(bench, rng);
    bench.idle(400);
  }
  bench.report_progress("retuned traffic");

  // Loads in consecutive and alternate cycles
  for (int gap : {1, 1, 2, 3, 5, 6, 7}) {
    bench.force_load = true;
    bench.idle(gap);
  }
  bench.idle(20);
  bench.report_progress("close loads");

  // Many invalid cycles
  bench.invalid_chance = 0.3;
  bench.idle(1000);
  bench.invalid_chance = 0.05;
  bench.report_progress("invalid cycles");

  // Round frequency words from offsets on sixteenths of a turn, so that most
  // lane phases fall on quadrant and segment edges
  const uint32_t grid[] = {0x00000000u, 0x10000000u, 0x20000000u, 0x30000000u,
                           0x40000000u, 0x80000000u, 0xC0000000u, 0x2AAAAAAAu};
  bench.load_chance = 0.0;
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.write(channel, kOffsetFreq, grid[channel % 8]);
    bench.write(channel, kOffsetPhase, static_cast<uint32_t>(channel) << 28);
  }
  bench.idle(3);
  bench.force_load = true;
  bench.idle(1000);
  bench.report_progress("grid phases");

  // Frequency and feedline changes without a load, then a load
  bench.write(3, kOffsetFreq, 0x01234567u);
  bench.write(8, kOffsetCtrl, 1u);
  bench.write(9, kOffsetPhase, 0x40000000u);
  bench.idle(50);
  bench.force_load = true;
  bench.idle(500);
  bench.report_progress("reprogramming");

  // Reset in mid-traffic, then reprogram and run again
  bench.load_chance = 1.0 / 200;
  bench.reset(3);
  bench.expect_read(0, kOffsetFreq, 0);
  bench.load_chance = 0.0;
  program_random(bench, rng);
  bench.idle(3);
  bench.force_load = true;
  bench.load_chance = 1.0 / 250;
  bench.idle(2500);
  bench.report_progress("reset in traffic");

  // Full-scale samples and no invalid cycles
  bench.invalid_chance = 0.0;
  bench.taint_chance = 0.0;
  bench.idle(1000);
  bench.report_progress("full scale");

  bench.idle(10);
  std::printf("table segments reached: %d of %d, fewest distinct lane phases in a segment: %ld\n",
              bench.segments_reached(), nco_model::kSegments, bench.fewest_segment_visits());
  if (bench.checked_values < 100000 || bench.positive_ties < 500 || bench.negative_ties < 500 ||
      bench.loads < 20 || bench.segments_reached() != nco_model::kSegments ||
      bench.fewest_segment_visits() < 300) {
    bench.fail("too few checks: " + std::to_string(bench.checked_values) + " values, " +
               std::to_string(bench.positive_ties) + " and " +
               std::to_string(bench.negative_ties) + " ties above and below zero, " +
               std::to_string(bench.loads) + " loads, " +
               std::to_string(bench.segments_reached()) + " table segments, " +
               std::to_string(bench.fewest_segment_visits()) +
               " distinct lane phases in the least");
  }
  if (bench.errors != 0) {
    std::printf("FAIL nco_mixer: %ld errors\n", bench.errors);
    return 1;
  }
  std::printf("PASS nco_mixer: %ld values checked (%ld ties above zero, %ld below), %ld loads, "
              "%llu cycles\n",
              bench.checked_values, bench.positive_ties, bench.negative_ties, bench.loads,
              static_cast<unsigned long long>(bench.cycle()));
  return 0;
}
