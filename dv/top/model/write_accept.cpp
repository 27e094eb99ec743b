// Host writes at their accept cycle

#include "krk_regs.h"
#include "chip.h"
#include "impl.h"

namespace krk::model {

namespace {

// The register bus hands a write to its unit in the second cycle after the
// AW and W handshakes, and the unit's registers show it from the cycle after
constexpr uint64_t kRequestAtUnit = 2;
// The timebase registers LOAD_NOW, and the timestamp shows LOAD_VALUE in the
// cycle after that
constexpr uint64_t kLoadNowShows = 4;
// FROZEN_RUN applies from the sample of that same cycle
constexpr uint64_t kFrozenRunApplies = 4;
// The readout registers copy the shadow set at the end of the cycle in which
// they get COMMIT, so a result that enters the discriminator from the next
// cycle on takes the new set
constexpr uint64_t kCommitApplies = 3;
constexpr unsigned kFeedlines = 2;

}  // namespace

bool Chip::performed_at_unit(uint32_t addr) {
  if (addr & 3) return false;
  uint32_t window = addr & 0xfff000u;
  if (window == KRK_WIN_GLOBAL || window == KRK_WIN_TIMEBASE || window == KRK_WIN_ROUTER) return true;
  if (addr < KRK_WIN_SEQUENCER || addr >= KRK_WIN_SEQUENCER + kSequencers * KRK_SEQUENCER_STRIDE) return false;

  // The specification gives no cycle for a host cancel or flush at the
  // queues, so those two stay at the response
  uint32_t offset = addr & 0xfffu;
  return offset != KRK_SQ_QUEUE_CANCEL && offset != KRK_SQ_QUEUE_FLUSH;
}

void Chip::host_write_accepted(uint32_t addr, uint32_t data, uint8_t strobe, uint64_t cycle) {
  if (strobe != 0xF) return;

  // Queue a register write for the cycle its unit performs it
  if (performed_at_unit(addr)) pending_writes_.push_back(PendingWrite{cycle + kRequestAtUnit, addr, data});

  // Queue a FROZEN_RUN write for its first cycle
  for (unsigned f = 0; f < kFeedlines; ++f) {
    if (addr != krk_ingress_reg(f, KRK_IN_FROZEN_RUN)) continue;
    Ingress& g = impl_->ingress[f];
    g.run_writes.push_back(Ingress::RunWrite{cycle + kFrozenRunApplies, data & 0xffff});
    g.last_run_write = cycle + kFrozenRunApplies;
    return;
  }

  // Schedule COMMIT with the shadow set of its accept cycle
  uint32_t readout_end = KRK_WIN_READOUT + kChannels * KRK_READOUT_STRIDE;
  if (impl_->full && addr >= KRK_WIN_READOUT && addr < readout_end &&
      (addr - KRK_WIN_READOUT) % KRK_READOUT_STRIDE == KRK_RO_COMMIT) {
    if (!(data & 1)) return;
    Channel& c = impl_->channels[(addr - KRK_WIN_READOUT) / KRK_READOUT_STRIDE];
    c.commits.push_back(Commit{cycle + kCommitApplies, c.shadow});
    return;
  }

  // Schedule a link control write
  bool transmit = addr == KRK_WIN_LINK + KRK_LK_TX_CTRL && impl_->full;
  if (transmit || addr == KRK_WIN_LINK + KRK_LK_RX_CTRL) {
    impl_->link.control_writes.push_back(LinkControlWrite{cycle + kLinkControlDelay, addr - KRK_WIN_LINK, data});
    return;
  }

  // Schedule LOAD_NOW
  if (addr != KRK_WIN_TIMEBASE + KRK_TB_CTRL) return;
  if (!(data & KRK_TB_CTRL_LOAD_NOW)) return;
  Timebase& t = impl_->timebase;
  t.pending = Timebase::Segment{cycle + kLoadNowShows, t.load_value};
}

// Put the register writes performed before this cycle in force
void Chip::perform_writes(uint64_t cycle) {
  while (!pending_writes_.empty() && pending_writes_.front().cycle < cycle) {
    const PendingWrite& write = pending_writes_.front();
    impl_->host_write(write.addr, write.data, write.cycle);
    pending_writes_.pop_front();
  }
}

std::optional<uint64_t> Chip::frozen_run_cycle(unsigned feedline) const {
  return impl_->ingress[feedline & 1].last_run_write;
}

// Put the FROZEN_RUN writes due by this cycle in force before its samples
void Chip::Impl::apply_run_writes() {
  for (Ingress& g : ingress) {
    while (!g.run_writes.empty() && g.run_writes.front().cycle <= cycle) {
      g.frozen_run = g.run_writes.front().value;
      g.run_writes.pop_front();
    }
  }
}

}  // namespace krk::model
