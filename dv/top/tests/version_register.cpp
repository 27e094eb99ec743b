// ID and VERSION registers

#include "format.h"

namespace krk::tests {
namespace {

void check_identity(Harness& tb, uint32_t version, const std::string& what) {
  uint32_t id = 0;
  uint32_t value = 0;
  tb.expect_resp(tb.read_resp(KRK_WIN_GLOBAL + KRK_ID, &id), Resp::Okay, what + ": ID read");
  tb.check(id == KRK_ID_VALUE, "%s: ID 0x%08x, expected 0x%08x", what.c_str(), id, KRK_ID_VALUE);
  tb.expect_resp(tb.read_resp(KRK_WIN_GLOBAL + KRK_VERSION, &value), Resp::Okay, what + ": VERSION read");
  tb.check(value == version, "%s: VERSION 0x%08x, expected 0x%08x", what.c_str(), value, version);
  tb.expect_read(KRK_WIN_GLOBAL + KRK_BUILD, kFullBuild ? KRK_BUILD_FULL : 0, 0xffffffff, what + ": BUILD");
}

}  // namespace

KRK_TEST(version_register, false) {
  tb.set_watchdog(20000);
  const unsigned feedlines = kFullBuild ? kFeedlines : 0;
  const uint32_t version = version_value(kSequencers, kChannels, feedlines);
  tb.progress("%s chip of %u qubits: VERSION 0x%08x expected (format %u, %u sequencers, %u channels, %u feedlines)",
              kFullBuild ? "full" : "drive-only", kQubits, version, kFormatVersion, kSequencers, kChannels, feedlines);

  // Read after the first reset
  check_identity(tb, version, "after reset");
  uint32_t fields = tb.read(KRK_WIN_GLOBAL + KRK_VERSION);
  tb.progress("VERSION fields: format %u, sequencers %u, channels %u, feedlines %u", fields >> 24, (fields >> 16) & 0xff,
              (fields >> 8) & 0xff, fields & 0xff);

  // Write both read-only registers
  tb.progress("writes of ones and of zeros to ID and VERSION");
  for (uint32_t data : {0xffffffffu, 0x00000000u, 0x01101002u}) {
    tb.expect_resp(tb.write_resp(KRK_WIN_GLOBAL + KRK_ID, data), Resp::Okay, "ID write");
    tb.expect_resp(tb.write_resp(KRK_WIN_GLOBAL + KRK_VERSION, data), Resp::Okay, "VERSION write");
    check_identity(tb, version, "after a write");
  }

  // Read again after chip resets from random state
  for (unsigned round = 0; round < 2; ++round) {
    tb.progress("chip reset %u", round + 1);
    tb.reset();
    check_identity(tb, version, "after chip reset " + std::to_string(round + 1));
  }

  check_errors(tb, "version register");
  check_irq(tb);
}

}  // namespace krk::tests
