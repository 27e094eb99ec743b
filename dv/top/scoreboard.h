// Scoreboard of triggers and results

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "model/chip.h"
#include "models.h"
#include "records.h"

namespace krk {

class Scoreboard {
 public:
  void set_error_sink(ErrorSink sink) { error_ = std::move(sink); }
  void set_verbose(bool on) { verbose_ = on; }

  // Predictions of the model, in the cycle the model makes them
  void expect(const std::vector<model::ExpectedTrigger>& triggers);
  // Triggers seen at the ports in one cycle, then the end of that cycle
  void observe(const Trigger& trigger);
  void end_cycle(uint64_t cycle);
  // Everything still expected is reported missing
  void drain(uint64_t cycle);
  void clear();

  // Results read from registers against the model
  bool compare(const ResultRecord& observed, const model::Result& expected, std::string* why) const;

  uint64_t matched() const { return matched_; }
  uint64_t matched_late() const { return matched_late_; }
  // Matches of a port whose expected cycle was a range of more than one cycle
  uint64_t matched_ranged(unsigned port) const { return ranged_[port % kTriggerPorts]; }
  size_t pending() const;

 private:
  std::array<std::deque<model::ExpectedTrigger>, kTriggerPorts> pending_;
  uint64_t matched_ = 0;
  uint64_t matched_late_ = 0;
  std::array<uint64_t, kTriggerPorts> ranged_{};
  bool verbose_ = false;
  ErrorSink error_;
};

}  // namespace krk
