// Testbench models of the chip's neighbours

#include "models.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "model/chip.h"

namespace krk {

namespace {

constexpr double kTwoPi = 6.283185307179586;

std::string format(const char* text, unsigned long long a = 0, unsigned long long b = 0,
                   unsigned long long c = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, text, a, b, c);
  return buffer;
}

}  // namespace

// AXI4-Lite master

size_t AxiLiteMaster::issue_write(uint32_t addr, uint32_t data, uint8_t strobe) {
  Operation operation;
  operation.write = true;
  operation.addr = addr;
  operation.data = data;
  operation.strobe = strobe;
  operations_.push_back(operation);
  write_queue_.push_back(operations_.size() - 1);
  return operations_.size() - 1;
}

size_t AxiLiteMaster::issue_read(uint32_t addr) {
  Operation operation;
  operation.addr = addr;
  operations_.push_back(operation);
  read_queue_.push_back(operations_.size() - 1);
  return operations_.size() - 1;
}

bool AxiLiteMaster::idle() const {
  return write_queue_.empty() && read_queue_.empty() && !write_active_ && !read_active_;
}

void AxiLiteMaster::reset() {
  // Transfers in flight when reset asserts are abandoned and answered SLVERR
  for (auto& operation : operations_) {
    if (!operation.done) {
      operation.done = true;
      operation.resp = Resp::Slverr;
    }
  }
  write_queue_.clear();
  read_queue_.clear();
  write_active_ = read_active_ = false;
  aw_valid_ = w_valid_ = ar_valid_ = false;
  b_ready_ = r_ready_ = false;
  last_bvalid_ = last_rvalid_ = false;
}

void AxiLiteMaster::drive(AxiLiteSignals& bus, uint64_t cycle) {
  // Start the next write and the next read
  if (!write_active_ && !write_queue_.empty()) {
    write_index_ = write_queue_.front();
    write_queue_.pop_front();
    write_active_ = true;
    aw_done_ = w_done_ = false;
    operations_[write_index_].issue_cycle = cycle;
  }
  if (!read_active_ && !read_queue_.empty()) {
    read_index_ = read_queue_.front();
    read_queue_.pop_front();
    read_active_ = true;
    ar_done_ = false;
    operations_[read_index_].issue_cycle = cycle;
  }

  // Raise valids after a random delay and hold them until accepted
  if (write_active_) {
    if (!aw_done_ && !aw_valid_ && !hold()) aw_valid_ = true;
    if (!w_done_ && !w_valid_ && !hold()) w_valid_ = true;
    b_ready_ = aw_done_ && w_done_ ? !hold() : !hold();
  } else {
    b_ready_ = !hold();
  }
  if (read_active_) {
    if (!ar_done_ && !ar_valid_ && !hold()) ar_valid_ = true;
  }
  r_ready_ = !hold();

  const Operation* write = write_active_ ? &operations_[write_index_] : nullptr;
  const Operation* read = read_active_ ? &operations_[read_index_] : nullptr;
  bus.awvalid = aw_valid_;
  bus.awaddr = write ? write->addr : 0;
  bus.wvalid = w_valid_;
  bus.wdata = write ? write->data : 0;
  bus.wstrb = write ? write->strobe : 0;
  bus.bready = b_ready_;
  bus.arvalid = ar_valid_;
  bus.araddr = read ? read->addr : 0;
  bus.rready = r_ready_;
}

