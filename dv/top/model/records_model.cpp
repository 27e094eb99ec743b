// Record path reference

#include "records_model.h"

#include <cstdio>
#include <map>

namespace krk::model {

namespace {

constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kDetailMask = kErrorDetailMask;

unsigned record_type(const std::array<uint32_t, 4>& words) { return (words[3] >> 28) & 7; }

bool same_window(const ResultRecord& observed, const Result& expected) {
  return observed.channel == expected.channel && observed.serial == expected.serial &&
         ((observed.open_time - expected.open_time) & kOpenMask) <= expected.open_time_slack;
}

bool same_error(const ErrorRecord& observed, const ExpectedError& expected) {
  uint64_t mask = expected.detail_mask & kDetailMask;
  return observed.source == expected.source && observed.cause == expected.cause &&
         ((observed.detail ^ expected.detail) & mask) == 0;
}

}  // namespace

std::string RecordModel::Counts::str() const {
  char text[480];
  std::snprintf(text, sizeof text,
                "local %llu expected, %llu matched, %llu missing, %llu excused; remote %llu expected, %llu matched, "
                "%llu missing; errors %llu expected, %llu matched, "
                "%llu missing, %llu excused; %llu overflow records counting %llu at the ring and %llu in the record path; "
                "%llu unexpected",
                static_cast<unsigned long long>(local_expected), static_cast<unsigned long long>(local_matched),
                static_cast<unsigned long long>(local_missing), static_cast<unsigned long long>(local_excused),
                static_cast<unsigned long long>(remote_expected), static_cast<unsigned long long>(remote_matched),
                static_cast<unsigned long long>(remote_missing),
                static_cast<unsigned long long>(error_expected), static_cast<unsigned long long>(error_matched),
                static_cast<unsigned long long>(error_missing), static_cast<unsigned long long>(error_excused),
                static_cast<unsigned long long>(overflow_records), static_cast<unsigned long long>(overflow_total),
                static_cast<unsigned long long>(overflow_path_total), static_cast<unsigned long long>(unexpected));
  return text;
}

void RecordModel::fail(const std::string& message) {
  if (error_) error_("records: " + message);
}

void RecordModel::add(const RecordEntry& entry, uint64_t ts) {
  Entry stored;
  stored.entry = entry;
  stored.ts = ts;
  stored.cycle = entry.error ? entry.error_record.cycle : entry.result.cycle;
  entries_.push_back(stored);
}

void RecordModel::observe(const std::array<uint32_t, 4>& words) { observed_.push_back(words); }

RecordModel::Counts RecordModel::match(const Rules& rules, const MayDrop& may_drop) {
  Counts counts;

  // Sort the ring by kind, keeping ring order
  std::array<std::vector<ResultRecord>, kChannels> local;
  std::array<std::vector<ResultRecord>, kChannels> remote;
  std::map<unsigned, std::vector<ErrorRecord>> errors;
  for (const auto& words : observed_) {
    unsigned type = record_type(words);
    uint32_t raw[4] = {words[0], words[1], words[2], words[3]};
    if ((type == RECORD_RESULT || type == RECORD_REMOTE) && decode_result(raw).channel >= kChannels) {
      ++counts.unexpected;
      fail("ring record of absent channel " + std::to_string(decode_result(raw).channel) + ": " +
           decode_result(raw).str());
    } else if (type == RECORD_RESULT) {
      ResultRecord record = decode_result(raw);
      local[record.channel].push_back(record);
    } else if (type == RECORD_REMOTE) {
      ResultRecord record = decode_result(raw);
      remote[record.channel].push_back(record);
    } else if (type == RECORD_ERROR) {
      ErrorRecord record = decode_error(raw);
      errors[record.source].push_back(record);
    } else if (type == RECORD_OVERFLOW) {
      ++counts.overflow_records;
      counts.overflow_total += words[0];
      counts.overflow_path_total += words[1];
    } else {
      ++counts.unexpected;
      char text[120];
      std::snprintf(text, sizeof text, "ring record of type %u (words 0x%08x 0x%08x 0x%08x 0x%08x)", type, words[3],
                    words[2], words[1], words[0]);
      fail(text);
    }
  }

  // Expected entries by channel and by error source, in model order
  std::array<std::vector<const Entry*>, kChannels> expected_local;
  std::array<std::vector<const Entry*>, kChannels> expected_remote;
  std::map<unsigned, std::vector<const Entry*>> expected_errors;
  for (const Entry& entry : entries_) {
    if (entry.entry.error) {
      expected_errors[entry.entry.error_record.source].push_back(&entry);
      ++counts.error_expected;
    } else if (entry.entry.remote) {
      expected_remote[entry.entry.result.channel].push_back(&entry);
      ++counts.remote_expected;
    } else {
      expected_local[entry.entry.result.channel].push_back(&entry);
      ++counts.local_expected;
    }
  }

  auto missed_result = [&](const Entry& entry) {
    if (may_drop && may_drop(entry.cycle)) {
      ++counts.local_excused;
      return;
    }
    ++counts.local_missing;
    if (!rules.ring_may_fill) fail("result lost: " + entry.entry.result.str());
  };
  auto missed_error = [&](const Entry& entry) {
    if (may_drop && may_drop(entry.cycle)) {
      ++counts.error_excused;
      return;
    }
    ++counts.error_missing;
    if (!rules.errors_may_drop && !rules.ring_may_fill) fail("error record lost: " + entry.entry.error_record.str());
  };

  // Local results: each window once, in window order per channel
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    const auto& expected = expected_local[channel];
    size_t next = 0;
    for (const ResultRecord& record : local[channel]) {
      size_t found = next;
      while (found < expected.size() && !same_window(record, expected[found]->entry.result)) ++found;
      if (found == expected.size()) {
        ++counts.unexpected;
        fail("ring result " + record.str() + " is no window the model expects next on channel " +
             std::to_string(channel));
        continue;
      }
      for (size_t skipped = next; skipped < found; ++skipped) missed_result(*expected[skipped]);
      std::string why;
      if (compare_ && !compare_(record, expected[found]->entry.result, &why)) {
        fail("ring result " + record.str() + ", expected " + expected[found]->entry.result.str() + " (" + why + ")");
      }
      ++counts.local_matched;
      next = found + 1;
    }
    for (size_t skipped = next; skipped < expected.size(); ++skipped) missed_result(*expected[skipped]);
  }

