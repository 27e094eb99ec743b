// Host writes at their accept cycle

#include <iterator>

#include "krk_regs.h"
#include "chip.h"
#include "impl.h"

namespace krk::model {

namespace {

// A write reaches its unit in h + 2. The global, router, readout and capture
// registers perform it there, and the timebase, ingress, NCO and sequencer
// windows register it once more and perform it in h + 3, so their pulses act
// in h + 3. A model step puts a write in force before it moves the port
// cycle, so a clear that acts in cycle c is stepped in c + 1 and wins over
// the increments of c. The NCO applies a value in force from cycle c from
// the sample of port cycle c on. The ingress subtracts and updates the DC
// estimate and counts errors one cycle after the port cycle of their samples,
// so its DC_CTRL, DC_VALUE and counter writes act on the samples of port
// cycle h + 3 on, one cycle before FROZEN_RUN.
constexpr uint64_t kGlobalInForce = 3;
constexpr uint64_t kWindowInForce = 4;
constexpr uint64_t kPulseActs = 3;
constexpr uint64_t kIngressInForce = 3;
// QUEUE_CANCEL reaches its queues in h + 4, and the queue step of cycle c
// makes the queue decision of cycle c - 1
constexpr uint64_t kQueueCancelStep = 5;
// The queue step of cycle c makes the queue decision of cycle c - 1, so a
// LATE_FIRE in force from h + 4 reaches the queue steps from h + 5
constexpr uint64_t kLateFireStep = 5;
// The timebase registers LOAD_NOW, and the timestamp shows LOAD_VALUE in the
// cycle after that
constexpr uint64_t kLoadNowShows = 4;
// FROZEN_RUN applies from the sample of that same cycle
constexpr uint64_t kFrozenRunApplies = 4;
// The readout registers copy the shadow set at the end of the cycle in which
// they get COMMIT, so a result that enters the discriminator from the next
// cycle on takes the new set
constexpr uint64_t kCommitApplies = 3;

}  // namespace

bool Chip::performed_at_unit(uint32_t addr) const {
  if (addr & 3) return false;
  uint32_t window = addr & 0xfff000u;
  if (window == KRK_WIN_GLOBAL || window == KRK_WIN_TIMEBASE || window == KRK_WIN_ROUTER) return true;
  if (sequencer_window(addr)) return true;
  if (!impl_->full) return false;
  return window == KRK_WIN_INGRESS || window == KRK_WIN_NCO || window == KRK_WIN_READOUT || window == KRK_WIN_CAPTURE;
}

uint64_t Chip::in_force_after(uint32_t addr) const {
  uint32_t window = addr & 0xfff000u;
  if (sequencer_window(addr)) return (addr & 0xfffu) == KRK_SQ_QUEUE_CANCEL ? kQueueCancelStep : kWindowInForce;
  if (window == KRK_WIN_INGRESS) return kIngressInForce;
  bool registered = window == KRK_WIN_TIMEBASE || window == KRK_WIN_NCO;
  return registered ? kWindowInForce : kGlobalInForce;
}

void Chip::queue_write(std::deque<PendingWrite>& queue, const PendingWrite& write) {
  auto position = queue.end();
  while (position != queue.begin() && std::prev(position)->cycle > write.cycle) --position;
  queue.insert(position, write);
}

void Chip::host_write_accepted(uint32_t addr, uint32_t data, uint8_t strobe, uint64_t cycle) {
  if (strobe != 0xF) return;

  // Split a sequencer CTRL write into its pulses and its levels. A START in
  // a write that sets SOFT_RESET is lost.
  bool sequencer = sequencer_window(addr).has_value();
  if (sequencer && (addr & 0xfffu) == KRK_SQ_CTRL) {
    uint32_t pulses = data & (KRK_SQ_CTRL_START | KRK_SQ_CTRL_STOP);
    if (data & KRK_SQ_CTRL_SOFT_RESET) pulses &= ~KRK_SQ_CTRL_START;
    if (pulses) queue_write(pending_pulses_, PendingWrite{cycle + kPulseActs, addr, pulses, WriteKind::Register});
    queue_write(pending_writes_, PendingWrite{cycle + kWindowInForce, addr, data & KRK_SQ_CTRL_SOFT_RESET,
                                              WriteKind::Register});
    queue_write(pending_writes_, PendingWrite{cycle + kLateFireStep, addr, data & KRK_SQ_CTRL_LATE_FIRE,
                                              WriteKind::LateFire});
    return;
  }

  // Queue a register write for the first cycle it is in force
  if (performed_at_unit(addr)) {
    queue_write(pending_writes_, PendingWrite{cycle + in_force_after(addr), addr, data, WriteKind::Register});
  }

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
  t.schedule(Timebase::Segment{cycle + kLoadNowShows, t.load_value, true});
}

// Put the register writes due by this cycle in force
void Chip::perform_writes(uint64_t cycle) {
  while (!pending_writes_.empty() && pending_writes_.front().cycle <= cycle) {
    PendingWrite write = pending_writes_.front();
    pending_writes_.pop_front();
    if (write.kind == WriteKind::LateFire) {
      impl_->sequencers[*sequencer_window(write.addr)].late_fire = write.data != 0;
      continue;
    }
    impl_->host_write(write.addr, write.data, cycle);
  }
}

// Collect the START and STOP pulses that act in this cycle
void Chip::take_pulses(uint64_t cycle, uint32_t& starts, uint32_t& stops) {
  while (!pending_pulses_.empty() && pending_pulses_.front().cycle <= cycle) {
    const PendingWrite& pulse = pending_pulses_.front();
    uint32_t bit = 1u << *sequencer_window(pulse.addr);
    if (pulse.data & KRK_SQ_CTRL_START) starts |= bit;
    if (pulse.data & KRK_SQ_CTRL_STOP) stops |= bit;
    pending_pulses_.pop_front();
  }
}

std::optional<uint64_t> Chip::frozen_run_cycle(unsigned feedline) const {
  return impl_->ingress[feedline % kFeedlines].last_run_write;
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