void AxiLiteMaster::sample(const AxiLiteSignals& bus, uint64_t cycle) {
  auto report = [this](const std::string& message) {
    if (error_) error_("AXI-Lite: " + message);
  };

  // Responses must hold until taken
  if (last_bvalid_ && (!bus.bvalid || bus.bresp != last_bresp_)) report("bvalid or bresp changed before bready");
  if (last_rvalid_ && (!bus.rvalid || bus.rdata != last_rdata_ || bus.rresp != last_rresp_)) {
    report("rvalid, rdata or rresp changed before rready");
  }
  last_bvalid_ = bus.bvalid && !b_ready_;
  last_bresp_ = bus.bresp;
  last_rvalid_ = bus.rvalid && !r_ready_;
  last_rdata_ = bus.rdata;
  last_rresp_ = bus.rresp;

  // Address and data handshakes
  if (aw_valid_ && bus.awready) {
    aw_valid_ = false;
    aw_done_ = true;
  }
  if (w_valid_ && bus.wready) {
    w_valid_ = false;
    w_done_ = true;
  }
  if (ar_valid_ && bus.arready) {
    ar_valid_ = false;
    ar_done_ = true;
  }

  // Write response
  if (bus.bvalid && b_ready_) {
    if (!write_active_ || !aw_done_ || !w_done_) {
      report(format("bvalid without a complete write in cycle %llu", cycle));
    } else {
      Operation& operation = operations_[write_index_];
      operation.done = true;
      operation.resp = static_cast<Resp>(bus.bresp & 3);
      operation.done_cycle = cycle;
      if (bus.bresp == 1) report("EXOKAY on AXI4-Lite");
      write_active_ = false;
    }
  }

  // Read response
  if (bus.rvalid && r_ready_) {
    if (!read_active_ || !ar_done_) {
      report(format("rvalid without a read in cycle %llu", cycle));
    } else {
      Operation& operation = operations_[read_index_];
      operation.done = true;
      operation.resp = static_cast<Resp>(bus.rresp & 3);
      operation.data = bus.rdata;
      operation.done_cycle = cycle;
      if (bus.rresp == 1) report("EXOKAY on AXI4-Lite");
      read_active_ = false;
    }
  }
}

// Converter feedlines

void Converter::inject(unsigned channel, unsigned state, uint64_t cycle, unsigned phase, unsigned length) {
  uint64_t first = cycle * 6 + phase;
  injections_.push_back(Injection{channel, std::min(state, 2u), first, first + uint64_t{length} * 6});
}

void Converter::add_valid_gap(unsigned feedline, uint64_t start, uint64_t length) {
  impairments_.push_back(Impairment{Impairment::Gap, feedline, 0, 0, start, start + length});
}

void Converter::add_overrange(unsigned feedline, uint8_t lanes, uint64_t start, uint64_t length) {
  impairments_.push_back(Impairment{Impairment::Overrange, feedline, lanes, 0, start, start + length});
}

void Converter::add_frozen(unsigned feedline, unsigned lane, int16_t code, uint64_t start, uint64_t length) {
  impairments_.push_back(
      Impairment{Impairment::Frozen, feedline, static_cast<uint8_t>(1u << lane), code, start, start + length});
}

void Converter::add_saturation(unsigned feedline, uint64_t start, uint64_t length) {
  impairments_.push_back(Impairment{Impairment::Saturation, feedline, 0x3f, 0, start, start + length});
}

void Converter::clear_impairments() { impairments_.clear(); }

