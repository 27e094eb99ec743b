// Record path reference

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "chip.h"

namespace krk::model {

// Matches the records read from the host ring against the results and
// error records that the model made
class RecordModel {
 public:
  using Compare = std::function<bool(const ResultRecord&, const Result&, std::string*)>;
  // True when an entry that enters the record path in that cycle may be
  // dropped without breaking a rule
  using MayDrop = std::function<bool(uint64_t cycle)>;

  struct Counts {
    uint64_t local_expected = 0;
    uint64_t local_matched = 0;
    uint64_t local_missing = 0;
    uint64_t local_excused = 0;
    uint64_t remote_expected = 0;
    uint64_t remote_matched = 0;
    uint64_t remote_missing = 0;
    uint64_t error_expected = 0;
    uint64_t error_matched = 0;
    uint64_t error_missing = 0;
    uint64_t error_excused = 0;
    uint64_t overflow_records = 0;
    // Bits 31:0 count drops on a full ring, bits 63:32 drops in the record
    // path, each since the previous overflow record
    uint64_t overflow_total = 0;
    uint64_t overflow_path_total = 0;
    uint64_t unexpected = 0;
    std::string str() const;
  };

  struct Rules {
    // Local results may be lost only while the ring is full
    bool ring_may_fill = false;
    // Error records may be lost at the buffer watermark or in the collector
    bool errors_may_drop = false;
    // Remote results may be lost in their staging
    bool remote_may_drop = true;
    // Largest differences between an error record's timestamp and the
    // model's cycle of the error, before and after it
    uint64_t timestamp_slack = 24;
    uint64_t timestamp_late_slack = 24;
  };

  void set_compare(Compare compare) { compare_ = std::move(compare); }
  void set_error_sink(ErrorSink sink) { error_ = std::move(sink); }

  // One entry of the model. ts is the timestamp of the error's cycle.
  void add(const RecordEntry& entry, uint64_t ts);
  // One record read from the ring, in ring order
  void observe(const std::array<uint32_t, 4>& words);

  // Matches everything added and observed so far, then forgets it. Entries
  // that no record matched count as dropped.
  Counts match(const Rules& rules, const MayDrop& may_drop);

  size_t observed() const { return observed_.size(); }
  size_t expected() const { return entries_.size(); }

 private:
  struct Entry {
    RecordEntry entry;
    uint64_t ts = 0;
    uint64_t cycle = 0;
  };
  void fail(const std::string& message);

  std::vector<Entry> entries_;
  std::vector<std::array<uint32_t, 4>> observed_;
  Compare compare_;
  ErrorSink error_;
};

}  // namespace krk::model
