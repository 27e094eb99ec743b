// Sample ingress directed and random test
//
// The model follows the converter input and ingress section of the interface
// specification. Register accesses act on port cycles as the DSP front-end
// guide states: a write in request cycle w drops that cycle's DC update or
// counter increment and is in force from port cycle w + 1 (FROZEN_RUN from
// w + 2); a read returns counters and the estimate as of port cycle w - 1.
// Frozen-lane records leave in round-robin order of the lanes, and the bench
// measures how long each one waits.

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "../nco/tb_bits.h"
#include "Vkrk_ingress.h"
#include "Vkrk_ingress___024root.h"
#include "verilated.h"
#include "verilated_cov.h"

// Feedline of the instance, 2 only in a chip of three feedlines
#ifndef KRK_FEEDLINE
#define KRK_FEEDLINE 1
#endif

namespace {

constexpr int kFeedline = KRK_FEEDLINE;
constexpr int kLanes = 6;
constexpr int kSampleWidth = 12;
constexpr int kIngressWidth = 13;
constexpr int kLatency = 2;
constexpr int kCodeMin = -2048;
constexpr int kCodeMax = 2047;
constexpr int kDcWidth = 28;
constexpr uint32_t kRunMax = 0xFFFF;
constexpr uint64_t kWatchdogCycles = 400000;

constexpr uint32_t kBase = 0x2000 + kFeedline * 0x100;
constexpr uint32_t kDcCtrl = 0x00;
constexpr uint32_t kDcValue = 0x04;
constexpr uint32_t kFrozenRun = 0x08;
constexpr uint32_t kOverrangeCount = 0x10;
constexpr uint32_t kFullscaleCount = 0x14;
constexpr uint32_t kFrozenCount = 0x18;
constexpr uint32_t kInvalidCount = 0x1C;
constexpr uint32_t kFrozenLanes = 0x20;

constexpr int kRespOkay = 0;
constexpr int kRespDecerr = 3;

// Error source {unit 4 bits, instance 5 bits}, detail 43 bits
constexpr int kSourceIngress = 0x3 << 5;
constexpr int kDetailWidth = 43;
constexpr int kCauseFrozenLane = 0x20;

// A waiting frozen-lane record leaves at most this many cycles after the
// cycle in which it would leave alone
constexpr uint64_t kReportWaitMax = kLanes - 1;

// adc_word_t and ingress_word_t layouts
constexpr int kAdcWidth = 1 + kLanes + kLanes * kSampleWidth;
constexpr int kIngressWordWidth = 1 + kLanes + kLanes * kIngressWidth;

enum Counter { kOverrange, kFullscale, kFrozen, kInvalid, kCounters };

struct AdcWord {
  bool valid = false;
  int overrange = 0;
  int sample[kLanes] = {};
};

struct Output {
  uint64_t due = 0;
  bool valid = false;
  int taint = 0;
  int sample[kLanes] = {};
  bool error = false;
  int events = 0;
  uint64_t detail = 0;
  uint64_t wait = 0;
};

int64_t wrap_dc(int64_t value) {
  const int64_t span = int64_t{1} << kDcWidth;
  value &= span - 1;
  return value >= span / 2 ? value - span : value;
}

// Model of one feedline's ingress, stepped once per port cycle
struct Model {
  bool run = false;
  int shift = 10;
  uint32_t frozen_run = 0;
  int64_t dc = 0;
  uint32_t count[kCounters] = {};
  int last_code[kLanes] = {};
  uint32_t run_length[kLanes] = {};
  bool lane_frozen[kLanes] = {};
  // Frozen-lane records not reported yet, one leaves per cycle, round robin
  // from the lane after the last one reported
  int report_pending = 0;
  int report_code[kLanes] = {};
  int report_last = kLanes - 1;
  uint64_t report_since[kLanes] = {};
  uint64_t port_cycle = 0;

  void reset() { *this = Model(); }

  void add(Counter counter, uint32_t increment) {
    uint64_t sum = static_cast<uint64_t>(count[counter]) + increment;
    count[counter] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
  }