void Converter::generate(uint64_t cycle, std::array<AdcCycle, kFeedlines>& out) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  std::array<std::array<double, kLanes>, kFeedlines> value{};

  // Offset and noise
  for (unsigned f = 0; f < kFeedlines; ++f) {
    for (unsigned k = 0; k < kLanes; ++k) value[f][k] = offset_[f] + (noise_ > 0 ? noise_ * gauss(rng_) : 0.0);
  }

  // Readout responses, coherent with the reference cycle
  uint64_t first_sample = cycle * 6;
  for (const Injection& injection : injections_) {
    if (injection.end_sample <= first_sample || injection.first_sample >= first_sample + 6) continue;
    const ChannelTone& tone = tones_[injection.channel];
    for (unsigned k = 0; k < 6; ++k) {
      uint64_t sample = first_sample + k;
      if (sample < injection.first_sample || sample >= injection.end_sample) continue;
      uint32_t phase = static_cast<uint32_t>(tone.frequency * (sample - reference_cycle_ * 6));
      double angle = kTwoPi * phase / 4294967296.0 + tone.phase[injection.state];
      value[tone.feedline % kFeedlines][k] += tone.amplitude[injection.state] * std::cos(angle);
    }
  }
  injections_.erase(std::remove_if(injections_.begin(), injections_.end(),
                                   [&](const Injection& injection) { return injection.end_sample <= first_sample; }),
                    injections_.end());

  // Quantize
  for (unsigned f = 0; f < kFeedlines; ++f) {
    AdcCycle& adc = out[f];
    adc = AdcCycle{};
    for (unsigned k = 0; k < 6; ++k) {
      double rounded = std::nearbyint(value[f][k]);
      adc.sample[k] = static_cast<int16_t>(std::clamp(rounded, -2048.0, 2047.0));
    }
  }

  // Impairments
  for (const Impairment& impairment : impairments_) {
    if (cycle < impairment.start || cycle >= impairment.end) continue;
    AdcCycle& adc = out[impairment.feedline % kFeedlines];
    switch (impairment.kind) {
      case Impairment::Gap:
        adc.valid = false;
        for (unsigned k = 0; k < 6; ++k) adc.sample[k] = static_cast<int16_t>((rng_() & 0xfff) - 2048);
        break;
      case Impairment::Overrange:
        adc.overrange |= impairment.lanes;
        break;
      case Impairment::Frozen:
        for (unsigned k = 0; k < 6; ++k) {
          if ((impairment.lanes >> k) & 1) adc.sample[k] = impairment.code;
        }
        break;
      case Impairment::Saturation:
        for (unsigned k = 0; k < 6; ++k) adc.sample[k] = ((cycle * 6 + k) / 3) % 2 ? 2047 : -2048;
        break;
    }
  }
  impairments_.erase(std::remove_if(impairments_.begin(), impairments_.end(),
                                    [&](const Impairment& impairment) { return impairment.end <= cycle; }),
                     impairments_.end());

  // Caller's source replaces everything
  if (source_) {
    for (unsigned f = 0; f < kFeedlines; ++f) source_(cycle, f, out[f]);
  }

  if (recording_) {
    if (history_.empty()) history_first_ = cycle;
    history_.push_back(out);
  }
}

// Sync source

void SyncSource::pulse(uint64_t start, unsigned width) {
  pulses_.emplace_back(start, start + width);
  std::sort(pulses_.begin(), pulses_.end());
}

void SyncSource::periodic(uint64_t first, uint64_t period, unsigned width, unsigned count) {
  for (unsigned n = 0; n < count; ++n) pulses_.emplace_back(first + n * period, first + n * period + width);
  std::sort(pulses_.begin(), pulses_.end());
}

bool SyncSource::level(uint64_t cycle) {
  while (!pulses_.empty() && pulses_.front().second <= cycle) pulses_.pop_front();
  for (const auto& pulse : pulses_) {
    if (pulse.first > cycle) break;
    if (cycle < pulse.second) return true;
  }
  return false;
}

// Waveform generators

std::string Trigger::str() const {
  char buffer[160];
  std::snprintf(buffer, sizeof buffer, "port %u cycle %llu phase %u wave 0x%03x amp 0x%04x frame 0x%04x%s", port,
                static_cast<unsigned long long>(cycle), fine_delay, wave, amplitude, frame_phase,
                late ? " late" : "");
  return buffer;
}

std::vector<Trigger> WaveGen::on_port(unsigned port) const {
  std::vector<Trigger> selected;
  for (const Trigger& trigger : triggers_) {
    if (trigger.port == port) selected.push_back(trigger);
  }
  return selected;
}

size_t WaveGen::count(unsigned port) const {
  return std::count_if(triggers_.begin(), triggers_.end(), [&](const Trigger& t) { return t.port == port; });
}

// Qubits

