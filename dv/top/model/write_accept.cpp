// Host writes at their accept cycle

#include "krk_regs.h"
#include "chip.h"
#include "impl.h"

namespace krk::model {

namespace {

// The register bus hands a write to its unit in the second cycle after the
// AW and W handshakes, the timebase registers it, and the timestamp shows
// LOAD_VALUE in the cycle after that
constexpr uint64_t kLoadNowShows = 4;

}  // namespace

void Chip::host_write_accepted(uint32_t addr, uint32_t data, uint8_t strobe, uint64_t cycle) {
  if (strobe != 0xF || addr != KRK_WIN_TIMEBASE + KRK_TB_CTRL) return;
  if (!(data & KRK_TB_CTRL_LOAD_NOW)) return;
  Timebase& t = impl_->timebase;
  t.pending = Timebase::Segment{cycle + kLoadNowShows, t.load_value};
}

}  // namespace krk::model
