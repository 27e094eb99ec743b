// Host side of the result ring

#include "ring.h"

#include <algorithm>
#include <limits>

namespace krk {

namespace {

// Cycles a check allows for HEAD, PENDING and the interrupt register to
// follow a response
constexpr uint64_t kNotifySlack = 16;
// A software reset drops the records in the buffer, which may have waited
// this long; a disable keeps them
constexpr uint64_t kResetMargin = 800;
constexpr uint64_t kDisableMargin = 8;
constexpr uint64_t kOpenMargin = 8;

uint32_t dma(uint32_t offset) { return KRK_WIN_DMA + offset; }

}  // namespace

RingReader::RingReader(Harness& tb) : tb_(tb), alive_(std::make_shared<bool>(true)) {
  // A ring of the test's own replaces the default one
  tb.release_default_ring();

  records_.set_compare([&tb](const ResultRecord& observed, const model::Result& expected, std::string* why) {
    return tb.scoreboard.compare(observed, expected, why);
  });
  records_.set_error_sink([&tb](const std::string& message) { tb.fail("%s", message.c_str()); });

  // Start collecting the model's entries; the DMA takes none until set up
  tb.model.take_record_entries();
  closed_since_ = 0;
  std::shared_ptr<bool> alive = alive_;
  tb.on_cycle([alive, this](uint64_t cycle) {
    if (*alive) on_cycle(cycle);
  });
  tb.dma_memory.on_visible([alive, this](uint64_t addr, const Beat& beat, uint64_t cycle) {
    if (*alive) on_visible(addr, beat, cycle);
  });
}

RingReader::~RingReader() {
  *alive_ = false;
  tb_.dma_memory.on_visible(nullptr);
}

// HEAD stops at the first error response, so later answers do not count
uint64_t RingReader::answered() const {
  if (stopped_) return answered_at_stop_;
  return tb_.dma_memory.okay_records() - okay_base_;
}

void RingReader::expect_remote(const model::Result& result) {
  model::RecordEntry entry;
  entry.remote = true;
  entry.result = result;
  records_.add(entry, 0);
}

bool RingReader::excused(uint64_t cycle) const {
  if (!(enabled_ && !soft_reset_) && cycle >= closed_since_) return true;
  for (const auto& interval : excused_) {
    if (cycle >= interval.first && cycle <= interval.second) return true;
  }
  return false;
}

void RingReader::control(bool enable, bool soft_reset) {
  tb_.write(dma(KRK_DMA_CTRL), (enable ? KRK_DMA_CTRL_ENABLE : 0) | (soft_reset ? KRK_DMA_CTRL_SOFT_RESET : 0));
  note_control(enable, soft_reset);
}

void RingReader::note_control(bool enable, bool soft_reset) {
  bool was_open = enabled_ && !soft_reset_;
  enabled_ = enable;
  soft_reset_ = soft_reset;
  bool open = enabled_ && !soft_reset_;
  uint64_t now = tb_.cycle();
  uint64_t margin = soft_reset ? kResetMargin : kDisableMargin;
  if (was_open && !open) closed_since_ = now > margin ? now - margin : 0;
  if (!was_open && open) excuse(closed_since_, now + kOpenMargin);
}

void RingReader::wait_not_busy(uint64_t max_cycles) {
  uint64_t limit = tb_.cycle() + max_cycles;
  while (tb_.read(dma(KRK_DMA_STATUS)) & KRK_DMA_STATUS_BUSY) {
    if (tb_.cycle() >= limit) {
      tb_.fail("ring: STATUS busy for %llu cycles", static_cast<unsigned long long>(max_cycles));
      return;
    }
  }
}

void RingReader::set_coalescing(uint32_t count, uint32_t timer) {
  setup_.coalesce_count = count;
  setup_.coalesce_timer = timer;
  tb_.write(dma(KRK_DMA_COALESCE_COUNT), count);
  tb_.write(dma(KRK_DMA_COALESCE_TIMER), timer);
}

void RingReader::clear_view() {
  AxiMemory& memory = tb_.dma_memory;
  memory.clear(setup_.base, setup_.size);
  memory.set_ring(setup_.base, setup_.size);
  memory.expect_idle(false);
  read_ = 0;
  tail_ = 0;
  visible_ = 0;
  visible_cycles_.clear();
  types_.clear();
  okay_base_ = memory.okay_records();
  error_base_ = memory.error_responses();
  stopped_ = false;
  asleep_ = false;
  pending_ = false;
  count_reached_ = false;
  configured_ = true;
}

void RingReader::restart() {
  clear_view();
  armed_ = false;
  tb_.progress("host starts over at index 0 of the ring");
}

void RingReader::setup(const RingSetup& setup) {
  // The old ring takes what the DMA still holds
  if (enabled_ || soft_reset_) control(false, false);
  tb_.info("ring: CTRL cleared");
  wait_not_busy(20000);
  if (configured_) poll(!watching_);
  tb_.info("ring: idle, %llu records read", static_cast<unsigned long long>(read_));
  setup_ = setup;
  watching_ = false;
  clear_view();

  // Program the ring, then enable
  tb_.write(dma(KRK_DMA_RING_BASE_LO), static_cast<uint32_t>(setup.base));
  tb_.write(dma(KRK_DMA_RING_BASE_HI), static_cast<uint32_t>(setup.base >> 32));
  tb_.write(dma(KRK_DMA_RING_SIZE), setup.size);
  tb_.info("ring: set up");
  tb_.expect_read(dma(KRK_DMA_HEAD), 0, 0xffffffff, "ring set-up: HEAD");
  tb_.expect_read(dma(KRK_DMA_TAIL), 0, 0xffffffff, "ring set-up: TAIL");
  tb_.expect_read(dma(KRK_DMA_PENDING), 0, 0xffffffff, "ring set-up: PENDING");
  set_coalescing(setup.coalesce_count, setup.coalesce_timer);
  uint32_t enables = tb_.read(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE);
  tb_.write(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE, enables | KRK_IRQ_NOTIFY);
  control(true, false);
  tb_.progress("ring of %u records at 0x%llx, coalescing %u records or %u cycles", setup.size,
               static_cast<unsigned long long>(setup.base), setup.coalesce_count, setup.coalesce_timer);
}

void RingReader::watch(const RingSetup& setup) {
  setup_ = setup;
  watching_ = true;
  clear_view();

  // Program the ring and enable it, without the notification
  tb_.write(dma(KRK_DMA_RING_BASE_LO), static_cast<uint32_t>(setup.base));
  tb_.write(dma(KRK_DMA_RING_BASE_HI), static_cast<uint32_t>(setup.base >> 32));
  tb_.write(dma(KRK_DMA_RING_SIZE), setup.size);
  control(true, false);
  tb_.progress("DMA on, ring of %u records at 0x%llx read by the testbench", setup.size,
               static_cast<unsigned long long>(setup.base));
}

void RingReader::note_reset() {
  if (!configured_) return;
  uint64_t now = tb_.cycle();
  if (enabled_ && !soft_reset_) closed_since_ = now > kResetMargin ? now - kResetMargin : 0;
  enabled_ = false;
  soft_reset_ = false;
  reset_seen_ = true;
}

void RingReader::close(const std::string& what) {
  if (!configured_) return;

  // Wait until no entry is made and nothing is in flight
  uint64_t limit = tb_.cycle() + 20000;
  uint64_t quiet_from = tb_.cycle();
  size_t entries = records_.expected();
  while (tb_.cycle() < limit && tb_.cycle() - quiet_from < 600) {
    tb_.tick(16);
    poll(false);
    bool quiet = records_.expected() == entries && tb_.dma_memory.idle() && visible_ == read_;
    if (!quiet) quiet_from = tb_.cycle();
    entries = records_.expected();
  }

  // Stop the DMA and read what it still writes
  if (enabled_ && !soft_reset_) {
    control(false, false);
    wait_not_busy(20000);
  }
  tb_.tick(16);
  poll(false);

  model::RecordModel::Rules rules;
  rules.errors_may_drop = true;
  // A late event's error record is stamped when its event was pushed
  rules.timestamp_late_slack = 2000;
  model::RecordModel::Counts counts = check(what, rules);
  if (reset_seen_) {
    tb_.progress("%s: a hardware reset cleared the drop counters, so the ring is matched up to it only", what.c_str());
    return;
  }

  // Every record the ring lacks is counted once
  uint32_t ring_drops = tb_.read(dma(KRK_DMA_DROP_COUNT));
  uint32_t path_drops = tb_.read(dma(KRK_DMA_RECORD_DROP_COUNT));
  uint32_t collector_drops = tb_.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
  uint64_t missing = counts.local_missing + counts.remote_missing + counts.error_missing;
  uint64_t counted = uint64_t{ring_drops} + path_drops + collector_drops;
  tb_.check(missing == counted,
            "%s: %llu records missing, DROP_COUNT %u, RECORD_DROP_COUNT %u and ERROR_DROP_COUNT %u add up to %llu",
            what.c_str(), static_cast<unsigned long long>(missing), ring_drops, path_drops, collector_drops,
            static_cast<unsigned long long>(counted));
}

void RingReader::on_visible(uint64_t addr, const Beat& beat, uint64_t cycle) {
  if (!configured_) {
    tb_.fail("ring: record written at 0x%llx before the ring was set up", static_cast<unsigned long long>(addr));
    return;
  }
  // Bursts answered after an error response sit past the gap it leaves,
  // where the host never reads
  if (tb_.dma_memory.error_responses() != error_base_) return;
  uint64_t expected = slot_addr(visible_);
  if (addr != expected) {
    tb_.fail("ring: record %llu written at 0x%llx, expected slot 0x%llx", static_cast<unsigned long long>(visible_),
             static_cast<unsigned long long>(addr), static_cast<unsigned long long>(expected));
  }
  unsigned phase = beat[3] >> 31;
  if (phase != phase_of(visible_)) {
    tb_.fail("ring: record %llu at 0x%llx has phase %u on lap %llu", static_cast<unsigned long long>(visible_),
             static_cast<unsigned long long>(addr), phase, static_cast<unsigned long long>(visible_ / setup_.size));
  }
  if (visible_ - tail_ >= setup_.size - 1) {
    tb_.fail("ring: record %llu leaves fewer than one free slot at 0x%llx (TAIL returned %llu)",
             static_cast<unsigned long long>(visible_), static_cast<unsigned long long>(addr),
             static_cast<unsigned long long>(tail_));
  }
  ++visible_;
  visible_cycles_.push_back(cycle);
}

void RingReader::on_cycle(uint64_t cycle) {
  for (const model::RecordEntry& entry : tb_.model.take_record_entries()) {
    uint64_t ts = entry.error && tb_.model.ts_known() ? tb_.model.ts_at(entry.error_record.cycle) : 0;
    records_.add(entry, ts);
  }
  if (!configured_) return;
  if (watching_) {
    if ((cycle & 15) == 0) poll(false);
    return;
  }
  if (!stopped_ && tb_.dma_memory.error_responses() != error_base_) {
    answered_at_stop_ = answered();
    stopped_ = true;
  }

  // PENDING as the host can bound it: answered records not yet returned
  uint64_t pending = answered() - tail_;
  if (pending > 0 && !pending_) pending_since_ = cycle;
  pending_ = pending > 0;

  // The notification fires only when armed and when a rule allows it
  bool irq = tb_.irq();
  uint64_t count = std::max<uint64_t>(setup_.coalesce_count, 1);
  if (pending >= count && !count_reached_) count_since_ = cycle;
  count_reached_ = pending >= count;
  // NOTIFY shows a few cycles after the notification fires, so any of the
  // last few cycles may have fired it
  recent_.push_back(Recent{pending, pending_since_});
  if (recent_.size() > 8) recent_.pop_front();
  if (irq && !last_irq_) {
    if (!armed_) {
      tb_.fail("ring: irq_o rose with the notification not armed");
    } else {
      bool allowed = false;
      for (const Recent& state : recent_) {
        bool by_count = state.pending >= count;
        bool by_timer = state.pending > 0 && cycle - state.since + 2 >= setup_.coalesce_timer;
        bool at_arm = state.pending > 0 && state.since <= arm_cycle_ + kNotifySlack;
        allowed |= by_count || by_timer || at_arm;
      }
      if (!allowed) {
        tb_.fail("ring: NOTIFY fired with %llu records pending for %llu cycles (count %u, timer %u)",
                 static_cast<unsigned long long>(pending),
                 static_cast<unsigned long long>(pending > 0 ? cycle - pending_since_ : 0), setup_.coalesce_count,
                 setup_.coalesce_timer);
      }
    }
    armed_ = false;
  }
  last_irq_ = irq;

  // An armed host never sleeps past the rule with records pending
  if (asleep_ && armed_ && pending > 0) {
    uint64_t due = pending_since_ + setup_.coalesce_timer;
    if (count_reached_) due = std::min(due, count_since_);
    // HEAD moves the cycle after the response, and an arm that meets the
    // change sees the old PENDING, so only records pending before the arm
    // was issued make it fire at once
    if (pending_since_ + 1 < arm_issue_cycle_) due = arm_cycle_;
    if (cycle > due + kNotifySlack && sleep_reports_ == 0) {
      ++sleep_reports_;
      tb_.fail("ring: host asleep with %llu records pending since cycle %llu and no NOTIFY (armed in cycle %llu)",
               static_cast<unsigned long long>(pending), static_cast<unsigned long long>(pending_since_),
               static_cast<unsigned long long>(arm_cycle_));
    }
  }
}

unsigned RingReader::poll(bool return_tail) {
  if (!configured_ || !reading_) return 0;
  unsigned found = 0;
  for (;;) {
    Beat beat = tb_.dma_memory.read(slot_addr(read_));
    if ((beat[3] >> 31) != phase_of(read_)) break;
    records_.observe(beat);
    if (record_hook_) record_hook_(beat);
    types_.push_back((beat[3] >> 28) & 7);
    if (((beat[3] >> 28) & 7) == RECORD_OVERFLOW) {
      ++overflow_records_;
      overflow_total_ += beat[0];
      overflow_path_total_ += beat[1];
      tb_.progress("overflow record counts %u records dropped on a full ring and %u in the record path", beat[0],
                   beat[1]);
    }
    ++read_;
    if (!visible_cycles_.empty()) visible_cycles_.pop_front();
    ++found;
  }
  if (read_ > visible_) {
    tb_.fail("ring: host read %llu records, only %llu were written", static_cast<unsigned long long>(read_),
             static_cast<unsigned long long>(visible_));
  }
  if (found > 0 && return_tail) {
    tb_.write(dma(KRK_DMA_TAIL), static_cast<uint32_t>(read_ % setup_.size));
    tail_ = read_;
  }
  return found;
}

uint64_t RingReader::return_tail(uint64_t records) {
  if (!configured_ || tail_ >= read_) return 0;
  uint64_t returned = std::min(records, read_ - tail_);
  tail_ += returned;
  tb_.write(dma(KRK_DMA_TAIL), static_cast<uint32_t>(tail_ % setup_.size));
  return returned;
}

std::optional<size_t> RingReader::issue_tail(uint64_t records) {
  if (!configured_ || tail_ >= read_) return std::nullopt;
  tail_ += std::min(records, read_ - tail_);
  return tb_.axil.issue_write(dma(KRK_DMA_TAIL), static_cast<uint32_t>(tail_ % setup_.size));
}

void RingReader::sleep_until(uint64_t end) {
  while (asleep_ && tb_.cycle() < end) {
    if (tb_.irq()) {
      asleep_ = false;
      ++wakes_;
      tb_.write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
      return;
    }
    tb_.tick();
  }
}

void RingReader::run(uint64_t cycles) {
  uint64_t end = tb_.cycle() + cycles;
  while (tb_.cycle() < end) {
    if (asleep_) {
      sleep_until(end);
      continue;
    }
    if (!reading_ || !configured_ || !enabled_) {
      tb_.tick();
      continue;
    }
    if (poll() > 0) continue;

    // Nothing left: arm, then sleep
    arm();
    asleep_ = true;
  }
}

void RingReader::arm() {
  armed_ = true;
  arm_cycle_ = tb_.cycle();
  arm_issue_cycle_ = arm_cycle_;
  sleep_reports_ = 0;
  tb_.write(dma(KRK_DMA_NOTIFY_ARM), 1);
  arm_cycle_ = tb_.cycle();
}

bool RingReader::arm_and_sleep(uint64_t max_cycles) {
  arm();
  asleep_ = true;
  uint64_t wakes = wakes_;
  sleep_until(tb_.cycle() + max_cycles);
  return wakes_ != wakes;
}

void RingReader::drain(uint64_t quiet_cycles, uint64_t max_cycles) {
  uint64_t limit = tb_.cycle() + max_cycles;
  uint64_t quiet_from = tb_.cycle();
  while (tb_.cycle() < limit) {
    run(32);
    bool quiet = tb_.dma_memory.idle() && visible_ == read_ && answered() == visible_;
    if (!quiet) quiet_from = tb_.cycle();
    if (tb_.cycle() - quiet_from >= quiet_cycles) {
      asleep_ = false;
      return;
    }
  }
  tb_.fail("ring: no quiet point within %llu cycles (%llu records written, %llu read)",
           static_cast<unsigned long long>(max_cycles), static_cast<unsigned long long>(visible_),
           static_cast<unsigned long long>(read_));
}

model::RecordModel::Counts RingReader::check(const std::string& what, const model::RecordModel::Rules& rules) {
  size_t observed = records_.observed();
  model::RecordModel::Counts counts = records_.match(rules, [this](uint64_t cycle) { return excused(cycle); });
  tb_.progress("%s: %s", what.c_str(), counts.str().c_str());
  tb_.progress("%s: %zu records read since the last check; host read %llu of %llu records written since the ring "
               "set-up, %llu wakes", what.c_str(), observed, static_cast<unsigned long long>(read_),
               static_cast<unsigned long long>(visible_), static_cast<unsigned long long>(wakes_));
  // An overflow record also reports drops in the record path
  if (!rules.ring_may_fill && counts.local_excused == 0 && counts.error_excused == 0) {
    tb_.expect_read(dma(KRK_DMA_DROP_COUNT), 0, 0xffffffff, what + ": DROP_COUNT");
    tb_.check(counts.overflow_total == 0, "%s: overflow records count %llu ring drops with no drop", what.c_str(),
              static_cast<unsigned long long>(counts.overflow_total));
  }
  return counts;
}

void RingReader::check_registers(const std::string& what, bool error_expected) {
  uint32_t size = setup_.size;
  uint32_t head = tb_.read(dma(KRK_DMA_HEAD));
  uint32_t tail = tb_.read(dma(KRK_DMA_TAIL));
  uint32_t pending = tb_.read(dma(KRK_DMA_PENDING));
  uint32_t status = tb_.read(dma(KRK_DMA_STATUS));
  uint64_t answered_now = answered();
  tb_.check(head == answered_now % size, "%s: HEAD %u, expected %llu", what.c_str(), head,
            static_cast<unsigned long long>(answered_now % size));
  tb_.check(tail == tail_ % size, "%s: TAIL %u, expected %llu", what.c_str(), tail,
            static_cast<unsigned long long>(tail_ % size));
  tb_.check(pending == answered_now - tail_, "%s: PENDING %u, expected %llu", what.c_str(), pending,
            static_cast<unsigned long long>(answered_now - tail_));
  uint32_t expected = (error_expected ? KRK_DMA_STATUS_ERROR : 0) | (armed_ ? KRK_DMA_STATUS_ARMED : 0);
  tb_.check(status == expected, "%s: STATUS 0x%x, expected 0x%x", what.c_str(), status, expected);
}

void RingReader::check_losses_counted(const model::RecordModel::Counts& counts, uint32_t ring_drops,
                                      uint32_t path_drops, uint32_t collector_drops) {
  uint64_t missing = counts.local_missing + counts.remote_missing + counts.error_missing;
  uint64_t counted = counts.overflow_total + counts.overflow_path_total + collector_drops;
  tb_.check(counts.overflow_total == ring_drops, "overflow records count %llu dropped at the ring, DROP_COUNT %u",
            static_cast<unsigned long long>(counts.overflow_total), ring_drops);
  tb_.check(counts.overflow_path_total == path_drops,
            "overflow records count %llu dropped in the record path, RECORD_DROP_COUNT %u",
            static_cast<unsigned long long>(counts.overflow_path_total), path_drops);
  tb_.check(missing == counted, "%llu records missing, the overflow records and ERROR_DROP_COUNT hold %llu",
            static_cast<unsigned long long>(missing), static_cast<unsigned long long>(counted));
}

}  // namespace krk