void QubitModel::on_trigger(const Trigger& trigger) {
  unsigned qubit = trigger.port;
  if (qubit >= kChannels || !enabled_[qubit]) return;
  const QubitConfig& config = config_[qubit];

  if (trigger.wave == config.readout_wave) {
    unsigned shown = state_[qubit];
    if (shown == 1 && config.decay > 0 && std::bernoulli_distribution(config.decay)(rng_)) shown = 0;
    if (shown == 1 && config.leakage > 0 && std::bernoulli_distribution(config.leakage)(rng_)) shown = 2;
    state_[qubit] = shown;
    readouts_.push_back(Readout{trigger.cycle, qubit, shown});
    if (converter_) {
      converter_->inject(qubit, shown, trigger.cycle + config.time_of_flight, trigger.fine_delay,
                         config.readout_length);
    }
  } else if (trigger.wave == config.x_wave) {
    if (state_[qubit] < 2) state_[qubit] ^= 1;
  } else if (trigger.wave == config.return_wave && state_[qubit] == 2) {
    state_[qubit] = 0;
  }
}

// AXI4 slave memory

void AxiMemory::report(const std::string& message) {
  if (++reports_ > 20) return;
  if (error_) error_("AXI4 master: " + message + (reports_ == 20 ? " (further reports suppressed)" : ""));
}

void AxiMemory::reset() {
  bursts_.clear();
  early_beats_.clear();
  responses_.clear();
  outstanding_ = 0;
  bvalid_ = false;
  held_aw_ = false;
  held_w_ = false;
}

Beat AxiMemory::read(uint64_t addr) const {
  auto found = memory_.find(addr & ~uint64_t{15});
  return found == memory_.end() ? Beat{} : found->second;
}

void AxiMemory::clear(uint64_t addr, uint64_t records) {
  for (uint64_t n = 0; n < records; ++n) memory_.erase(addr + 16 * n);
}

void AxiMemory::drive(AxiSignals& bus, uint64_t cycle) {
  // Publish the data of answered bursts
  while (!pending_.empty() && pending_.front().cycle <= cycle) {
    Pending& done = pending_.front();
    for (size_t n = 0; n < done.data.size(); ++n) {
      uint64_t addr = done.addr + 16 * n;
      memory_[addr] = done.data[n];
      if (visible_hook_) visible_hook_(addr, done.data[n], cycle);
    }
    pending_.pop_front();
  }

  // Accept more addresses than the master may use, so that its own limit is
  // what the check sees
  bus.awready = outstanding_ < 8 && !roll(address_stall_);
  bool room = !bursts_.empty() || early_beats_.size() < data_lead_;
  bus.wready = room && !roll(data_stall_);
  if (!bvalid_ && !responses_.empty() && responses_.front().ready_cycle <= cycle) bvalid_ = true;
  bus.bvalid = bvalid_;
  bus.bresp = bvalid_ ? static_cast<uint8_t>(responses_.front().resp) : 0;
  awready_ = bus.awready;
  wready_ = bus.wready;
}

void AxiMemory::complete(Burst& burst, uint64_t cycle) {
  Response response;
  response.index = burst.index;
  response.addr = burst.addr;
  response.data = burst.data;
  unsigned spread = response_max_ > response_min_ ? response_max_ - response_min_ : 0;
  response.ready_cycle = cycle + 1 + response_min_ + (spread ? rng_() % (spread + 1) : 0);
  if (!responses_.empty()) response.ready_cycle = std::max(response.ready_cycle, responses_.back().ready_cycle);
  for (const auto& error : error_bursts_) {
    if (error.first == burst.index) response.resp = error.second;
  }
  responses_.push_back(std::move(response));
}

void AxiMemory::take_beat(const Beat& data, bool last, uint64_t cycle) {
  if (bursts_.empty()) {
    early_beats_.push_back(EarlyBeat{data, last});
    return;
  }
  Burst& burst = bursts_.front();
  burst.data.push_back(data);
  ++burst.received;
  bool expected_last = burst.received == burst.beats;
  if (last != expected_last) {
    report(format("wlast %llu on beat %llu of a %llu-beat burst", last, burst.received, burst.beats) +
           format(" in cycle %llu", cycle));
  }
  if (expected_last) {
    complete(burst, cycle);
    bursts_.pop_front();
  }
}

