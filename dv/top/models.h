// Testbench models of the chip's neighbours

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "model/link.h"
#include "records.h"
#include "sizes.h"

namespace krk {

namespace model {
class Chip;
}

// Reports a protocol or check failure to the harness
using ErrorSink = std::function<void(const std::string&)>;

// AXI4-Lite master

struct AxiLiteSignals {
  // master to slave
  bool awvalid = false;
  uint32_t awaddr = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  bool rready = false;
  // slave to master
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
};

class AxiLiteMaster {
 public:
  struct Operation {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strobe = 0xF;
    bool done = false;
    Resp resp = Resp::Okay;
    uint64_t issue_cycle = 0;
    uint64_t done_cycle = 0;
  };

  void seed(uint64_t seed) { rng_.seed(seed); }
  // Probability that a valid or ready is held back in a cycle
  void set_stall(double probability) { stall_ = probability; }
  void set_error_sink(ErrorSink sink) { error_ = std::move(sink); }

  // Queue a transfer; the returned index names it in operation()
  size_t issue_write(uint32_t addr, uint32_t data, uint8_t strobe = 0xF);
  size_t issue_read(uint32_t addr);
  const Operation& operation(size_t index) const { return operations_[index]; }
  bool idle() const;
  void reset();

  // One cycle: drive() sets the master outputs, sample() takes the
  // handshakes at the closing edge
  void drive(AxiLiteSignals& bus, uint64_t cycle);
  void sample(const AxiLiteSignals& bus, uint64_t cycle);

 private:
  bool hold() { return stall_ > 0 && std::bernoulli_distribution(stall_)(rng_); }
  std::vector<Operation> operations_;
  std::deque<size_t> write_queue_;
  std::deque<size_t> read_queue_;
  bool write_active_ = false;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool read_active_ = false;
  bool ar_done_ = false;
  size_t write_index_ = 0;
  size_t read_index_ = 0;
  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool b_ready_ = false;
  bool ar_valid_ = false;
  bool r_ready_ = false;
  bool last_bvalid_ = false;
  bool last_rvalid_ = false;
  uint8_t last_bresp_ = 0;
  uint32_t last_rdata_ = 0;
  uint8_t last_rresp_ = 0;
  double stall_ = 0.3;
  std::mt19937_64 rng_{1};
  ErrorSink error_;
};

// Converter feedlines

struct AdcCycle {
  bool valid = true;
  uint8_t overrange = 0;
  std::array<int16_t, 6> sample{};
};

// Readout response of one channel: a tone at the channel's IF frequency whose
// amplitude and phase depend on the qubit state
struct ChannelTone {
  unsigned feedline = 0;
  uint32_t frequency = 0;
  std::array<double, 3> amplitude{{300.0, 300.0, 300.0}};
  std::array<double, 3> phase{{0.0, 3.14159265358979, 1.5707963267949}};
};

class Converter {
 public:
  void seed(uint64_t seed) { rng_.seed(seed); }
  void set_noise(double sigma) { noise_ = sigma; }
  void set_offset(unsigned feedline, double offset) { offset_[feedline] = offset; }
  void set_tone(unsigned channel, const ChannelTone& tone) { tones_[channel] = tone; }
  const ChannelTone& tone(unsigned channel) const { return tones_[channel]; }

  // Cycle whose lane 0 is phase zero of every tone; the harness sets it to
  // the cycle in which a timestamp load first shows
  void set_reference_cycle(uint64_t cycle) { reference_cycle_ = cycle; }

  // Adds the response of channel for state over length cycles from the
  // sample 6 * cycle + phase
  void inject(unsigned channel, unsigned state, uint64_t cycle, unsigned phase, unsigned length);

  // Impairments
  void add_valid_gap(unsigned feedline, uint64_t start, uint64_t length);
  void add_overrange(unsigned feedline, uint8_t lanes, uint64_t start, uint64_t length);
  void add_frozen(unsigned feedline, unsigned lane, int16_t code, uint64_t start, uint64_t length);
  void add_saturation(unsigned feedline, uint64_t start, uint64_t length);
  void clear_impairments();

  // Replaces the generated samples when set
  void set_source(std::function<void(uint64_t cycle, unsigned feedline, AdcCycle&)> source) {
    source_ = std::move(source);
  }

