// Scripted frozen lanes and their records

#include "frozen_lanes.h"

#include <algorithm>

namespace krk::tests {

std::vector<LeftRecord> FrozenOrder::leave(std::vector<Freeze> freezes) {
  std::stable_sort(freezes.begin(), freezes.end(), [](const Freeze& a, const Freeze& b) { return a.cycle < b.cycle; });
  std::array<std::optional<LeftRecord>, kLanes> waiting;
  std::vector<LeftRecord> order;
  size_t next = 0;
  auto any_waiting = [&] {
    return std::any_of(waiting.begin(), waiting.end(), [](const auto& record) { return record.has_value(); });
  };
  for (uint64_t cycle = freezes.empty() ? 0 : freezes.front().cycle; next < freezes.size() || any_waiting();
       ++cycle) {
    // Join the freezes of this cycle
    for (; next < freezes.size() && freezes[next].cycle == cycle; ++next) {
      const Freeze& freeze = freezes[next];
      std::optional<LeftRecord>& record = waiting[freeze.lane];
      if (!record) record = LeftRecord{freeze.lane, freeze.code, cycle, 0};
      record->code = freeze.code;
    }
    if (!any_waiting()) continue;

    // Send the first waiting lane from the round-robin position
    unsigned lane = next_;
    while (!waiting[lane]) lane = (lane + 1) % kLanes;
    waiting[lane]->leave = cycle;
    order.push_back(*waiting[lane]);
    waiting[lane].reset();
    next_ = (lane + 1) % kLanes;
  }
  return order;
}

std::vector<LaneRecord> FrozenOrder::lanes(const std::vector<LeftRecord>& records) {
  std::vector<LaneRecord> out;
  for (const LeftRecord& record : records) out.emplace_back(record.lane, record.code);
  return out;
}

LaneScript::LaneScript(Harness& tb) : tb_(tb) {
  tb.converter.set_source([this](uint64_t cycle, unsigned feedline, AdcCycle& adc) { drive(cycle, feedline, adc); });
}

LaneScript::~LaneScript() { tb_.converter.set_source(nullptr); }

int16_t LaneScript::fresh() {
  next_ = next_ >= 1500 ? 100 : next_ + 1;
  return next_;
}

void LaneScript::hold(unsigned feedline, unsigned lane, int16_t code, uint64_t first, uint64_t length) {
  for (uint64_t cycle = first; cycle < first + length; ++cycle) script_[feedline][lane][cycle] = code;
}

int16_t LaneScript::step(unsigned feedline, unsigned lane, uint64_t first, uint64_t length) {
  int16_t code = 0;
  for (uint64_t cycle = first; cycle < first + length; ++cycle) {
    code = fresh();
    script_[feedline][lane][cycle] = code;
  }
  return code;
}

void LaneScript::drive(uint64_t cycle, unsigned feedline, AdcCycle& adc) {
  adc.valid = true;
  adc.overrange = 0;
  for (unsigned lane = 0; lane < kLanes; ++lane) {
    std::map<uint64_t, int16_t>& script = script_[feedline][lane];
    int16_t& last = last_[feedline][lane];
    auto entry = script.find(cycle);
    if (entry != script.end()) {
      last = entry->second;
    } else if (toggling_[feedline]) {
      int16_t low = static_cast<int16_t>(-600 - 20 * static_cast<int>(lane));
      last = last == low ? static_cast<int16_t>(low - 1) : low;
    }
    adc.sample[lane] = last;
    script.erase(script.begin(), script.upper_bound(cycle));
  }
}

void FrozenCases::run(const std::string& what, unsigned feedline, uint64_t cycles,
                      const std::vector<LaneRecord>& expected, unsigned freezes, uint64_t timestamp_slack) {
  collect(what, feedline, cycles, expected.size(), freezes);
  check(what, feedline, expected, freezes, timestamp_slack);
}

void FrozenCases::collect(const std::string& what, unsigned feedline, uint64_t cycles, size_t expected,
                          unsigned freezes) {
  tb_.progress("%s on feedline %u: %zu records from %u freezes expected", what.c_str(), feedline, expected, freezes);
  ring_.run(cycles + 40);
  ring_.drain(300, 20000);

  // Ingress records of the feedline in ring order
  const std::vector<Beat>& beats = tb_.dma_memory.records();
  ring_records_.clear();
  for (; ring_seen_ < beats.size(); ++ring_seen_) {
    const Beat& beat = beats[ring_seen_];
    if (((beat[3] >> 28) & 7) != RECORD_ERROR) continue;
    ErrorRecord record = decode_error(beat.data());
    if (record.source == SOURCE_INGRESS + feedline && record.cause == CAUSE_FROZEN) ring_records_.push_back(record);
  }
}

void FrozenCases::check(const std::string& what, unsigned feedline, const std::vector<LaneRecord>& expected,
                        unsigned freezes, uint64_t timestamp_slack) {
  // The model follows the rule
  std::vector<LaneRecord> made;
  for (const model::ExpectedError& record : tb_.model.take_errors()) {
    if (record.source != SOURCE_INGRESS + feedline || record.cause != CAUSE_FROZEN) {
      tb_.fail("%s: the model made %s", what.c_str(), record.str().c_str());
      continue;
    }
    made.emplace_back(static_cast<unsigned>((record.detail >> 12) & 7),
                      static_cast<int16_t>(static_cast<int16_t>((record.detail & 0xfff) << 4) >> 4));
  }
  tb_.check(made == expected, "%s: the model made %zu records, %s, expected %s", what.c_str(), made.size(),
            describe(made).c_str(), describe(expected).c_str());

  // The design against the model
  model::RecordModel::Rules rules;
  rules.timestamp_slack = timestamp_slack;
  model::RecordModel::Counts counts = ring_.check(what, rules);
  tb_.check(counts.error_matched == expected.size() && counts.error_missing == 0,
            "%s: %llu error records on the ring and %llu missing, expected %zu", what.c_str(),
            static_cast<unsigned long long>(counts.error_matched),
            static_cast<unsigned long long>(counts.error_missing), expected.size());
  uint32_t frozen = tb_.read(krk_ingress_reg(feedline, KRK_IN_FROZEN_COUNT));
  uint32_t model_frozen = tb_.model.ingress_counter(feedline, KRK_IN_FROZEN_COUNT);
  tb_.check(frozen == model_frozen && frozen == frozen_[feedline] + freezes,
            "%s: FROZEN_COUNT %u, model %u, expected %u", what.c_str(), frozen, model_frozen,
            frozen_[feedline] + freezes);
  frozen_[feedline] = frozen;
  check_errors(tb_, what);
}

std::string FrozenCases::describe(const std::vector<LaneRecord>& records) {
  std::string text;
  for (const LaneRecord& record : records) {
    if (!text.empty()) text += " ";
    text += std::to_string(record.first) + ":" + std::to_string(record.second);
  }
  return text.empty() ? "none" : text;
}

}  // namespace krk::tests