  Output cycle(const AdcWord& word, bool skip_update, const bool clear[kCounters]) {
    Output out;
    uint32_t increment[kCounters] = {};
    out.valid = word.valid;
    if (!word.valid) {
      increment[kInvalid] = 1;
    } else {
      int64_t rounded = (dc + (int64_t{1} << 15)) >> 16;
      int64_t error_sum = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        int code = word.sample[lane];
        bool repeated = run_length[lane] != 0 && code == last_code[lane];
        uint32_t length = repeated ? std::min(run_length[lane] + 1, kRunMax) : 1;
        bool frozen = frozen_run != 0 && length >= frozen_run;
        bool event = frozen && !(repeated && lane_frozen[lane]);
        bool overrange = (word.overrange >> lane) & 1;
        bool fullscale = code == kCodeMin || code == kCodeMax;
        bool taint = overrange || fullscale || frozen;
        last_code[lane] = code;
        run_length[lane] = length;
        lane_frozen[lane] = frozen;

        out.sample[lane] = static_cast<int>(code - rounded);
        if (taint) out.taint |= 1 << lane;
        if (!taint) error_sum += (static_cast<int64_t>(code) << 16) - dc;
        increment[kOverrange] += overrange;
        increment[kFullscale] += fullscale;
        increment[kFrozen] += event;
        out.events += event;
        if (event) {
          if (!((report_pending >> lane) & 1)) report_since[lane] = port_cycle;
          report_pending |= 1 << lane;
          report_code[lane] = code;
        }
      }
      if (run && !skip_update) dc = wrap_dc(dc + (error_sum >> shift));
    }
    for (int step = 1; step <= kLanes; ++step) {
      int lane = (report_last + step) % kLanes;
      if ((report_pending >> lane) & 1) {
        out.error = true;
        out.detail = (static_cast<uint64_t>(lane) << 12) | (static_cast<uint64_t>(report_code[lane]) & 0xFFFu);
        out.wait = port_cycle - report_since[lane];
        report_pending &= ~(1 << lane);
        report_last = lane;
        break;
      }
    }
    ++port_cycle;
    for (int counter = 0; counter < kCounters; ++counter) {
      if (clear[counter]) {
        count[counter] = 0;
      } else {
        add(static_cast<Counter>(counter), increment[counter]);
      }
    }
    return out;
  }
};

class Bench {
 public:
  Bench(int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vkrk_ingress>(context_.get());
    rng_.seed(4242);

    // Give the asynchronous reset a falling edge
    top_->feedline_i = kFeedline;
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

  // Stimulus shape
  double invalid_chance = 0.05;
  double overrange_chance = 0.01;
  double fullscale_chance = 0.01;
  double stick_chance = 0.02;
  int stick_length_max = 40;
  int center = 300;
  int spread = 600;

  // Directed lanes: held at one code, or alternating between two codes
  int hold_mask = 0;
  int toggle_mask = 0;
  int hold_code[kLanes] = {};

  long errors = 0;
  long checked_cycles = 0;
  long events_seen = 0;
  long double_events = 0;
  uint64_t longest_wait = 0;

  uint64_t cycle() const { return cycle_; }

  void fail(const std::string& message) {
    if (errors < 20) {
      std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_),
                  message.c_str());
    }
    ++errors;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  void reset(int cycles) {
    in_reset_ = true;
    idle(cycles);
    in_reset_ = false;
  }

  // One register access, answered exactly two cycles later
  uint32_t access(bool write, uint32_t offset, uint32_t data, int expected_resp,
                  uint32_t address_base = kBase) {
    request_ = {true, write, address_base + offset, data};
    read_value_ = 0;
    step();
    request_.valid = false;
    for (int wait = 1; wait <= 3; ++wait) {
      step();
      if (!response_ack_) continue;
      if (wait != 2) fail("register answer not exactly two cycles after the request");
      if (response_resp_ != expected_resp) {
        fail("offset 0x" + hex(offset) + " answered " + std::to_string(response_resp_) +
             ", expected " + std::to_string(expected_resp));
      }
      return response_data_;
    }
    fail("no register answer for offset 0x" + hex(offset));
    return 0;
  }

  void write(uint32_t offset, uint32_t data) { access(true, offset, data, kRespOkay); }

  // Read and compare with the model's value at the request cycle
  void check_read(uint32_t offset) {
    uint32_t value = access(false, offset, 0, kRespOkay);
    if (value != read_value_) {
      fail("read of offset 0x" + hex(offset) + " returned 0x" + hex(value) + ", model 0x" +
           hex(read_value_));
    }
  }