  // Samples of a cycle, called once per cycle in order
  void generate(uint64_t cycle, std::array<AdcCycle, kFeedlines>& out);

  // Driven cycles, kept while recording is on
  void set_recording(bool on) { recording_ = on; }
  const std::deque<std::array<AdcCycle, kFeedlines>>& history() const { return history_; }
  uint64_t history_first_cycle() const { return history_first_; }

 private:
  struct Injection {
    unsigned channel;
    unsigned state;
    uint64_t first_sample;
    uint64_t end_sample;
  };
  struct Impairment {
    enum Kind { Gap, Overrange, Frozen, Saturation } kind;
    unsigned feedline;
    uint8_t lanes;
    int16_t code;
    uint64_t start;
    uint64_t end;
  };

  std::array<ChannelTone, kChannels> tones_{};
  std::array<double, kFeedlines> offset_{};
  std::vector<Injection> injections_;
  std::vector<Impairment> impairments_;
  std::function<void(uint64_t, unsigned, AdcCycle&)> source_;
  double noise_ = 2.0;
  uint64_t reference_cycle_ = 0;
  std::mt19937_64 rng_{2};
  bool recording_ = false;
  std::deque<std::array<AdcCycle, kFeedlines>> history_;
  uint64_t history_first_ = 0;
};

// Sync source

class SyncSource {
 public:
  // A pulse high from cycle start for width cycles
  void pulse(uint64_t start, unsigned width);
  void periodic(uint64_t first, uint64_t period, unsigned width, unsigned count);
  void clear() { pulses_.clear(); }
  bool level(uint64_t cycle);

 private:
  std::deque<std::pair<uint64_t, uint64_t>> pulses_;
};

// Waveform generators: every trigger seen at the ports

struct Trigger {
  uint64_t cycle = 0;
  unsigned port = 0;
  unsigned wave = 0;
  unsigned amplitude = 0;
  unsigned frame_phase = 0;
  unsigned fine_delay = 0;
  bool late = false;
  std::string str() const;
};

class WaveGen {
 public:
  void record(const Trigger& trigger) { triggers_.push_back(trigger); }
  const std::vector<Trigger>& triggers() const { return triggers_; }
  std::vector<Trigger> on_port(unsigned port) const;
  size_t count(unsigned port) const;
  void clear() { triggers_.clear(); }

 private:
  std::vector<Trigger> triggers_;
};

// Qubits that close the loop: a readout trigger makes the converter carry the
// channel's response after the time of flight, an X trigger flips the state

struct QubitConfig {
  unsigned readout_wave = 0x3f0;
  unsigned x_wave = 0x001;
  unsigned return_wave = 0x400;  // brings state 2 back to 0; 0x400 matches no wave
  unsigned time_of_flight = 40;
  unsigned readout_length = 160;
  double decay = 0.0;
  double leakage = 0.0;
};

class QubitModel {
 public:
  void seed(uint64_t seed) { rng_.seed(seed); }
  void attach(Converter* converter) { converter_ = converter; }
  void configure(unsigned qubit, const QubitConfig& config) { config_[qubit] = config; }
  const QubitConfig& config(unsigned qubit) const { return config_[qubit]; }
  void set_state(unsigned qubit, unsigned state) { state_[qubit] = state; }
  unsigned state(unsigned qubit) const { return state_[qubit]; }
  void set_enabled(unsigned qubit, bool on) { enabled_[qubit] = on; }

  // Readouts taken, with the state each one showed
  struct Readout {
    uint64_t cycle;
    unsigned qubit;
    unsigned state;
  };
  const std::vector<Readout>& readouts() const { return readouts_; }

  void on_trigger(const Trigger& trigger);

 private:
  std::array<QubitConfig, kChannels> config_{};
  std::array<unsigned, kChannels> state_{};
  std::array<bool, kChannels> enabled_{};
  std::vector<Readout> readouts_;
  Converter* converter_ = nullptr;
  std::mt19937_64 rng_{3};
};

// AXI4 slave memory for the result DMA

struct AxiSignals {
  // master to slave
  bool awvalid = false;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool wvalid = false;
  std::array<uint32_t, 4> wdata{};
  uint16_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  // slave to master
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
};

// One 16-byte beat, word 0 holding bits 31:0
using Beat = std::array<uint32_t, 4>;

class AxiMemory {
 public:
  // A burst as the slave saw it
  struct BurstLog {
    uint64_t addr = 0;
    unsigned beats = 0;
    uint64_t valid_cycle = 0;  // awvalid first high
    uint64_t address_cycle = 0;
    uint64_t response_cycle = 0;
    Resp resp = Resp::Okay;
  };

