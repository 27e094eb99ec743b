// Scoreboard of triggers and results

#include "scoreboard.h"

#include <cmath>
#include <cstdio>

namespace krk {

namespace {

bool same_payload(const model::ExpectedTrigger& expected, const Trigger& observed) {
  return expected.wave == observed.wave && expected.amplitude == observed.amplitude &&
         expected.frame_phase == observed.frame_phase && expected.fine_delay == observed.fine_delay &&
         expected.late == observed.late;
}

}  // namespace

void Scoreboard::expect(const std::vector<model::ExpectedTrigger>& triggers) {
  for (const auto& trigger : triggers) {
    auto& queue = pending_[trigger.port % kTriggerPorts];
    auto position = queue.end();
    while (position != queue.begin() && std::prev(position)->first > trigger.first) --position;
    queue.insert(position, trigger);
  }
}

void Scoreboard::observe(const Trigger& trigger) {
  auto& queue = pending_[trigger.port % kTriggerPorts];
  for (auto entry = queue.begin(); entry != queue.end(); ++entry) {
    if (entry->first > trigger.cycle) break;
    if (trigger.cycle <= entry->last && same_payload(*entry, trigger)) {
      if (verbose_) std::printf("scoreboard: matched %s\n", trigger.str().c_str());
      ++matched_;
      if (trigger.late) ++matched_late_;
      if (entry->first != entry->last) ++ranged_[trigger.port % kTriggerPorts];
      queue.erase(entry);
      return;
    }
  }

  // Report the nearest expectation with the unexpected trigger
  std::string nearest = "nothing expected on this port";
  if (!queue.empty()) nearest = "next expected " + queue.front().str();
  if (error_) error_("unexpected trigger " + trigger.str() + "; " + nearest);
}

void Scoreboard::end_cycle(uint64_t cycle) {
  for (auto& queue : pending_) {
    for (auto entry = queue.begin(); entry != queue.end();) {
      if (entry->last <= cycle) {
        if (error_) error_("missing trigger, expected " + entry->str());
        entry = queue.erase(entry);
      } else {
        ++entry;
      }
    }
  }
}

void Scoreboard::drain(uint64_t cycle) {
  for (auto& queue : pending_) {
    for (const auto& entry : queue) {
      if (error_) {
        char text[64];
        std::snprintf(text, sizeof text, " (still pending at cycle %llu)", static_cast<unsigned long long>(cycle));
        error_("missing trigger, expected " + entry.str() + text);
      }
    }
    queue.clear();
  }
}

void Scoreboard::clear() {
  for (auto& queue : pending_) queue.clear();
}

size_t Scoreboard::pending() const {
  size_t count = 0;
  for (const auto& queue : pending_) count += queue.size();
  return count;
}

bool Scoreboard::compare(const ResultRecord& observed, const model::Result& expected, std::string* why) const {
  std::string problems;
  auto add = [&](const std::string& text) { problems += (problems.empty() ? "" : "; ") + text; };

  if (observed.type != RECORD_RESULT) add("record type " + std::to_string(observed.type));
  if (observed.channel != expected.channel || observed.serial != expected.serial) add("tag");
  if ((observed.flags ^ expected.flags) & ~expected.flags_uncertain) add("flags " + flags_str(observed.flags) + " expected " + flags_str(expected.flags));
  if (expected.epoch_certain && observed.epoch != expected.epoch) add("epoch");
  if (expected.state_certain && observed.state != expected.state) add("state");
  uint64_t open_mask = (uint64_t{1} << 40) - 1;
  uint64_t open_difference = (observed.open_time - expected.open_time) & open_mask;
  if (open_difference > expected.open_time_slack) add("opening time");
  if (expected.iq_checked) {
    double di = std::fabs(observed.i - static_cast<double>(expected.i));
    double dq = std::fabs(observed.q - static_cast<double>(expected.q));
    if (di > expected.iq_tolerance || dq > expected.iq_tolerance) {
      char text[96];
      std::snprintf(text, sizeof text, "IQ off by (%.0f, %.0f), tolerance %.1f", di, dq, expected.iq_tolerance);
      add(text);
    }
  }
  if (why) *why = problems;
  return problems.empty();
}

}  // namespace krk