void AxiMemory::sample(const AxiSignals& bus, uint64_t cycle) {
  if (expect_idle_) {
    if ((bus.awvalid || bus.wvalid) && !idle_reported_) {
      idle_reported_ = true;
      report(format("not idle in cycle %llu (awvalid %llu, wvalid %llu)", cycle, bus.awvalid, bus.wvalid));
    }
    return;
  }

  // Responses are taken at once, and valid is held until ready with a stable
  // payload
  if (outstanding_ > 0 && !bus.bready) report(format("bready low with a burst outstanding in cycle %llu", cycle));

  if (held_aw_ && (!bus.awvalid || bus.awaddr != last_.awaddr || bus.awlen != last_.awlen ||
                   bus.awsize != last_.awsize || bus.awburst != last_.awburst)) {
    report(format("address channel dropped or changed before awready in cycle %llu", cycle));
  }
  if (held_w_ && (!bus.wvalid || bus.wdata != last_.wdata || bus.wstrb != last_.wstrb || bus.wlast != last_.wlast)) {
    report(format("data channel dropped or changed before wready in cycle %llu", cycle));
  }

  // Address channel
  if (bus.awvalid && !held_aw_) address_valid_cycle_ = cycle;
  if (bus.awvalid && awready_) {
    uint64_t bytes = (uint64_t{bus.awlen} + 1) * 16;
    uint64_t end = bus.awaddr + bytes - 1;
    if (bus.awburst != 1 || bus.awsize != 4) {
      report(format("burst type %llu size %llu, expected INCR of 16 bytes", bus.awburst, bus.awsize));
    }
    if (bus.awlen > 15) report(format("burst at 0x%llx of %llu beats", bus.awaddr, bus.awlen + 1ull));
    if (bus.awaddr % 16 != 0) report(format("burst address 0x%llx is not 16-byte aligned", bus.awaddr));
    if ((bus.awaddr >> 12) != (end >> 12)) {
      report(format("burst at 0x%llx of %llu beats crosses a 4 KB boundary", bus.awaddr, bus.awlen + 1ull));
    }
    if (ring_bytes_ != 0 && (bus.awaddr < ring_base_ || end >= ring_base_ + ring_bytes_)) {
      report(format("burst at 0x%llx of %llu beats leaves the ring", bus.awaddr, bus.awlen + 1ull) +
             format(" at 0x%llx of 0x%llx bytes", ring_base_, ring_bytes_));
    }
    ++outstanding_;
    max_outstanding_ = std::max(max_outstanding_, outstanding_);
    if (outstanding_ > 4) report(format("%llu bursts outstanding in cycle %llu", outstanding_, cycle));
    last_address_cycle_ = cycle;
    log_.push_back(BurstLog{bus.awaddr, unsigned{bus.awlen} + 1u, address_valid_cycle_, cycle, 0, Resp::Okay});
    Burst burst;
    burst.index = address_count_++;
    burst.addr = bus.awaddr;
    burst.beats = std::min(unsigned{bus.awlen} + 1u, 16u);
    bursts_.push_back(burst);

    // Data that led the address belongs to this burst
    while (!early_beats_.empty() && bursts_.size() == 1) {
      EarlyBeat beat = early_beats_.front();
      early_beats_.pop_front();
      take_beat(beat.data, beat.last, cycle);
    }
  }

  // Data channel
  if (bus.wvalid && wready_) {
    if (bus.wstrb != 0xFFFF) report(format("write strobe 0x%04llx in cycle %llu", bus.wstrb, cycle));
    records_.push_back(bus.wdata);
    take_beat(bus.wdata, bus.wlast, cycle);
  }

  // Response channel
  if (bvalid_ && bus.bready) {
    Response& response = responses_.front();
    log_[response.index].response_cycle = cycle;
    log_[response.index].resp = response.resp;
    if (response.resp != Resp::Okay) ++error_responses_;
    if (response.resp == Resp::Okay) {
      okay_records_ += response.data.size();
      pending_.push_back(Pending{cycle + 1 + visibility_delay_, response.addr, std::move(response.data)});
    }
    responses_.pop_front();
    bvalid_ = false;
    --outstanding_;
    ++bursts_done_;
  }

  held_aw_ = bus.awvalid && !awready_;
  held_w_ = bus.wvalid && !wready_;
  last_ = bus;
}