  void seed(uint64_t seed) { rng_.seed(seed); }
  void set_error_sink(ErrorSink sink) { error_ = std::move(sink); }
  // While the DMA is not enabled the master must stay idle
  void expect_idle(bool on) { expect_idle_ = on; }

  // Probabilities that AWREADY or WREADY is held low in a cycle, and the
  // range of cycles from a burst's last beat to its response
  void set_stall(double probability) { set_stall(probability, probability); }
  void set_stall(double address, double data) {
    address_stall_ = address;
    data_stall_ = data;
  }
  void set_response_delay(unsigned minimum, unsigned maximum) {
    response_min_ = minimum;
    response_max_ = maximum;
  }
  // Beats that may arrive ahead of their address
  void set_data_lead(unsigned beats) { data_lead_ = beats; }
  // Answers resp to the burst with this index, counted from zero in address
  // order
  void inject_error(uint64_t burst, Resp resp = Resp::Slverr) { error_bursts_.emplace_back(burst, resp); }
  void clear_errors() { error_bursts_.clear(); }

  // Ring bounds for the burst checks
  void set_ring(uint64_t base, uint64_t records) {
    ring_base_ = base;
    ring_bytes_ = records * 16;
  }
  // Cycles from a response handshake until the host sees the burst's data
  void set_visibility_delay(unsigned cycles) { visibility_delay_ = cycles; }
  // Called for every record that becomes visible, in address order
  void on_visible(std::function<void(uint64_t addr, const Beat&, uint64_t cycle)> hook) {
    visible_hook_ = std::move(hook);
  }

  void drive(AxiSignals& bus, uint64_t cycle);
  void sample(const AxiSignals& bus, uint64_t cycle);
  // Hardware reset of the master: bursts in flight are forgotten, memory stays
  void reset();

  // Memory as the host sees it. Bytes never written read as zero.
  Beat read(uint64_t addr) const;
  void clear(uint64_t addr, uint64_t records);