  void check_all_reads() {
    for (uint32_t offset : {kDcCtrl, kDcValue, kFrozenRun, kOverrangeCount, kFullscaleCount,
                            kFrozenCount, kInvalidCount, kFrozenLanes}) {
      check_read(offset);
    }
  }

  // Preload a counter through the simulator so that saturation is reachable
  void preload_counter(Counter counter, uint32_t value) {
    top_->rootp->krk_ingress__DOT__count_q[counter] = value;
    model_.count[counter] = value;
  }

  uint32_t model_count(Counter counter) const { return model_.count[counter]; }
  uint64_t model_wait(int lane) const {
    return ((model_.report_pending >> lane) & 1) ? model_.port_cycle - model_.report_since[lane] : 0;
  }
  bool model_frozen(int lane) const { return model_.lane_frozen[lane]; }

  void report_progress(const char* phase) {
    std::printf("cycle %6llu: %s done, %ld cycles checked, %ld freeze events, %ld errors\n",
                static_cast<unsigned long long>(cycle_), phase, checked_cycles, events_seen,
                errors);
    std::fflush(stdout);
  }

 private:
  struct Request {
    bool valid = false;
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
  };

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkrk_ingress> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  Model model_;
  std::deque<Output> expected_;
  Request request_;
  uint32_t read_value_ = 0;
  bool response_ack_ = false;
  int response_resp_ = 0;
  uint32_t response_data_ = 0;
  int pending_frozen_run_delay_ = 0;
  uint32_t pending_frozen_run_ = 0;
  int stuck_left_[kLanes] = {};
  int stuck_code_[kLanes] = {};

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "%x", value);
    return text;
  }

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  AdcWord random_word() {
    AdcWord word;
    word.valid = !chance(invalid_chance);
    for (int lane = 0; lane < kLanes; ++lane) {
      int code = std::clamp(center + uniform(-spread, spread), kCodeMin + 1, kCodeMax - 1);
      if (chance(fullscale_chance)) code = chance(0.5) ? kCodeMin : kCodeMax;
      if (stuck_left_[lane] == 0 && chance(stick_chance)) {
        stuck_left_[lane] = uniform(2, stick_length_max);
        stuck_code_[lane] = code;
      }
      if (stuck_left_[lane] > 0) {
        code = stuck_code_[lane];
        if (word.valid) --stuck_left_[lane];
      }
      if ((hold_mask >> lane) & 1) code = hold_code[lane];
      if ((toggle_mask >> lane) & 1) code = hold_code[lane] + static_cast<int>(cycle_ & 1);
      word.sample[lane] = code;
      if (chance(overrange_chance)) word.overrange |= 1 << lane;
    }
    return word;
  }

  void drive(const AdcWord& word) {
    uint32_t* bits = top_->adc_i.data();
    set_bits(bits, kAdcWidth - 1, 1, word.valid);
    set_bits(bits, kLanes * kSampleWidth, kLanes, static_cast<uint64_t>(word.overrange));
    for (int lane = 0; lane < kLanes; ++lane) {
      set_bits(bits, lane * kSampleWidth, kSampleWidth, static_cast<uint64_t>(word.sample[lane]));
    }
    uint64_t request = 0;
    request |= static_cast<uint64_t>(request_.valid) << 57;
    request |= static_cast<uint64_t>(request_.write) << 56;
    request |= static_cast<uint64_t>(request_.address & 0xFFFFFFu) << 32;
    request |= request_.data;
    top_->reg_req_i = request;
  }

  // Step the model through port cycle t, with the register access of cycle t
  void model_cycle(const AdcWord& word) {
    if (pending_frozen_run_delay_ > 0 && --pending_frozen_run_delay_ == 0) {
      model_.frozen_run = pending_frozen_run_;
    }

    bool ours = request_.valid && (request_.address & ~0xFFu) == kBase;
    uint32_t offset = request_.address & 0xFFu;
    bool writing = ours && request_.write;
    if (ours && !request_.write) {
      switch (offset) {
        case kDcCtrl:
          read_value_ = (model_.run ? 1u : 0u) | (static_cast<uint32_t>(model_.shift) << 8);
          break;
        case kDcValue:
          read_value_ = static_cast<uint32_t>(static_cast<int32_t>(model_.dc));
          break;
        case kFrozenRun:
          read_value_ = model_.frozen_run;
          break;
        case kOverrangeCount:
        case kFullscaleCount:
        case kFrozenCount:
        case kInvalidCount:
          read_value_ = model_.count[(offset - kOverrangeCount) / 4];
          break;
        default:
          break;
      }
    }

    bool clear[kCounters] = {};
    for (int counter = 0; counter < kCounters; ++counter) {
      clear[counter] = writing && offset == kOverrangeCount + 4u * counter;
    }
    bool dc_write = writing && offset == kDcValue;
    Output out = model_.cycle(word, dc_write, clear);
    out.due = cycle_ + kLatency;
    expected_.push_back(out);

    if (ours && !request_.write && offset == kFrozenLanes) {
      read_value_ = 0;
      for (int lane = 0; lane < kLanes; ++lane) {
        read_value_ |= (model_.lane_frozen[lane] ? 1u : 0u) << lane;
      }
    }
    if (dc_write) model_.dc = wrap_dc(request_.data);
    if (writing && offset == kDcCtrl) {
      model_.run = request_.data & 1u;
      model_.shift = (request_.data >> 8) & 0x1F;
    }
    if (writing && offset == kFrozenRun) {
      pending_frozen_run_ = request_.data & 0xFFFFu;
      pending_frozen_run_delay_ = 2;
    }
  }

  void check_outputs() {
    Output expected;
    bool have = false;
    while (!expected_.empty() && expected_.front().due < cycle_) expected_.pop_front();
    if (!expected_.empty() && expected_.front().due == cycle_) {
      expected = expected_.front();
      have = true;
    }

    const uint32_t* bits = top_->ingress_o.data();
    bool valid = get_bits(bits, kIngressWordWidth - 1, 1);
    int taint = static_cast<int>(get_bits(bits, kLanes * kIngressWidth, kLanes));
    uint64_t error_word = top_->error_o;
    bool error_valid = (error_word >> 60) & 1;
    int source = static_cast<int>((error_word >> (kDetailWidth + 8)) & 0x1FF);
    int cause = static_cast<int>((error_word >> kDetailWidth) & 0xFF);
    uint64_t detail = error_word & ((1ull << kDetailWidth) - 1);
    bool irq = top_->irq_o;

    if (!have) {
      if (valid || taint || error_valid || irq) fail("output active with no sample in flight");
      return;
    }
    ++checked_cycles;
    if (valid != expected.valid) fail("valid mismatch");
    if (taint != expected.taint) {
      fail("taint 0x" + hex(taint) + ", expected 0x" + hex(expected.taint));
    }
    for (int lane = 0; lane < kLanes; ++lane) {
      int sample = static_cast<int>(
          sign_extend(get_bits(bits, lane * kIngressWidth, kIngressWidth), kIngressWidth));
      int want = expected.valid ? expected.sample[lane] : 0;
      if (sample != want) {
        fail("lane " + std::to_string(lane) + " sample " + std::to_string(sample) +
             ", expected " + std::to_string(want));
      }
    }
    if (error_valid != expected.error || irq != expected.error) {
      fail("error event or interrupt mismatch, expected " + std::to_string(expected.error));
    }
    if (expected.error) {
      ++events_seen;
      if (expected.events > 1) ++double_events;
      longest_wait = std::max(longest_wait, expected.wait);
      if (expected.wait > kReportWaitMax) {
        fail("lane " + std::to_string((expected.detail >> 12) & 7) + " record waited " +
             std::to_string(expected.wait) + " cycles");
      }
      if (source != kSourceIngress + kFeedline || cause != kCauseFrozenLane ||
          detail != expected.detail) {
        fail("error event source 0x" + hex(source) + " cause 0x" + hex(cause) + " detail 0x" +
             hex(static_cast<uint32_t>(detail)) + ", expected detail 0x" +
             hex(static_cast<uint32_t>(expected.detail)));
      }
    }
  }

 public:
  // Run one cycle: drive, check this cycle's outputs, then the edge
  void step() {
    AdcWord word = random_word();
    drive(word);
    if (in_reset_) {
      model_.reset();
      expected_.clear();
      pending_frozen_run_delay_ = 0;
    } else {
      model_cycle(word);
    }

    top_->rst_ni = in_reset_ ? 0 : 1;
    top_->clk_i = 0;
    top_->eval();
    context_->timeInc(1);

    check_outputs();
    uint64_t response = top_->reg_rsp_o;
    response_ack_ = (response >> 34) & 1u;
    response_resp_ = static_cast<int>((response >> 32) & 3u);
    response_data_ = static_cast<uint32_t>(response);

    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    if (++cycle_ > kWatchdogCycles) {
      std::printf("FAIL watchdog expired after %llu cycles\n",
                  static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
  }

};

int run_tests(Bench& bench) {
  // Reset from random state, then an access in the first cycle after it
  bench.reset(5);
  bench.check_read(kDcCtrl);
  bench.check_all_reads();
  bench.report_progress("reset values");

  // Unmapped offsets, the other feedline's window and a read-only write
  bench.access(false, 0x00C, 0, kRespDecerr);
  bench.access(true, 0x024, 0x1234, kRespDecerr);
  bench.access(false, 0x0FC, 0, kRespDecerr);
  bench.access(false, kDcCtrl, 0, kRespDecerr, kBase ^ 0x100u);
  bench.access(true, kFrozenLanes, 0x3F, kRespOkay);
  bench.check_all_reads();
  bench.report_progress("unmapped accesses");

  // Taint and frozen lanes with the estimator running
  bench.write(kFrozenRun, 5);
  bench.write(kDcCtrl, 1u | (8u << 8));
  for (int round = 0; round < 40; ++round) {
    bench.idle(100);
    bench.check_all_reads();
  }
  bench.report_progress("taint, frozen runs and DC estimate");

  // Every run length limit, including one and a limit changed within runs
  for (uint32_t limit : {1u, 2u, 3u, 0u, 30u, 0xFFFFu, 4u}) {
    bench.write(kFrozenRun, limit);
    bench.idle(300);
    bench.check_all_reads();
  }
  bench.report_progress("run length limits");

  // Two lanes freezing in one cycle report the lowest lane and count both
  bench.stick_chance = 0.2;
  bench.stick_length_max = 8;
  bench.write(kFrozenRun, 3);
  bench.idle(2000);
  bench.check_all_reads();
  bench.stick_chance = 0.02;
  bench.stick_length_max = 40;
  bench.report_progress("simultaneous freezes");

  // Lanes 0 to 4 start a new frozen run in every cycle while lane 5 freezes
  // once, and lane 5's record must still leave within the bound
  bench.invalid_chance = 0.0;
  bench.overrange_chance = 0.0;
  bench.fullscale_chance = 0.0;
  bench.stick_chance = 0.0;
  bench.write(kFrozenRun, 1);
  for (int lane = 0; lane < 5; ++lane) bench.hold_code[lane] = 100 + 10 * lane;
  bench.hold_code[5] = -1500;
  bench.toggle_mask = 0x1F;
  bench.hold_mask = 0x20;
  long events_before = bench.events_seen;
  bench.idle(300);
  if (bench.events_seen - events_before < 290) bench.fail("too few records from the busy lanes");
  if (bench.model_wait(5) != 0) bench.fail("lane 5 record still waiting");
  bench.check_all_reads();
  bench.toggle_mask = 0;
  bench.hold_mask = 0;
  bench.report_progress("round-robin records under busy lower lanes");

  // A write of FROZEN_RUN below the length of a running lane freezes it at
  // once, a limit above the length unfreezes it until the run reaches it,
  // and zero disables the detector until the next non-zero write
  bench.write(kFrozenRun, 0);
  bench.hold_code[3] = -1234;
  bench.hold_mask = 0x08;
  bench.idle(60);
  uint32_t frozen_before = bench.model_count(kFrozen);
  bench.write(kFrozenRun, 20);
  bench.idle(2);
  if (!bench.model_frozen(3) || bench.model_count(kFrozen) != frozen_before + 1) {
    bench.fail("lane 3 not frozen once after FROZEN_RUN fell below its run");
  }
  bench.check_all_reads();
  bench.write(kFrozenRun, 120);
  bench.idle(2);
  if (bench.model_frozen(3)) bench.fail("lane 3 still frozen below the raised limit");
  bench.idle(60);
  if (!bench.model_frozen(3) || bench.model_count(kFrozen) != frozen_before + 2) {
    bench.fail("lane 3 not frozen again when its run reached the raised limit");
  }
  bench.write(kFrozenRun, 0);
  bench.idle(2);
  if (bench.model_frozen(3)) bench.fail("lane 3 still frozen with the detector off");
  bench.write(kFrozenRun, 5);
  bench.idle(2);
  if (!bench.model_frozen(3) || bench.model_count(kFrozen) != frozen_before + 3) {
    bench.fail("lane 3 not frozen at once when the detector came back on");
  }
  bench.check_all_reads();
  bench.hold_mask = 0;
  bench.stick_chance = 0.02;
  bench.overrange_chance = 0.01;
  bench.fullscale_chance = 0.01;
  bench.invalid_chance = 0.05;
  bench.report_progress("FROZEN_RUN writes below, above and around a running lane");

  // Shift values, host overwrite and freeze of the estimate
  for (uint32_t shift : {0u, 1u, 3u, 12u, 16u, 31u, 6u}) {
    bench.write(kDcCtrl, 1u | (shift << 8));
    bench.idle(200);
    bench.check_read(kDcValue);
    bench.write(kDcValue, static_cast<uint32_t>(-123456789));
    bench.check_read(kDcValue);
    bench.write(kDcCtrl, shift << 8);
    bench.idle(50);
    bench.check_read(kDcValue);
  }
  bench.center = -900;
  bench.write(kDcCtrl, 1u | (5u << 8));
  bench.idle(1000);
  bench.check_all_reads();
  bench.report_progress("DC estimate controls");

  // Clears meet increments: every port cycle counts, so each clear drops one
  bench.write(kFrozenRun, 1);
  bench.stick_chance = 0.0;
  bench.overrange_chance = 1.0;
  bench.fullscale_chance = 0.5;
  bench.invalid_chance = 0.0;
  for (uint32_t offset : {kOverrangeCount, kFullscaleCount, kFrozenCount, kInvalidCount}) {
    if (offset == kInvalidCount) bench.invalid_chance = 1.0;
    bench.idle(20);
    bench.write(offset, 0xDEADBEEFu);
    bench.check_read(offset);
  }
  bench.stick_chance = 0.02;
  bench.overrange_chance = 0.01;
  bench.fullscale_chance = 0.01;
  bench.invalid_chance = 0.05;
  bench.report_progress("clear beats increment");

  // Saturation at the top of each counter, preloaded while nothing counts
  bench.fullscale_chance = 0.0;
  bench.overrange_chance = 0.0;
  bench.stick_chance = 0.0;
  bench.invalid_chance = 0.0;
  bench.write(kFrozenRun, 0);
  bench.idle(5);
  for (Counter counter : {kOverrange, kFullscale, kFrozen, kInvalid}) {
    bench.preload_counter(counter, 0xFFFFFFF0u);
  }
  bench.fullscale_chance = 0.3;
  bench.overrange_chance = 0.3;
  bench.stick_chance = 0.3;
  bench.invalid_chance = 0.3;
  bench.write(kFrozenRun, 2);
  bench.idle(200);
  bench.check_all_reads();
  for (Counter counter : {kOverrange, kFullscale, kFrozen, kInvalid}) {
    if (bench.model_count(counter) != 0xFFFFFFFFu) bench.fail("counter did not reach saturation");
  }
  bench.fullscale_chance = 0.01;
  bench.overrange_chance = 0.01;
  bench.stick_chance = 0.02;
  bench.invalid_chance = 0.05;
  bench.report_progress("saturation");

  // Reset in mid-traffic, an access right after it, then traffic again
  bench.reset(3);
  bench.check_all_reads();
  bench.write(kFrozenRun, 6);
  bench.write(kDcCtrl, 1u | (9u << 8));
  bench.idle(3000);
  bench.check_all_reads();
  bench.report_progress("reset in traffic");

  if (bench.checked_cycles < 10000 || bench.events_seen < 100 || bench.double_events < 10) {
    bench.fail("too few checks: " + std::to_string(bench.checked_cycles) + " cycles, " +
               std::to_string(bench.events_seen) + " freeze events, " +
               std::to_string(bench.double_events) + " with two or more lanes");
  }
  if (bench.errors != 0) {
    std::printf("FAIL ingress: %ld errors\n", bench.errors);
    return 1;
  }
  std::printf("PASS ingress: %ld cycles checked, %ld freeze events (%ld with several lanes), "
              "longest record wait %llu cycles, %llu cycles\n",
              bench.checked_cycles, bench.events_seen, bench.double_events,
              static_cast<unsigned long long>(bench.longest_wait),
              static_cast<unsigned long long>(bench.cycle()));
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return run_tests(bench);
}