// Link port

void LinkPort::report(const std::string& message) {
  if (error_) error_("link: " + message);
}

void LinkPort::drive(LinkSignals& link, uint64_t cycle) {
  (void)cycle;
  LinkSignals word = rx_;
  rx_ = LinkSignals{};
  if (!queue_.empty()) {
    if (word.rx_valid) report(format("test words and channel words meet in cycle %llu", cycle));
    word = queue_.front();
    queue_.pop_front();
  }
  link.rx_valid = word.rx_valid;
  link.rx_sop = word.rx_valid && word.rx_sop;
  link.rx_data = word.rx_valid ? word.rx_data : 0;
  if (link.rx_valid && link.rx_sop) ++received_;
}

void LinkPort::take_predictions(uint64_t cycle) {
  if (!model_) return;
  for (model::LinkPacket& packet : model_->take_link_packets()) expected_.push_back(std::move(packet));

  // A software reset cuts the packet on the port and discards the packets
  // not yet started
  for (uint64_t at : model_->take_link_tx_resets()) {
    while (!expected_.empty() && expected_.back().header_cycle + kResetSlack >= at) expected_.pop_back();
    if (in_packet_) {
      in_packet_ = false;
      current_.reset();
    }
    if (cut_pending_ && cut_cycle_ + kResetSlack >= at) cut_pending_ = false;
  }
  (void)cycle;
}

void LinkPort::check_missing(uint64_t cycle, bool all) {
  while (!expected_.empty()) {
    const model::LinkPacket& packet = expected_.front();
    uint64_t bound = packet.header_cycle + (packet.exact ? kResetSlack : kLooseBound);
    if (!all && cycle <= bound) break;
    report(format("packet %llu with %llu results due in cycle %llu was not sent", packet.sequence,
                  packet.entries.size(), packet.header_cycle));
    expected_.pop_front();
  }
}

void LinkPort::sample(const LinkSignals& link, uint64_t cycle) {
  take_predictions(cycle);
  check_missing(cycle, false);
  if (cut_pending_ && cycle > cut_cycle_ + kResetSlack) {
    cut_pending_ = false;
    report(format("packet cut short in cycle %llu with no transmitter reset", cut_cycle_));
  }

  if (!link.tx_valid) {
    stray_reported_ = false;
    if (in_packet_) {
      in_packet_ = false;
      current_.reset();
      cut_pending_ = true;
      cut_cycle_ = cycle;
    }
    return;
  }

  if (link.tx_sop) {
    if (in_packet_) report(format("sop inside a packet in cycle %llu", cycle));
    start_packet(cycle, link.tx_data);
    return;
  }

  if (!in_packet_) {
    if (!stray_reported_) report(format("word without sop outside a packet in cycle %llu", cycle));
    stray_reported_ = true;
    return;
  }
  words_.push_back(link.tx_data);
  if (words_.size() == packet_words_) {
    in_packet_ = false;
    end_packet(cycle);
  }
}

void LinkPort::start_packet(uint64_t cycle, uint64_t header) {
  in_packet_ = false;
  header_cycle_ = cycle;
  words_.assign(1, header);
  unsigned count = (header >> 40) & 0xff;
  uint16_t sequence = static_cast<uint16_t>(header >> 48);
  unsigned drops = (header >> 32) & 0xff;
  unsigned version = (header >> 24) & 0xff;
  if (version != kFormatVersion) report(format("header version %llu in cycle %llu", version, cycle));
  if ((header & 0xFFFFFFull) != 0) report(format("header bits 23:0 not zero in cycle %llu", cycle));
  if (count == 0 || count > model::kLinkMaxResults) {
    report(format("header count %llu in cycle %llu", count, cycle));
    return;
  }
  in_packet_ = true;
  packet_words_ = 2 + (count + 1) / 2;

  // The packet the model predicts next
  current_.reset();
  if (expected_.empty()) {
    report(format("packet %llu in cycle %llu was not expected", sequence, cycle));
    return;
  }
  current_ = expected_.front();
  expected_.pop_front();
  const model::LinkPacket& expected = *current_;
  if (expected.exact && expected.header_cycle != cycle) {
    report(format("packet %llu: header in cycle %llu, expected in cycle %llu", sequence, cycle, expected.header_cycle));
  }
  if (sequence != expected.sequence) {
    report(format("packet in cycle %llu: sequence number %llu, expected %llu", cycle, sequence, expected.sequence));
  }
  if (count != expected.entries.size()) {
    report(format("packet %llu: count %llu, expected %llu", sequence, count, expected.entries.size()));
  }
  if (drops != expected.drops) {
    report(format("packet %llu: drop count %llu in the header, expected %llu", sequence, drops, expected.drops));
  }
}