  uint64_t bursts() const { return bursts_done_; }
  // Records answered OKAY
  uint64_t okay_records() const { return okay_records_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t bursts_accepted() const { return address_count_; }
  unsigned outstanding() const { return outstanding_; }
  unsigned max_outstanding() const { return max_outstanding_; }
  void clear_max_outstanding() { max_outstanding_ = outstanding_; }
  uint64_t last_address_cycle() const { return last_address_cycle_; }
  bool idle() const { return outstanding_ == 0 && early_beats_.empty(); }
  // A burst has some of its beats and not all
  bool mid_burst() const { return !bursts_.empty() && bursts_.front().received > 0; }
  const std::vector<BurstLog>& burst_log() const { return log_; }
  // Every beat written, in arrival order
  const std::vector<Beat>& records() const { return records_; }

 private:
  struct Burst {
    uint64_t index = 0;
    uint64_t addr = 0;
    unsigned beats = 0;
    unsigned received = 0;
    std::vector<Beat> data;
  };
  struct Response {
    uint64_t index = 0;
    uint64_t ready_cycle = 0;
    Resp resp = Resp::Okay;
    uint64_t addr = 0;
    std::vector<Beat> data;
  };
  struct Pending {
    uint64_t cycle = 0;
    uint64_t addr = 0;
    std::vector<Beat> data;
  };
  struct EarlyBeat {
    Beat data;
    bool last = false;
  };

  bool roll(double probability) { return probability > 0 && std::bernoulli_distribution(probability)(rng_); }
  void report(const std::string& message);
  void take_beat(const Beat& data, bool last, uint64_t cycle);
  void complete(Burst& burst, uint64_t cycle);

  std::deque<Burst> bursts_;           // address accepted, data incomplete
  std::deque<EarlyBeat> early_beats_;  // data ahead of its address
  std::deque<Response> responses_;
  std::deque<Pending> pending_;
  std::vector<std::pair<uint64_t, Resp>> error_bursts_;
  std::map<uint64_t, Beat> memory_;
  std::vector<Beat> records_;
  std::vector<BurstLog> log_;
  std::function<void(uint64_t, const Beat&, uint64_t)> visible_hook_;

  // Outputs of this cycle and the master's payload held from the last
  bool awready_ = false;
  bool wready_ = false;
  bool bvalid_ = false;
  bool held_aw_ = false;
  bool held_w_ = false;
  AxiSignals last_{};

  uint64_t ring_base_ = 0;
  uint64_t ring_bytes_ = 0;
  uint64_t address_count_ = 0;
  uint64_t bursts_done_ = 0;
  uint64_t okay_records_ = 0;
  uint64_t error_responses_ = 0;
  uint64_t address_valid_cycle_ = 0;
  unsigned outstanding_ = 0;
  unsigned max_outstanding_ = 0;
  uint64_t last_address_cycle_ = 0;
  double address_stall_ = 0.2;
  double data_stall_ = 0.2;
  unsigned response_min_ = 0;
  unsigned response_max_ = 4;
  unsigned data_lead_ = 8;
  unsigned visibility_delay_ = 4;
  bool expect_idle_ = true;
  bool idle_reported_ = false;
  unsigned reports_ = 0;
  std::mt19937_64 rng_{4};
  ErrorSink error_;
};

// Link port of one chip. The receive side carries the words that the link
// channel or the test hands it. The transmit side decodes every packet and
// holds it against the packets that the chip's model predicts.

struct LinkSignals {
  bool rx_valid = false;
  bool rx_sop = false;
  uint64_t rx_data = 0;
  bool tx_valid = false;
  bool tx_sop = false;
  uint64_t tx_data = 0;
};

// A packet seen at the transmit port
struct SentPacket {
  uint64_t header_cycle = 0;
  uint64_t trailer_cycle = 0;
  uint16_t sequence = 0;
  unsigned drops = 0;
  std::vector<uint32_t> entries;
};

class LinkPort {
 public:
  // Cycles by which a header may miss its predicted cycle around a
  // transmitter reset, whose register write the model sees late
  static constexpr uint64_t kResetSlack = 4;
  // Cycles within which a packet of results with inexact cycles must start
  static constexpr uint64_t kLooseBound = 64;

  void set_error_sink(ErrorSink sink) { error_ = std::move(sink); }
  void attach(model::Chip* model) { model_ = model; }

  // Receive side: the word of the current cycle, or queued words of a test
  void set_rx(const LinkSignals& word) { rx_ = word; }
  void send(const std::vector<LinkSignals>& words) { queue_.insert(queue_.end(), words.begin(), words.end()); }
  void drive(LinkSignals& link, uint64_t cycle);

  // Transmit side
  void sample(const LinkSignals& link, uint64_t cycle);
  void reset(uint64_t cycle);
  void drain(uint64_t cycle);
  const std::vector<SentPacket>& sent() const { return sent_; }
  uint64_t packets_checked() const { return sent_.size(); }
  uint64_t packets_received() const { return received_; }
  size_t packets_expected() const { return expected_.size(); }

 private:
  void report(const std::string& message);
  void take_predictions(uint64_t cycle);
  void check_missing(uint64_t cycle, bool all);
  void start_packet(uint64_t cycle, uint64_t header);
  void end_packet(uint64_t cycle);

  model::Chip* model_ = nullptr;
  ErrorSink error_;
  LinkSignals rx_;
  std::deque<LinkSignals> queue_;
  uint64_t received_ = 0;

  std::deque<model::LinkPacket> expected_;
  std::optional<model::LinkPacket> current_;
  std::vector<SentPacket> sent_;
  std::vector<uint64_t> words_;
  uint64_t header_cycle_ = 0;
  unsigned packet_words_ = 0;
  bool in_packet_ = false;
  uint64_t cut_cycle_ = 0;
  bool cut_pending_ = false;
  bool stray_reported_ = false;
};

// Readout parameters of one channel
struct ChannelSetup {
  unsigned feedline = 0;
  uint32_t frequency = 0;
  uint32_t phase = 0;
  unsigned shift = 21;
  int16_t m00 = 1 << 14;
  int16_t m01 = 0;
  int16_t m10 = 0;
  int16_t m11 = 1 << 14;
  int32_t threshold0 = 0;
  int32_t threshold1 = 0;
  uint32_t margin = 0;
};

}  // namespace krk
