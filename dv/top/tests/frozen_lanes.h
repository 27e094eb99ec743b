// Scripted frozen lanes and their records

#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <optional>
#include <string>
#include <utility>
#include <vector>

#include "../ring.h"
#include "common.h"

namespace krk::tests {

constexpr unsigned kLanes = 6;

// An expected record: lane and code
using LaneRecord = std::pair<unsigned, int16_t>;

// A lane that completes a run of FROZEN_RUN in a cycle
struct Freeze {
  uint64_t cycle = 0;
  unsigned lane = 0;
  int16_t code = 0;
};

// A record as the rule sends it, with the cycle of the oldest freeze it
// reports and the cycle it leaves the ingress
struct LeftRecord {
  unsigned lane = 0;
  int16_t code = 0;
  uint64_t first_freeze = 0;
  uint64_t leave = 0;
};

// Waiting records of one feedline leave one per cycle, round-robin among the
// lanes. A lane that freezes while its record waits keeps that record, with
// the newer code. The round-robin position carries over from call to call.
class FrozenOrder {
 public:
  std::vector<LeftRecord> leave(std::vector<Freeze> freezes);
  static std::vector<LaneRecord> lanes(const std::vector<LeftRecord>& records);

 private:
  unsigned next_ = 0;
};

// Converter codes under the test's control. Outside its script a lane either
// holds its last code or toggles between two codes of its own, so that no
// run of two builds up.
class LaneScript {
 public:
  explicit LaneScript(Harness& tb);
  ~LaneScript();

  void set_toggling(unsigned feedline, bool on) { toggling_[feedline] = on; }

  // A code no lane has carried lately
  int16_t fresh();

  // Lane carries code over cycles first to first + length - 1
  void hold(unsigned feedline, unsigned lane, int16_t code, uint64_t first, uint64_t length);

  // Lane takes a fresh code in each of length cycles from first and returns
  // the last
  int16_t step(unsigned feedline, unsigned lane, uint64_t first, uint64_t length);

 private:
  void drive(uint64_t cycle, unsigned feedline, AdcCycle& adc);

  Harness& tb_;
  std::array<std::array<std::map<uint64_t, int16_t>, kLanes>, 2> script_;
  std::array<std::array<int16_t, kLanes>, 2> last_{};
  std::array<bool, 2> toggling_{};
  int16_t next_ = 100;
};

// Runs one scripted case on a feedline and checks the records it made on
// the ring, in the model and in the counters
class FrozenCases {
 public:
  FrozenCases(Harness& tb, RingReader& ring) : tb_(tb), ring_(ring) {}

  void run(const std::string& what, unsigned feedline, uint64_t cycles, const std::vector<LaneRecord>& expected,
           unsigned freezes, uint64_t timestamp_slack = 24);

  // The two halves of run: the ring read up to a quiet point, then the checks
  void collect(const std::string& what, unsigned feedline, uint64_t cycles, size_t expected, unsigned freezes);
  void check(const std::string& what, unsigned feedline, const std::vector<LaneRecord>& expected, unsigned freezes,
             uint64_t timestamp_slack = 24);

  // First cycle of a case, clear of the register writes before it
  uint64_t begin() const { return tb_.cycle() + 8; }

  // Ingress error records read from the ring by the last run, in ring order
  const std::vector<ErrorRecord>& ring_records() const { return ring_records_; }

  static std::string describe(const std::vector<LaneRecord>& records);

 private:
  Harness& tb_;
  RingReader& ring_;
  std::array<uint32_t, 2> frozen_{};
  size_t ring_seen_ = 0;
  std::vector<ErrorRecord> ring_records_;
};

}  // namespace krk::tests
