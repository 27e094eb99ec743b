// Staggered windows of every length from 48 to 1,024

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kMinLength = 48;
constexpr unsigned kMaxLength = 1024;

// Each window opens at least kStagger cycles after the previous one and no
// earlier than the end of the one before that, where a window ends at its
// opening plus its length
constexpr unsigned kStagger = 3;

struct Window {
  unsigned length;
  uint64_t deadline;
};

// Channel c takes the lengths 48 + c, 64 + c and so on. Each window opens
// while the one before it integrates, at the earliest cycle the gap allows
// after the one before that ended.
std::vector<Window> schedule(unsigned channel, uint64_t first) {
  std::vector<Window> windows;
  for (unsigned length = kMinLength + channel; length <= kMaxLength; length += 16) {
    Window window{length, first};
    if (windows.size() == 1) {
      window.deadline = windows[0].deadline + windows[0].length / 2;
    } else if (windows.size() >= 2) {
      const Window& previous = windows[windows.size() - 1];
      const Window& before = windows[windows.size() - 2];
      window.deadline = std::max(before.deadline + before.length, previous.deadline + kStagger);
    }
    windows.push_back(window);
  }
  return windows;
}

}  // namespace

KRK_TEST(booking_stagger, true) {
  tb.set_watchdog(200000);
  align(tb);

  // Programs, timed from the start: the weights stay as they are, only the
  // bookings are checked
  uint64_t last_end = 0;
  size_t total = 0;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    std::vector<Window> windows = schedule(channel, 200);
    as::Program p;
    uint64_t cursor = 0;
    for (size_t n = 0; n < windows.size(); ++n) {
      const Window& window = windows[n];
      if (n >= 2) {
        const Window& previous = windows[n - 1];
        const Window& before = windows[n - 2];
        tb.check(window.deadline < previous.deadline + previous.length,
                 "schedule: window %zu of channel %u opens after the previous one ended", n, channel);
        tb.check(window.deadline >= before.deadline + before.length && window.deadline >= previous.deadline + kStagger,
                 "schedule: window %zu of channel %u opens too early", n, channel);
      }
      p << as::advance(static_cast<uint32_t>(window.deadline - 100 - cursor));
      cursor = window.deadline - 100;
      p << as::acquire(n & 15, window.length, 0, 100);
      last_end = std::max(last_end, window.deadline + window.length);
    }
    p << as::halt();
    tb.load_program(channel, p.words());
    total += windows.size();
  }
  tb.check(total == kMaxLength - kMinLength + 1, "schedule holds %zu windows", total);

  uint64_t start_ts = tb.ts() + 300;
  last_end += start_ts;
  tb.progress("%zu windows on sixteen channels, the last ending at %llu", total,
              static_cast<unsigned long long>(last_end));
  tb.start_at(kSequencerMask, start_ts);
  tb.run_until_ts(start_ts + 1);
  while (static_cast<int64_t>(tb.ts() - (last_end + 100)) < 0) {
    tb.tick(5000);
    tb.progress("timestamp %llu of %llu", static_cast<unsigned long long>(tb.ts()),
                static_cast<unsigned long long>(last_end + 100));
  }
  settle(tb, 100);

  // None refused, in the model or in the design, and every result arrived
  uint64_t results = 0;
  for (unsigned channel = 0; channel < kChannels; ++channel) {
    tb.check(tb.model.refused_count(channel) == 0, "model refuses %u windows of channel %u",
             tb.model.refused_count(channel), channel);
    check_result_count(tb, channel);
    results += tb.model.result_count(channel);
    ResultRecord record = tb.read_last_result(channel);
    tb.check(record.type == RECORD_RESULT && (record.flags & (FLAG_REFUSED | FLAG_LATE)) == 0,
             "channel %u: last result %s", channel, record.str().c_str());
  }
  tb.check(results == total, "%llu results, expected %zu", static_cast<unsigned long long>(results), total);
  uint32_t errors = tb.read(KRK_WIN_GLOBAL + KRK_ERROR_COUNT);
  tb.check(errors == 0, "%u error records, expected none", errors);
  check_errors(tb, "booking_stagger");
}

}  // namespace krk::tests