void LinkPort::end_packet(uint64_t cycle) {
  SentPacket packet;
  packet.header_cycle = header_cycle_;
  packet.trailer_cycle = cycle;
  packet.sequence = static_cast<uint16_t>(words_[0] >> 48);
  packet.drops = (words_[0] >> 32) & 0xff;

  // Trailer: CRC over the header and result words, zero above it
  std::vector<uint64_t> covered(words_.begin(), words_.end() - 1);
  uint16_t crc = model::link_crc(covered);
  if ((words_.back() & 0xffff) != crc) {
    report(format("packet %llu: CRC 0x%04llx, expected 0x%04llx", packet.sequence, words_.back() & 0xffff, crc));
  }
  if ((words_.back() >> 16) != 0) report(format("packet %llu: trailer bits 63:16 not zero", packet.sequence));

  // Entries in the predicted order, which is ascending channel order
  unsigned count = (words_[0] >> 40) & 0xff;
  if (count % 2 == 1 && (words_[words_.size() - 2] & 0xffffffffu) != 0) {
    report(format("packet %llu: second entry of the last word not zero", packet.sequence));
  }
  std::vector<model::LinkExport> expected;
  if (current_) expected = current_->entries;
  for (unsigned n = 0; n < count; ++n) {
    uint64_t pair = words_[1 + n / 2];
    uint32_t bits = static_cast<uint32_t>(n % 2 == 0 ? pair >> 32 : pair);
    model::LinkEntry entry = model::LinkEntry::decode(bits);
    packet.entries.push_back(bits);
    if (n >= expected.size()) continue;
    const model::LinkExport& result = expected[n];
    unsigned mask = 0x3f & ~model::result_to_entry_flags(result.flags_uncertain);
    uint64_t open_difference = (entry.open_low - result.open_time) & model::kLinkTimeMask;
    bool open_ok = open_difference <= result.open_slack ||
                   model::kLinkTimeMask + 1 - open_difference <= result.open_slack;
    bool ok = entry.channel == result.channel && entry.serial == result.serial &&
              (!result.state_certain || entry.state == result.state) &&
              ((entry.flags ^ model::result_to_entry_flags(result.flags)) & mask) == 0 && open_ok;
    if (!ok) {
      char text[200];
      std::snprintf(text, sizeof text, "packet %u entry %u is %s, expected channel %u serial %u state %u flags 0x%02x "
                    "open 0x%04llx", packet.sequence, n, entry.str().c_str(), result.channel, result.serial,
                    result.state, model::result_to_entry_flags(result.flags),
                    static_cast<unsigned long long>(result.open_time & model::kLinkTimeMask));
      report(text);
    }
  }
  current_.reset();
  sent_.push_back(packet);
}

void LinkPort::reset(uint64_t cycle) {
  (void)cycle;
  expected_.clear();
  current_.reset();
  in_packet_ = false;
  cut_pending_ = false;
  stray_reported_ = false;
  queue_.clear();
}

void LinkPort::drain(uint64_t cycle) {
  take_predictions(cycle);
  check_missing(cycle, false);
  if (in_packet_) report(format("packet from cycle %llu not finished at the end", header_cycle_));
  for (const model::LinkPacket& packet : expected_) {
    report(format("packet %llu due in cycle %llu was not sent by the end", packet.sequence, packet.header_cycle));
  }
  expected_.clear();
}

}  // namespace krk
