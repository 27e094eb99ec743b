// Shared steps of the top-level tests

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "../asm.h"
#include "../harness.h"
#include "../records.h"

namespace krk::tests {

namespace as = krk::assembler;

constexpr unsigned kWaveReadout = 0x3f0;
constexpr unsigned kWaveX = 0x001;
constexpr unsigned kWaveMark = 0x2a0;
constexpr unsigned kTimeOfFlight = 40;
constexpr unsigned kReadoutLength = 160;
constexpr unsigned kWindowOffset = kTimeOfFlight + 8;
constexpr unsigned kWindowLength = 128;
constexpr uint64_t kAlignValue = 100000;

// Feedline of a channel's tone and NCO, in turn over the feedlines
constexpr unsigned feedline_of(unsigned channel) { return channel % kFeedlines; }

// IF frequency word of a channel, spaced wide enough that the windows
// separate the channels
uint32_t channel_frequency(unsigned channel);

// Converter tone, qubit, NCO, discriminator and flat weights of one channel,
// so that states 0, 1 and 2 are far apart
void setup_readout(Harness& tb, unsigned channel, double amplitude = 400.0, unsigned weights = kWindowLength);

// Aligns the timestamp with a sync pulse
void align(Harness& tb, uint64_t value = kAlignValue);

// Appends every error and result record that reaches the default ring
void collect_ring_records(Harness& tb, std::vector<ErrorRecord>& errors, std::vector<ResultRecord>& results);

// Starts the sequencers of mask lead cycles from now and returns the start
// timestamp, which is every started cursor
uint64_t start(Harness& tb, uint32_t mask, uint64_t lead = 150);

// Waits until no sequencer of mask is running, waiting or at a barrier
void wait_stopped(Harness& tb, uint32_t mask, uint64_t max_cycles);

// Runs on until every predicted trigger has come due
void settle(Harness& tb, uint64_t cycles = 200);

// Writes a register from an unstalled master and returns the cycles from
// the issue to the handshake, which write_accepted_in needs
uint64_t write_latency(Harness& tb, uint32_t addr, uint32_t data);

// Ticks to the cycle that puts a write's handshake in cycle h, given the
// cycles from issue to handshake of an unstalled master, writes and checks
// that it was accepted there
void write_accepted_in(Harness& tb, uint32_t addr, uint32_t data, uint64_t h, uint64_t latency,
                       const std::string& what);

// Load the timestamp through SYNC_ARM, whose cycle the specification fixes at
// the port, so that the cycle of timestamp shows_ts reads value instead.
// Returns that cycle.
uint64_t sync_load_at(Harness& tb, uint64_t value, uint64_t shows_ts);

// Register checks against the model
void check_sequencer(Harness& tb, unsigned sequencer, const std::string& what);
void check_last_result(Harness& tb, unsigned channel, const std::string& what);
void check_result_count(Harness& tb, unsigned channel);
void check_errors(Harness& tb, const std::string& what);

// Counters, epoch and status of the timebase, and E once it is aligned
void check_timebase(Harness& tb, const std::string& what);
void check_irq(Harness& tb);

// Check that the model retired exactly one acquire of a channel, of the given
// serial and deadline, since its errors were last taken
void check_retired_alone(Harness& tb, unsigned channel, unsigned serial, uint32_t deadline, const std::string& name);

// Take the model's results of one channel and check their serials in order
std::vector<model::Result> take_channel_results(Harness& tb, unsigned channel,
                                                const std::vector<unsigned>& serials);

// Reads REG(r) of a sequencer
uint32_t read_reg(Harness& tb, unsigned sequencer, unsigned r);

// Writes LATE_FIRE (and nothing else) into a sequencer's CTRL
void set_late_fire(Harness& tb, unsigned sequencer, bool on);

// Bad converter input on a feedline over a range of port cycles, and the
// result flag it owes every window that it overlaps
struct FeedlineFault {
  unsigned feedline = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint32_t flag = 0;
};

// Per feedline and cycle
struct FeedlineFaultRates {
  double saturation = 1e-3;
  double frozen = 3e-4;
  double gap = 3e-4;
  double overrange = 3e-4;
  unsigned frozen_run = 32;
};

struct FeedlineFaultCounts {
  unsigned saturation = 0;
  unsigned frozen = 0;
  unsigned gap = 0;
  unsigned overrange = 0;
};

// Draws converter faults on every feedline from cycle first to last and
// hands them to the converter. A frozen lane owes the taint flag only from
// the sample that completes its run, and only while no other fault of its
// feedline breaks the run.
std::vector<FeedlineFault> draw_feedline_faults(Harness& tb, const FeedlineFaultRates& rates, uint64_t first,
                                                uint64_t last, FeedlineFaultCounts* counts);

// Flags that a window owes its bad input and the loads that met it, taken
// from the test's own record rather than from the model. The windows of a
// channel must not overlap.
uint32_t flags_owed(const model::Result& result, const std::vector<FeedlineFault>& faults,
                    const std::vector<uint64_t>& loads, unsigned window_length = kWindowLength);

// A new result of the model with the flags its bad input owes, apart from
// those the model marks uncertain
struct AuditedResult {
  model::Result result;
  uint32_t owed = 0;
};

// Takes the model's new results during a soak, records the timestamp loads
// that flags_owed needs, counts each flag kind, and fails a result that lacks
// a flag it owes. Construct it just before the sequencers start.
class ResultAudit {
 public:
  ResultAudit(Harness& tb, const std::vector<FeedlineFault>& faults);
  std::vector<AuditedResult> take();
  uint64_t results() const { return results_; }
  uint64_t unflagged() const { return unflagged_; }
  const std::array<uint64_t, 8>& kinds() const { return kinds_; }

 private:
  Harness& tb_;
  const std::vector<FeedlineFault>& faults_;
  std::vector<uint64_t> loads_;
  uint64_t last_load_ = 0;
  uint64_t results_ = 0;
  uint64_t unflagged_ = 0;
  std::array<uint64_t, 8> kinds_{};
};

// Sync pulses for a soak: on time, early or late by up to max_offset cycles
// (an alarm and, with REALIGN set, a load), or only a glitch in place of the
// pulse, with stray glitches between. A moved pulse is kept on time when its
// load would meet a window on any chip of the bench. Call step() every kStep
// cycles.
class SyncStorm {
 public:
  SyncStorm(Harness& tb, double glitch_rate, unsigned width = 4, int max_offset = 24);
  void step();
  void report() const;
  unsigned moved() const { return early_ + late_; }
  unsigned glitches() const { return glitches_; }

  static constexpr unsigned kStep = 16;

 private:
  bool hazard(uint64_t load_cycle);

  Harness& tb_;
  double glitch_rate_;
  unsigned width_;
  int max_offset_;
  uint64_t handled_ = 0;
  uint64_t quiet_until_ = 0;
  unsigned on_time_ = 0;
  unsigned early_ = 0;
  unsigned late_ = 0;
  unsigned kept_ = 0;
  unsigned glitches_ = 0;
  unsigned missing_ = 0;
};

// Measure, then an X pulse on state 1, for a number of rounds on the
// sequencer's own channel
as::Program reset_loop(unsigned rounds);

// State, halt cause, registers and late counts of a sequencer against the
// model, leaving out register bits that came from results the model cannot
// fix
void check_sequencer_known(Harness& tb, unsigned sequencer, const std::string& what);

}  // namespace krk::tests
