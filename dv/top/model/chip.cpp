// Reference model: timebase, host registers and queries

#include <cstdio>

#include "../records.h"
#include "impl.h"
#include "krk_regs.h"

namespace krk::model {

namespace {

}  // namespace

// Printing

std::string ExpectedTrigger::str() const {
  char text[200];
  if (first == last) {
    std::snprintf(text, sizeof text, "port %u cycle %llu", port, static_cast<unsigned long long>(first));
  } else {
    std::snprintf(text, sizeof text, "port %u cycles %llu to %llu", port, static_cast<unsigned long long>(first),
                  static_cast<unsigned long long>(last));
  }
  char payload[160];
  std::snprintf(payload, sizeof payload, " phase %u wave 0x%03x amp 0x%04x frame 0x%04x id %u%s", fine_delay, wave,
                amplitude, frame_phase, id, late ? " late" : "");
  return std::string(text) + payload;
}

std::string Result::str() const {
  char text[240];
  std::snprintf(text, sizeof text, "tag %u.%u state %u%s flags %s epoch %u IQ (%lld, %lld) +-%.1f%s open %llu cycle %llu",
                channel, serial, state, state_certain ? "" : "?", flags_str(flags).c_str(), epoch,
                static_cast<long long>(i), static_cast<long long>(q), iq_tolerance, iq_checked ? "" : " unchecked",
                static_cast<unsigned long long>(open_time), static_cast<unsigned long long>(cycle));
  return text;
}

std::string ExpectedError::str() const {
  char text[160];
  std::snprintf(text, sizeof text, "source %u.%u cause 0x%02x detail 0x%011llx (mask 0x%011llx) cycle %llu",
                source >> SOURCE_UNIT_SHIFT, source & SOURCE_INSTANCE_MASK, cause,
                static_cast<unsigned long long>(detail),
                static_cast<unsigned long long>(detail_mask & kErrorDetailMask),
                static_cast<unsigned long long>(cycle));
  return text;
}

// Timebase

uint64_t Timebase::at(uint64_t cycle) const {
  for (auto load = pending.rbegin(); load != pending.rend(); ++load) {
    if (cycle >= load->cycle) return load->value + (cycle - load->cycle);
  }
  for (auto segment = history.rbegin(); segment != history.rend(); ++segment) {
    if (cycle >= segment->cycle) return segment->value + (cycle - segment->cycle);
  }
  return base_value + (cycle - base_cycle);
}

// Loads that show in a cycle after after and up to last
unsigned Timebase::loads_between(uint64_t after, uint64_t last) const {
  unsigned count = 0;
  for (const Segment& segment : history) count += segment.cycle > after && segment.cycle <= last;
  for (const Segment& load : pending) count += load.cycle > after && load.cycle <= last;
  return count;
}

// Keep the loads in the order they show. A LOAD_NOW and a sync load that
// show in the same cycle are one load, of the LOAD_NOW value.
void Timebase::schedule(const Segment& load) {
  auto position = pending.begin();
  while (position != pending.end() && position->cycle < load.cycle) ++position;
  if (position != pending.end() && position->cycle == load.cycle) {
    if (load.host || !position->host) *position = load;
    return;
  }
  pending.insert(position, load);
}

void Chip::Impl::fail(const std::string& message) const {
  if (error) error(message);
}

void Chip::Impl::note(const std::string& message) const {
  if (log) log(message);
}

uint64_t Chip::Impl::cycle_of(uint64_t ts) const {
  const Timebase& t = timebase;
  if (!t.pending.empty()) return t.pending.back().cycle + (ts - t.pending.back().value);
  return t.base_cycle + (ts - t.base_value);
}

void Chip::Impl::raise_error(unsigned source, unsigned cause, uint64_t detail, uint64_t detail_mask) {
  ExpectedError record;
  record.source = source;
  record.cause = cause;
  record.detail = detail & kErrorDetailMask;
  record.detail_mask = detail_mask;
  record.cycle = cycle;
  collector.count++;
  collector.taken.push_back(record);

  // Each source stages one record, and a second one while the first waits
  // is dropped. Which records wait depends on the cycle-level order in
  // which a burst reaches the collector, so a drop is only ever possible.
  Collector& c = collector;
  if (c.staged.empty()) {
    c.burst.clear();
    c.drop_possible = false;
  }
  for (const ExpectedError& staged : c.staged) {
    if (staged.source == source) {
      c.drop_possible = true;
      c.irq_uncertain |= 1u << 9;
    }
  }
  c.staged.push_back(record);
  note("error record " + record.str());
}

void Chip::Impl::move_error() {
  Collector& c = collector;
  if (c.staged.empty()) return;
  ExpectedError record = c.staged.front();
  c.staged.pop_front();
  c.burst.push_back(record);
  c.last = record;

  // LAST_ERROR holds one of the records of the last cycle, or, after a
  // possible drop, any record of the burst
  c.last_cycle_records.clear();
  for (const ExpectedError& other : c.burst) {
    if (c.drop_possible || other.cycle == record.cycle) c.last_cycle_records.push_back(other);
  }
  c.last_ambiguous = c.last_cycle_records.size() > 1;
}

void Chip::Impl::copy_records(size_t results_before, size_t errors_before) {
  if (!collect_records) return;
  for (size_t n = errors_before; n < collector.taken.size(); ++n) {
    RecordEntry entry;
    entry.error = true;
    entry.error_record = collector.taken[n];
    record_entries.push_back(entry);
  }
  for (size_t n = results_before; n < results.size(); ++n) {
    RecordEntry entry;
    entry.result = results[n];
    record_entries.push_back(entry);
  }
}

void Chip::Impl::apply_load(uint64_t value) {
  Timebase& t = timebase;
  t.history.push_back(Timebase::Segment{cycle, value});
  if (t.history.size() > 64) t.history.pop_front();
  t.base_cycle = cycle;
  t.base_value = value;
  t.last_load_cycle = cycle;
  t.loaded_this_cycle = true;
  t.epoch = (t.epoch + 1) & 3;
  ++t.load_total;

  // Every load clears the kept results and restarts the NCOs
  for (auto& kept_result : kept) kept_result.reset();
  for (auto& result : last_result) result.reset();
  for (auto& kept_result : kept_parity) kept_result.reset();
  link_load();
  for (auto& n : nco) {
    n.frequency_latched = n.frequency;
    n.phase_latched = n.phase;
    n.feedline_latched = n.feedline;
    n.known = true;
  }
  note("timestamp load shows " + std::to_string(value) + ", epoch " + std::to_string(t.epoch));
}

void Chip::Impl::step_timebase(bool sync) {
  Timebase& t = timebase;
  t.loaded_this_cycle = false;
  if (!t.pending.empty() && t.pending.front().cycle == cycle) {
    uint64_t value = t.pending.front().value;
    t.pending.pop_front();
    t.known = true;
    apply_load(value);
  }

  // Deglitch the sync input
  unsigned width = t.sync_width == 0 ? 1 : t.sync_width;
  if (sync) {
    if (t.high_run == 0) t.edge_cycle = cycle;
    ++t.high_run;
    if (t.high_run == width) {
      uint64_t edge = t.edge_cycle;
      uint64_t edge_ts = t.at(edge);
      t.sync_count = saturating_increment(t.sync_count);
      if (t.sync_arm) {
        // Alignment: TS(e) reads LOAD_VALUE from cycle e + width + 1 on
        t.schedule(Timebase::Segment{edge + width + 1, t.load_value + width + 1});
        t.sync_arm = false;
        t.aligned = true;
        t.expected = t.load_value + t.sync_period;
        t.missing_margin = t.sync_period / 2;
        note("sync accepted, aligning");
      } else if (t.aligned && t.sync_period != 0 && t.known) {
        if (edge_ts != t.expected) {
          t.alarm = true;
          t.alarm_count = saturating_increment(t.alarm_count);
          raise_error(SOURCE_TIMEBASE, CAUSE_SYNC_ALARM, edge_ts);
          raise_irq(3);
          if (t.realign) t.schedule(Timebase::Segment{edge + width + 1, t.expected + width + 1});
          note("sync alarm: edge at " + std::to_string(edge_ts) + ", expected " + std::to_string(t.expected));
        }
        t.expected += t.sync_period;
        t.missing_margin = t.sync_period / 2;
      }
    }
  } else {
    if (t.high_run > 0 && t.high_run < width) t.glitch_count = saturating_increment(t.glitch_count);
    t.high_run = 0;
  }

  // Missing sync. The half period is the one in force when E was set, so a
  // period written after an alignment is measured against the old E.
  if (t.aligned && t.sync_period != 0 && t.known) {
    uint64_t limit = t.expected + t.missing_margin;
    if (static_cast<int64_t>(t.at(cycle) - limit) > 0) {
      t.missing_count = saturating_increment(t.missing_count);
      raise_error(SOURCE_TIMEBASE, CAUSE_SYNC_MISSING, t.expected);
      raise_irq(3);
      t.expected += t.sync_period;
      t.missing_margin = t.sync_period / 2;
    }
  }
}

// Reset

void Chip::Impl::reset_sequencer(Sequencer& s) {
  s.state = SEQ_IDLE;
  s.cause = 0;
  s.pc = 0;
  s.regs.fill(0);
  s.unknown.fill(0);
  s.frames.fill(0);
  s.cursor = 0;
  s.cursor_phase = 0;
  s.trigger.entries.clear();
  s.acquire.entries.clear();
  for (Queue* queue : {&s.trigger, &s.acquire}) {
    queue->buffer.clear();
    queue->takes.clear();
    queue->holds.clear();
    queue->last_take = queue->last_take_late = 0;
    queue->take_from = queue->take_from_late = 0;
    queue->end_slot_first = queue->end_slot_last = 0;
  }
  for (auto& slot : s.slots) slot = RequestSlot{};
  s.stalled_push.reset();
  s.stalled_cancel.reset();
  for (auto& unit : parity) {
    if (unit.bound && unit.owner == s.index) unit.armed = false;
  }
}

// SOFT_RESET level in force from this cycle. A held reset stops execution
// and cancels the owned parity units at once, and clears the sequencer and
// its queues from the next cycle, so a trigger that its queue decided in the
// cycle before still goes out. A released sequencer stays in RESET for one
// more cycle.
void Chip::Impl::sequencer_control(Sequencer& s, bool soft_reset) {
  if (soft_reset == s.soft_reset) return;
  s.soft_reset = soft_reset;
  if (soft_reset) {
    s.flush_from = cycle + 1;
    for (auto& unit : parity) {
      if (unit.bound && unit.owner == s.index) unit.armed = false;
    }
    note("sequencer " + std::to_string(s.index) + " software reset in force");
    return;
  }
  s.idle_from = cycle + 1;
  note("sequencer " + std::to_string(s.index) + " software reset released");
}

void Chip::Impl::hard_reset() {
  collector = Collector{};
  word_origin.reset();
  Timebase fresh;
  timebase = fresh;
  for (auto& i : ingress) i = Ingress{};
  for (auto& n : nco) n = Nco{};
  for (auto& c : channels) {
    // Memory contents survive a reset
    std::array<Weight, kWeightDepth> weights = c.weights;
    c = Channel{};
    c.weights = weights;
  }
  for (unsigned index = 0; index < kSequencers; ++index) {
    Sequencer& s = sequencers[index];
    std::array<uint64_t, kImemWords> imem = s.imem;
    std::array<bool, kImemWords> bad = s.imem_bad;
    std::vector<uint64_t> program = s.program;
    s = Sequencer{};
    s.index = index;
    s.imem = imem;
    s.imem_bad = bad;
    s.program = program;
    s.acquire.acquire = true;
  }
  for (auto& unit : parity) unit = ParityUnit{};
  for (auto& k : kept) k.reset();
  for (auto& k : kept_parity) k.reset();
  for (auto& r : last_result) r.reset();
  for (auto& bus : bus_local) bus.clear();
  for (auto& bus : bus_parity) bus.clear();
  start = StartRequest{};
  stop_done.clear();
  link_reset();
  reset_capture();
}

// Host register writes

void Chip::Impl::host_write(uint32_t addr, uint32_t data, uint64_t at) {
  uint32_t window = addr & 0xfff000u;
  uint32_t offset = addr & 0xfffu;

  // Instruction memory
  if (addr >= KRK_WIN_IMEM && addr < KRK_WIN_IMEM + kSequencers * KRK_IMEM_STRIDE) {
    Sequencer& s = sequencers[(addr - KRK_WIN_IMEM) / KRK_IMEM_STRIDE];
    unsigned index = ((addr - KRK_WIN_IMEM) % KRK_IMEM_STRIDE) / 8;
    if (addr & 4) {
      s.imem[index] = (uint64_t{data} << 32) | s.imem_low;
      s.imem_bad[index] = s.parity_inject;
      if (s.program.size() <= index) s.program.resize(index + 1);
      s.program[index] = s.imem[index];
    } else {
      s.imem_low = data;
    }
    return;
  }

  // Weight memory
  if (addr >= KRK_WIN_WEIGHTS && addr < KRK_WIN_WEIGHTS + kChannels * KRK_WEIGHTS_STRIDE) {
    Channel& c = channels[(addr - KRK_WIN_WEIGHTS) / KRK_WEIGHTS_STRIDE];
    unsigned index = ((addr - KRK_WIN_WEIGHTS) % KRK_WEIGHTS_STRIDE) / 4;
    c.weights[index].i = static_cast<int16_t>(data & 0xffff);
    c.weights[index].q = static_cast<int16_t>(data >> 16);
    c.weights[index].known = true;
    return;
  }

  // Sequencer windows
  if (auto index = sequencer_window(addr)) {
    Sequencer& s = sequencers[*index];
    switch (offset) {
      case KRK_SQ_CTRL: sequencer_control(s, data & KRK_SQ_CTRL_SOFT_RESET); break;
      case KRK_SQ_START_PC: s.start_pc = data & 0xfff; break;
      case KRK_SQ_PARITY_INJECT: s.parity_inject = data & 1; break;
      case KRK_SQ_TQ_LATE_COUNT: s.trigger.late_count = 0; break;
      case KRK_SQ_TQ_CANCEL_MISS: s.trigger.cancel_miss = 0; break;
      case KRK_SQ_AQ_LATE_COUNT: s.acquire.late_count = 0; break;
      case KRK_SQ_AQ_CANCEL_MISS: s.acquire.cancel_miss = 0; break;
      case KRK_SQ_QUEUE_CANCEL:
        cancel(s, data & 0xff, data & KRK_SQ_QUEUE_CANCEL_ACQUIRE, data & KRK_SQ_QUEUE_CANCEL_TRIGGER, true);
        break;
      case KRK_SQ_QUEUE_FLUSH:
        if (((data & KRK_SQ_QUEUE_FLUSH_TRIGGER) && !s.trigger.buffer.empty()) ||
            ((data & KRK_SQ_QUEUE_FLUSH_ACQUIRE) && !s.acquire.buffer.empty())) {
          fail("sequencer " + std::to_string(s.index) +
               ": QUEUE_FLUSH meets events in a push buffer, so whether they are flushed is not fixed");
        }
        if (data & KRK_SQ_QUEUE_FLUSH_TRIGGER) {
          s.trigger.entries.clear();
          s.trigger.takes.clear();
          s.trigger.holds.clear();
          s.trigger.last_take = s.trigger.last_take_late = 0;
        }
        if (data & KRK_SQ_QUEUE_FLUSH_ACQUIRE) {
          s.acquire.entries.clear();
          s.acquire.takes.clear();
          s.acquire.holds.clear();
          s.acquire.last_take = s.acquire.last_take_late = 0;
        }
        break;
      default:
        if (offset >= KRK_SQ_REG(0) && offset <= KRK_SQ_REG(15)) {
          bool held = s.soft_reset || s.state == SEQ_RESET;
          if (!is_running(s) && !held) set_reg(s, (offset - KRK_SQ_REG(0)) / 4, data);
        }
        break;
    }
    return;
  }

  switch (window) {
    case KRK_WIN_LINK:
      link_host_write(offset, data);
      break;
    case KRK_WIN_GLOBAL:
      switch (offset) {
        case KRK_IRQ_STATUS:
          collector.irq_status &= ~data;
          collector.irq_uncertain &= ~data;
          break;
        case KRK_IRQ_ENABLE: collector.irq_enable = data & 0x3ff; break;
        case KRK_START_TIME_LO: start_time = (start_time & ~uint64_t{0xffffffff}) | data; break;
        case KRK_START_TIME_HI: start_time = (start_time & 0xffffffff) | (uint64_t{data} << 32); break;
        case KRK_START_MASK:
          start.armed = true;
          start.mask = data & kSequencerMask;
          break;
        case KRK_SEQ_DONE_STATUS: collector.done_status &= ~data; break;
        case KRK_SEQ_HALT_STATUS: collector.halt_status &= ~data; break;
        case KRK_ERROR_COUNT: collector.count = 0; break;
        default: break;
      }
      break;
    case KRK_WIN_TIMEBASE: {
      Timebase& t = timebase;
      switch (offset) {
        case KRK_TB_LOAD_VALUE_LO: t.load_value = (t.load_value & ~uint64_t{0xffffffff}) | data; break;
        case KRK_TB_LOAD_VALUE_HI: t.load_value = (t.load_value & 0xffffffff) | (uint64_t{data} << 32); break;
        case KRK_TB_CTRL:
          t.sync_arm = data & KRK_TB_CTRL_SYNC_ARM;
          t.realign = data & KRK_TB_CTRL_REALIGN;
          break;
        case KRK_TB_SYNC_WIDTH: t.sync_width = data & 0xff; break;
        case KRK_TB_SYNC_PERIOD: t.sync_period = data; break;
        case KRK_TB_STATUS:
          if (data & KRK_TB_STATUS_ALARM) t.alarm = false;
          break;
        case KRK_TB_GLITCH_COUNT: t.glitch_count = 0; break;
        case KRK_TB_ALARM_COUNT: t.alarm_count = 0; break;
        case KRK_TB_MISSING_COUNT: t.missing_count = 0; break;
        case KRK_TB_SYNC_COUNT: t.sync_count = 0; break;
        default: break;
      }
      break;
    }
    case KRK_WIN_INGRESS: {
      if (offset >= kFeedlines * KRK_INGRESS_STRIDE) break;
      Ingress& g = ingress[offset / KRK_INGRESS_STRIDE];
      switch (offset % KRK_INGRESS_STRIDE) {
        case KRK_IN_DC_CTRL:
          g.run = data & KRK_IN_DC_CTRL_RUN;
          g.shift = (data >> KRK_IN_DC_CTRL_SHIFT_LSB) & 0x1f;
          break;
        case KRK_IN_DC_VALUE: g.dc = static_cast<int32_t>(data); break;
        // FROZEN_RUN is taken at its accept cycle instead
        case KRK_IN_FROZEN_RUN: break;
        case KRK_IN_OVERRANGE_COUNT: g.overrange_count = 0; break;
        case KRK_IN_FULLSCALE_COUNT: g.fullscale_count = 0; break;
        case KRK_IN_FROZEN_COUNT: g.frozen_count = 0; break;
        case KRK_IN_INVALID_COUNT: g.invalid_count = 0; break;
        default: break;
      }
      break;
    }
    case KRK_WIN_NCO: {
      if (offset >= kChannels * KRK_NCO_STRIDE) break;
      Nco& n = nco[offset / KRK_NCO_STRIDE];
      switch (offset % KRK_NCO_STRIDE) {
        // A new frequency or offset takes effect cleanly only at the next load
        case KRK_NCO_FREQ:
          n.frequency = data;
          n.known = false;
          break;
        case KRK_NCO_PHASE:
          n.phase = data;
          n.known = false;
          break;
        // Bit 1 exists only with three feedlines, where a select of 3 is
        // ignored
        case KRK_NCO_CTRL: {
          unsigned select = data & (kFeedlines > 2 ? KRK_NCO_CTRL_FEEDLINE_MASK : 1u);
          if (select < kFeedlines) n.feedline = select;
          break;
        }
        default: break;
      }
      break;
    }
    case KRK_WIN_READOUT: {
      if (offset >= kChannels * KRK_READOUT_STRIDE) break;
      Channel& c = channels[offset / KRK_READOUT_STRIDE];
      DiscParams& p = c.shadow;
      switch (offset % KRK_READOUT_STRIDE) {
        case KRK_RO_SHIFT: p.shift = data & 0x3f; break;
        case KRK_RO_M00: p.m00 = static_cast<int16_t>(data); break;
        case KRK_RO_M01: p.m01 = static_cast<int16_t>(data); break;
        case KRK_RO_M10: p.m10 = static_cast<int16_t>(data); break;
        case KRK_RO_M11: p.m11 = static_cast<int16_t>(data); break;
        case KRK_RO_THRESHOLD0: p.t0 = static_cast<int32_t>(data); break;
        case KRK_RO_THRESHOLD1: p.t1 = static_cast<int32_t>(data); break;
        case KRK_RO_MARGIN: p.margin = data & 0x7fffffff; break;
        // COMMIT is taken at its accept cycle instead
        case KRK_RO_COMMIT: break;
        case KRK_RO_REFUSED_COUNT: c.refused_count = 0; break;
        case KRK_RO_RESULT_COUNT: c.result_count = 0; break;
        default: break;
      }
      break;
    }
    case KRK_WIN_CAPTURE: capture_write(offset, data); break;
    case KRK_WIN_ROUTER:
      if (offset < 4 * kParityUnits) {
        ParityUnit& unit = parity[offset / 4];
        unit.bound = data & KRK_RT_PARITY_OWNER_ENABLE;
        unit.owner = data & KRK_RT_PARITY_OWNER_SEQUENCER_MASK;
      }
      break;
    default:
      break;
  }
}

// Public interface

Chip::Chip(bool full_build) : impl_(new Impl) {
  impl_->full = full_build;
  impl_->hard_reset();
}

Chip::~Chip() { delete impl_; }

void Chip::set_error_sink(ErrorSink sink) { impl_->error = std::move(sink); }
void Chip::set_log(std::function<void(const std::string&)> log) { impl_->log = std::move(log); }

void Chip::reset(uint64_t cycle) {
  pending_writes_.clear();
  pending_pulses_.clear();
  impl_->cycle = cycle;
  impl_->in_reset = true;
  impl_->hard_reset();
}

void Chip::set_first_word_origin(uint64_t cycle) { impl_->word_origin = cycle; }

void Chip::host_write(uint32_t addr, uint32_t data, uint8_t strobe, uint64_t cycle) {
  if (strobe != 0xF || performed_at_unit(addr)) return;
  impl_->cycle = cycle;
  size_t results_before = impl_->results.size();
  size_t errors_before = impl_->collector.taken.size();
  impl_->host_write(addr, data, cycle);
  impl_->copy_records(results_before, errors_before);
}

void Chip::step(uint64_t cycle, const PortInputs& inputs) {
  Impl& m = *impl_;
  m.cycle = cycle;
  if (inputs.reset) {
    if (!m.in_reset) m.hard_reset();
    m.in_reset = true;
    pending_writes_.clear();
    pending_pulses_.clear();
    return;
  }
  m.in_reset = false;
  size_t results_before = m.results.size();
  size_t errors_before = m.collector.taken.size();
  perform_writes(cycle);
  m.step_soft_resets();
  m.move_error();

  m.step_timebase(inputs.sync);

  // Start pulses of an armed set in every cycle whose timestamp is at or
  // after START_TIME, which disarm the whole set, and START and STOP
  uint32_t starts = 0;
  uint32_t stops = 0;
  if (m.start.armed && m.timebase.known && m.now_ts() >= m.start_time) {
    if (m.now_ts() != m.start_time) m.note("START_TIME had passed, masked start at once");
    starts = m.start.mask;
    m.start.armed = false;
  }
  take_pulses(cycle, starts, stops);
  m.start_and_stop(starts, stops);

  if (m.full) m.apply_run_writes();
  if (m.full) m.capture_sample(inputs);
  if (m.full) m.step_readout(inputs);
  m.step_link_rx(inputs);
  size_t held_before = m.capture_trigger_held();
  m.step_control();
  m.capture_acquires(held_before);
  if (m.full) m.step_link_tx();
  m.copy_records(results_before, errors_before);
}

std::vector<ExpectedTrigger> Chip::take_triggers() {
  std::vector<ExpectedTrigger> out;
  out.swap(impl_->triggers);
  return out;
}

std::vector<Result> Chip::take_results() {
  std::vector<Result> out;
  out.swap(impl_->results);
  return out;
}

std::vector<ExpectedError> Chip::take_errors() {
  std::vector<ExpectedError> out;
  out.swap(impl_->collector.taken);
  return out;
}

std::vector<RecordEntry> Chip::take_record_entries() {
  std::vector<RecordEntry> out;
  out.swap(impl_->record_entries);
  impl_->collect_records = true;
  return out;
}

bool Chip::ts_known() const { return impl_->timebase.known || !impl_->timebase.pending.empty(); }
uint64_t Chip::ts() const { return impl_->timebase.at(impl_->cycle); }
uint64_t Chip::ts_at(uint64_t cycle) const { return impl_->timebase.at(cycle); }
uint64_t Chip::cycle_at(uint64_t ts) const { return impl_->cycle_of(ts); }
uint64_t Chip::last_load_cycle() const { return impl_->timebase.last_load_cycle; }
std::optional<uint64_t> Chip::pending_load_cycle() const {
  if (impl_->timebase.pending.empty()) return std::nullopt;
  return impl_->timebase.pending.front().cycle;
}
unsigned Chip::epoch() const { return impl_->timebase.epoch; }

SequencerView Chip::sequencer(unsigned index) const {
  const Sequencer& s = impl_->sequencers[index];
  SequencerView view;
  view.state = s.state;
  view.cause = s.cause;
  view.pc = s.pc;
  view.regs = s.regs;
  view.regs_unknown = s.unknown;
  view.frames = s.frames;
  view.cursor = s.cursor;
  view.cursor_phase = s.cursor_phase;
  view.tq_late = s.trigger.late_count;
  view.aq_late = s.acquire.late_count;
  view.tq_cancel_miss = s.trigger.cancel_miss;
  view.aq_cancel_miss = s.acquire.cancel_miss;
  view.tq_occupancy = static_cast<unsigned>(s.trigger.entries.size());
  view.aq_occupancy = static_cast<unsigned>(s.acquire.entries.size());
  return view;
}

std::optional<Result> Chip::last_result(unsigned channel) const { return impl_->last_result[channel]; }
uint32_t Chip::result_count(unsigned channel) const { return impl_->channels[channel].result_count; }
uint32_t Chip::refused_count(unsigned channel) const { return impl_->channels[channel].refused_count; }
uint64_t Chip::error_count() const { return impl_->collector.count; }
std::optional<ExpectedError> Chip::last_error() const { return impl_->collector.last; }
uint32_t Chip::irq_status() const { return impl_->collector.irq_status; }
uint32_t Chip::irq_enable() const { return impl_->collector.irq_enable; }
uint32_t Chip::irq_uncertain() const { return impl_->collector.irq_uncertain; }
std::vector<ExpectedError> Chip::last_error_candidates() const {
  const Collector& c = impl_->collector;
  if (!c.last) return {};
  if (!c.last_ambiguous) return {*c.last};
  return c.last_cycle_records;
}
uint32_t Chip::seq_done_status() const { return impl_->collector.done_status; }
uint32_t Chip::seq_halt_status() const { return impl_->collector.halt_status; }

uint32_t Chip::timebase_counter(uint32_t offset) const {
  const Timebase& t = impl_->timebase;
  switch (offset) {
    case KRK_TB_GLITCH_COUNT: return t.glitch_count;
    case KRK_TB_ALARM_COUNT: return t.alarm_count;
    case KRK_TB_MISSING_COUNT: return t.missing_count;
    case KRK_TB_SYNC_COUNT: return t.sync_count;
    case KRK_TB_EPOCH: return t.epoch;
    case KRK_TB_STATUS:
      return (t.aligned ? KRK_TB_STATUS_ALIGNED : 0) | (t.alarm ? KRK_TB_STATUS_ALARM : 0) |
             (t.sync_arm ? KRK_TB_STATUS_ARMED : 0);
    default: return 0;
  }
}

uint32_t Chip::ingress_counter(unsigned feedline, uint32_t offset) const {
  const Ingress& g = impl_->ingress[feedline];
  switch (offset) {
    case KRK_IN_OVERRANGE_COUNT: return g.overrange_count;
    case KRK_IN_FULLSCALE_COUNT: return g.fullscale_count;
    case KRK_IN_FROZEN_COUNT: return g.frozen_count;
    case KRK_IN_INVALID_COUNT: return g.invalid_count;
    case KRK_IN_FROZEN_LANES: {
      uint32_t lanes = 0;
      for (unsigned k = 0; k < 6; ++k) lanes |= g.frozen[k] ? 1u << k : 0;
      return lanes;
    }
    default: return 0;
  }
}

unsigned Chip::queued_triggers() const {
  unsigned count = 0;
  for (const Sequencer& s : impl_->sequencers) count += static_cast<unsigned>(s.trigger.entries.size());
  return count;
}

bool Chip::load_hazard(uint64_t load_cycle) const {
  const Impl& m = *impl_;
  uint64_t now = m.now_ts();
  auto cycle_of_deadline = [&](uint32_t deadline) {
    return m.cycle_of(now + serial_difference(deadline, static_cast<uint32_t>(now)));
  };
  auto within = [&](uint64_t cycle, uint64_t before, uint64_t after) {
    return cycle + before >= load_cycle && cycle <= load_cycle + after;
  };
  for (unsigned index = 0; index < kChannels; ++index) {
    for (const Event& event : m.sequencers[index].acquire.entries) {
      if (within(cycle_of_deadline(event.deadline), kHazardAfterOpen, kHazardBeforeOpen)) return true;
    }
    for (const Window& window : m.channels[index].held) {
      if (window.done) continue;
      uint64_t open = cycle_of_deadline(window.acquire.deadline);
      if (within(open, kHazardAfterOpen, kHazardBeforeOpen)) return true;
      if (within(open + window.acquire.length, kHazardAfterResult, 0)) return true;
    }
    if (within(m.channels[index].last_leave, kHazardAfterResult, 0)) return true;
  }
  return false;
}

uint64_t Chip::expected_edge() const { return impl_->timebase.expected; }
bool Chip::aligned() const { return impl_->timebase.aligned; }
const std::vector<uint64_t>& Chip::program(unsigned sequencer) const { return impl_->sequencers[sequencer].program; }

}  // namespace krk::model