  // Remote results: in order per channel, any of them may be dropped
  auto missed_remote = [&](const Entry& entry) {
    ++counts.remote_missing;
    if (!rules.remote_may_drop && !(may_drop && may_drop(entry.cycle))) {
      fail("remote result lost: " + entry.entry.result.str());
    }
  };
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    const auto& expected = expected_remote[channel];
    size_t next = 0;
    for (const ResultRecord& record : remote[channel]) {
      size_t found = next;
      while (found < expected.size() && (record.serial != expected[found]->entry.result.serial ||
                                         record.open_time != (expected[found]->entry.result.open_time & kOpenMask))) {
        ++found;
      }
      if (found == expected.size()) {
        ++counts.unexpected;
        fail("ring remote result " + record.str() + " is none the peer sent next on channel " +
             std::to_string(channel));
        continue;
      }
      for (size_t skipped = next; skipped < found; ++skipped) missed_remote(*expected[skipped]);
      const Result& result = expected[found]->entry.result;
      if (record.state != result.state || record.flags != result.flags || record.epoch != result.epoch) {
        fail("ring remote result " + record.str() + ", expected " + result.str());
      }
      ++counts.remote_matched;
      next = found + 1;
    }
    for (size_t skipped = next; skipped < expected.size(); ++skipped) missed_remote(*expected[skipped]);
  }

  // Error records: each once, in order per source
  for (auto& [source, observed] : errors) {
    const auto& expected = expected_errors[source];
    size_t next = 0;
    for (const ErrorRecord& record : observed) {
      size_t found = next;
      while (found < expected.size() && !same_error(record, expected[found]->entry.error_record)) ++found;
      if (found == expected.size()) {
        ++counts.unexpected;
        fail("ring error record " + record.str() + " is none the model expects next from its source");
        continue;
      }
      for (size_t skipped = next; skipped < found; ++skipped) missed_error(*expected[skipped]);
      uint64_t ts = expected[found]->ts;
      bool early = record.timestamp + rules.timestamp_slack < ts;
      bool late = record.timestamp > ts + rules.timestamp_late_slack;
      if (early || late) {
        fail("ring error record " + record.str() + " carries timestamp " + std::to_string(record.timestamp) +
             ", the model raised it at " + std::to_string(ts));
      }
      ++counts.error_matched;
      next = found + 1;
    }
    for (size_t skipped = next; skipped < expected.size(); ++skipped) missed_error(*expected[skipped]);
  }
  for (auto& [source, expected] : expected_errors) {
    if (errors.count(source)) continue;
    for (const Entry* entry : expected) missed_error(*entry);
  }

  entries_.clear();
  observed_.clear();
  return counts;
}

}  // namespace krk::model
