// Top-level testbench harness

#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "link_channel.h"
#include "ports.h"
#include "ring.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace krk {

namespace {

constexpr uint64_t kAccessLimit = 20000;
// Cycles the default rings get to settle and drain at the end of a test
constexpr uint64_t kCloseCycles = 60000;

}  // namespace

std::map<std::string, TestEntry>& test_registry() {
  static std::map<std::string, TestEntry> registry;
  return registry;
}

TestRegistration::TestRegistration(const char* name, TestFunction function, bool full_only, bool two_chip) {
  test_registry()[name] = TestEntry{name, function, full_only, two_chip};
}

// Bench

Bench::Bench(const Options& options, int argc, char** argv) : options_(options), context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->randReset(2);
  set_watchdog(options.max_cycles);
}

Bench::~Bench() {
  for (auto& chip : chips_) chip->final();
}

Harness& Bench::add_chip(std::unique_ptr<DutPorts> dut, const std::string& name) {
  uint64_t seed = options_.seed + 1000 * chips_.size();
  chips_.emplace_back(new Harness(*this, std::move(dut), name, seed));
  return *chips_.back();
}

void Bench::connect_link() {
  channel_.reset(new LinkChannel);
  channel_->seed(options_.seed * 7 + 5);
}

LinkChannel& Bench::channel() {
  if (!channel_) {
    std::printf("FAIL %s: the link channel exists only in a two-chip run\n", options_.test.c_str());
    std::exit(1);
  }
  return *channel_;
}

void Bench::tick(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    if (cycle_ >= watchdog_) {
      std::printf("ERROR [%8llu] watchdog: cycle limit reached at cycle %llu\n",
                  static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(cycle_));
      ++errors_;
      aborted_ = true;
      std::exit(finish());
    }

    // The full chip's transmit word of this cycle is registered, so it is
    // known once its inputs are driven and can cross a zero-delay channel
    for (size_t index = 0; index < chips_.size(); ++index) {
      if (index == 1 && channel_) {
        // Outputs in reset may hold random state from the first edge
        LinkSignals sent = chips_[0]->in_reset() ? LinkSignals{} : chips_[0]->outputs_->link;
        chips_[1]->link.set_rx(channel_->step(cycle_, sent));
      }
      chips_[index]->drive_inputs(cycle_);
    }
    for (auto& chip : chips_) chip->sample_outputs(cycle_);
    for (auto& hook : hooks_) hook(cycle_);

    // Rising edge that ends the cycle
    context_->timeInc(1);
    for (auto& chip : chips_) chip->clock(true);
    context_->timeInc(1);
    if (context_->gotFinish()) {
      std::printf("ERROR [%8llu] simulation stopped by the design ($finish or $stop)\n",
                  static_cast<unsigned long long>(cycle_));
      ++errors_;
      aborted_ = true;
      std::exit(finish());
    }
    ++cycle_;
  }
}

void Bench::reset(unsigned low_cycles) {
  for (auto& chip : chips_) chip->set_reset(true);
  tick(low_cycles);
  for (auto& chip : chips_) chip->set_reset(false);
}

void Bench::vfail(const std::string& chip, const char* format, va_list args) {
  char text[2048];
  std::vsnprintf(text, sizeof text, format, args);
  ++errors_;
  std::string prefix = chips_.size() > 1 && !chip.empty() ? chip + ": " : "";
  bool model = std::strncmp(text, "model:", 6) == 0;
  if (errors_ <= 40 || model) {
    std::printf("ERROR [%8llu] %s%s\n", static_cast<unsigned long long>(cycle_), prefix.c_str(), text);
  }
  if (errors_ == 40) std::printf("ERROR further errors are counted only\n");
}

void Bench::progress(const std::string& text) {
  std::printf("[%8llu] %s: %s\n", static_cast<unsigned long long>(cycle_), options_.test.c_str(), text.c_str());
  std::fflush(stdout);
}

int Bench::finish() {
  if (finished_) return errors_ == 0 ? 0 : 1;
  finished_ = true;

  // Match the default rings
  if (!aborted_) {
    watchdog_ = std::max(watchdog_, cycle_ + kCloseCycles);
    for (auto& chip : chips_) chip->close_default_ring();
  }

  // Let the models' queued triggers and outstanding predictions come due,
  // then report anything unmatched
  uint64_t limit = cycle_ + 20000;
  auto busy = [&] {
    for (auto& chip : chips_) {
      if (chip->model.queued_triggers() > 0 || chip->scoreboard.pending() > 0) return true;
    }
    return false;
  };
  while (busy() && cycle_ < limit && cycle_ < watchdog_) tick();
  if (channel_) tick(64);
  for (auto& chip : chips_) {
    chip->scoreboard.drain(cycle_);
    chip->link.drain(cycle_);
    std::string label = chips_.size() > 1 ? chip->name() + " chip, " : "";
    std::printf("%s: %s%llu cycles, %llu triggers matched (%llu late), %zu triggers recorded\n", options_.test.c_str(),
                label.c_str(), static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(chip->scoreboard.matched()),
                static_cast<unsigned long long>(chip->scoreboard.matched_late()), chip->wavegen.triggers().size());
    if (chip->link.packets_checked() > 0 || chip->link.packets_received() > 0) {
      std::printf("%s: %slink %llu packets sent and checked, %llu received\n", options_.test.c_str(), label.c_str(),
                  static_cast<unsigned long long>(chip->link.packets_checked()),
                  static_cast<unsigned long long>(chip->link.packets_received()));
    }
  }

  // Write coverage only when the run names a file, so that runs outside the
  // test rules leave no coverage.dat behind
  if (std::strlen(context_->commandArgsPlusMatch("verilator+coverage+file+")) > 0) {
    context_->coveragep()->write();
  }

  if (errors_ == 0) {
    std::printf("PASS %s\n", options_.test.c_str());
    return 0;
  }
  std::printf("FAIL %s: %llu errors\n", options_.test.c_str(), static_cast<unsigned long long>(errors_));
  return 1;
}

// One chip

Harness::Harness(Bench& bench, std::unique_ptr<DutPorts> dut, const std::string& name, uint64_t seed)
    : sync(bench.sync),
      model(dut->full()),
      bench_(bench),
      dut_(std::move(dut)),
      inputs_(new PinInputs),
      outputs_(new PinOutputs),
      name_(name.empty() ? (dut_->full() ? "full" : "drive") : name),
      full_(dut_->full()) {
  rng_.seed(seed);

  // Seed every model from the test seed
  axil.seed(seed * 7 + 1);
  converter.seed(seed * 7 + 2);
  qubits.seed(seed * 7 + 3);
  dma_memory.seed(seed * 7 + 4);
  qubits.attach(&converter);
  link.attach(&model);

  // Route model and protocol errors into the test verdict
  auto sink = [this](const std::string& message) { fail("%s", message.c_str()); };
  axil.set_error_sink(sink);
  dma_memory.set_error_sink(sink);
  link.set_error_sink(sink);
  scoreboard.set_error_sink(sink);
  scoreboard.set_verbose(options().verbose);
  model.set_error_sink([this](const std::string& message) { fail("model: %s", message.c_str()); });
  if (options().verbose) {
    model.set_log([this](const std::string& message) {
      std::printf("[%8llu] %s model %s\n", static_cast<unsigned long long>(cycle()), name_.c_str(), message.c_str());
    });
  }

  // Settle the clock low before the first cycle
  dut_->set_clock(false);
  dut_->set_reset(false);
  dut_->eval();
}

Harness::~Harness() = default;

void Harness::open_default_ring() {
  dma_memory.set_stall(0.2, 0.2);
  dma_memory.set_response_delay(0, 24);
  RingSetup setup;
  setup.size = 1u << 20;
  default_ring_.reset(new RingReader(*this));
  default_ring_->watch(setup);
}

void Harness::close_default_ring() {
  if (!default_ring_) return;
  default_ring_->close(has_peer() ? name_ + " chip default ring" : "default ring");
  default_ring_.reset();
}

void Harness::release_default_ring() {
  if (!default_ring_) return;
  progress("the test sets up a ring of its own");
  close_default_ring();
}

void Harness::final() {
  if (dut_) dut_->final();
}

Harness& Harness::peer() {
  for (size_t index = 0; index < bench_.chips(); ++index) {
    if (&bench_.chip(index) != this) return bench_.chip(index);
  }
  fail("peer(): this run has one chip");
  std::exit(finish());
}

bool Harness::has_peer() const { return bench_.chips() > 1; }

uint64_t Harness::cycle() const { return bench_.cycle(); }
void Harness::set_watchdog(uint64_t max_cycles) { bench_.set_watchdog(max_cycles); }
void Harness::on_cycle(std::function<void(uint64_t)> hook) { bench_.on_cycle(std::move(hook)); }
void Harness::tick(uint64_t cycles) { bench_.tick(cycles); }
uint64_t Harness::errors() const { return bench_.errors(); }
int Harness::finish() { return bench_.finish(); }
const Options& Harness::options() const { return bench_.options(); }

void Harness::drive_inputs(uint64_t cycle) {
  PinInputs& pins = *inputs_;
  pins = PinInputs{};
  pins.reset = reset_asserted_;
  dut_->set_clock(false);

  // Bus masters, link and sync
  if (!reset_asserted_) axil.drive(pins.axil, cycle);
  dma_memory.drive(pins.axi, cycle);
  drive_late_response(pins, cycle);
  link.drive(pins.link, cycle);
  if (link_source) link_source(pins.link, cycle);
  pins.sync = sync.level(cycle);

  model::PortInputs inputs;
  inputs.reset = reset_asserted_;
  inputs.sync = pins.sync;
  inputs.link_valid = pins.link.rx_valid;
  inputs.link_sop = pins.link.rx_sop;
  inputs.link_data = pins.link.rx_data;

  // Keep the tones coherent with the NCOs, which restart at every load
  if (full_) {
    std::optional<uint64_t> load = model.pending_load_cycle();
    if (load && *load == cycle) converter.set_reference_cycle(cycle);
    converter.generate(cycle, inputs.adc);
    pins.adc = inputs.adc;
  }
  dut_->drive(pins);
  dut_->eval();
  dut_->sample(*outputs_);

  // Step the model on the same inputs, collecting this cycle's predictions
  model.step(cycle, inputs);
  std::vector<model::ExpectedTrigger> expected = model.take_triggers();
  scoreboard.expect(expected);
  if (options().loopback) {
    for (const auto& trigger : expected) {
      loopback_.push_back(Trigger{trigger.first, trigger.port, trigger.wave, trigger.amplitude, trigger.frame_phase,
                                  trigger.fine_delay, trigger.late});
    }
  }
}

void Harness::sample_outputs(uint64_t cycle) {
  PinOutputs& pins = *outputs_;
  sample_late_response(cycle);
  note_write_accept(cycle);

  // Registers settle at the first edge of a reset that starts from random
  // state, so the outputs of that cycle are not checked
  if (reset_asserted_ && cycle == reset_cycle_) {
    scoreboard.end_cycle(cycle);
    return;
  }

  // AXI4-Lite handshakes at the closing edge
  AxiLiteSignals bus = pins.axil;
  bus.awvalid = inputs_->axil.awvalid;
  bus.wvalid = inputs_->axil.wvalid;
  bus.bready = inputs_->axil.bready;
  bus.arvalid = inputs_->axil.arvalid;
  bus.rready = inputs_->axil.rready;
  if (!reset_asserted_) axil.sample(bus, cycle);

  // AXI4 master of the result DMA
  AxiSignals memory = pins.axi;
  memory.awready = inputs_->axi.awready;
  memory.wready = inputs_->axi.wready;
  memory.bvalid = inputs_->axi.bvalid;
  memory.bresp = inputs_->axi.bresp;
  if (!reset_asserted_) dma_memory.sample(memory, cycle);

  // Link transmit port
  if (!reset_asserted_) link.sample(pins.link, cycle);

  // Pulse triggers
  std::vector<Trigger> observed;
  if (!options().loopback) observed = pins.triggers;
  for (Trigger& trigger : observed) trigger.cycle = cycle;
  for (auto entry = loopback_.begin(); entry != loopback_.end();) {
    if (entry->cycle <= cycle) {
      observed.push_back(*entry);
      observed.back().cycle = cycle;
      entry = loopback_.erase(entry);
    } else {
      ++entry;
    }
  }
  for (const Trigger& trigger : observed) {
    if (trigger.fine_delay > 5) fail("trigger with fine delay %u: %s", trigger.fine_delay, trigger.str().c_str());
    wavegen.record(trigger);
    // In a two-chip run the drive-only chip plays on the full chip's qubits
    if (!full_ && has_peer()) {
      peer().qubits.on_trigger(trigger);
    } else {
      qubits.on_trigger(trigger);
    }
    scoreboard.observe(trigger);
    if (options().verbose) {
      std::printf("[%8llu] %s trigger %s\n", static_cast<unsigned long long>(cycle), name_.c_str(),
                  trigger.str().c_str());
    }
  }
  scoreboard.end_cycle(cycle);

  // Interrupt agrees with the model
  irq_ = pins.irq;
}

const PinInputs& Harness::port_inputs() const { return *inputs_; }
const PinOutputs& Harness::port_outputs() const { return *outputs_; }

void Harness::note_write_accept(uint64_t cycle) {
  // Transfers in flight at a reset are abandoned
  if (reset_asserted_) {
    address_taken_ = data_taken_ = false;
    return;
  }

  // Take the address and the data as each is accepted
  const AxiLiteSignals& master = inputs_->axil;
  const AxiLiteSignals& slave = outputs_->axil;
  if (master.awvalid && slave.awready) {
    address_taken_ = true;
    accept_addr_ = master.awaddr;
  }
  if (master.wvalid && slave.wready) {
    data_taken_ = true;
    accept_data_ = master.wdata;
    accept_strobe_ = master.wstrb;
  }
  if (!address_taken_ || !data_taken_) return;

  // The later of the two handshakes accepts the write
  address_taken_ = data_taken_ = false;
  write_accept_cycle_ = cycle;
  model.host_write_accepted(accept_addr_, accept_data_, accept_strobe_, cycle);
}

void Harness::present_late_response(Resp resp, uint64_t until) {
  late_active_ = true;
  late_resp_ = resp;
  late_until_ = until;
  late_taken_.reset();
}

void Harness::drive_late_response(PinInputs& pins, uint64_t cycle) {
  if (late_active_ && cycle >= late_until_) late_active_ = false;
  if (!late_active_) return;
  if (pins.axi.bvalid) {
    fail("late write response meets a response of the slave memory in cycle %llu",
         static_cast<unsigned long long>(cycle));
    late_active_ = false;
    return;
  }
  pins.axi.bvalid = true;
  pins.axi.bresp = static_cast<uint8_t>(late_resp_);
}

void Harness::sample_late_response(uint64_t cycle) {
  if (!late_active_ || !inputs_->axi.bvalid || !outputs_->axi.bready) return;
  late_taken_ = cycle;
  late_active_ = false;
}

void Harness::clock(bool level) {
  dut_->set_clock(level);
  dut_->eval();
}

void Harness::set_reset(bool asserted) {
  if (asserted && !reset_asserted_) {
    reset_cycle_ = cycle();
    if (default_ring_) default_ring_->note_reset();
    axil.reset();
    dma_memory.reset();
    link.reset(cycle());
    model.reset(cycle());
  }
  reset_asserted_ = asserted;

  // Assert asynchronously, in the middle of the cycle
  dut_->set_reset(asserted);
  dut_->eval();
}

void Harness::reset(unsigned low_cycles) {
  set_reset(true);
  tick(low_cycles);
  set_reset(false);
}

Resp Harness::write_resp(uint32_t addr, uint32_t data, uint8_t strobe) {
  size_t index = axil.issue_write(addr, data, strobe);
  uint64_t limit = cycle() + kAccessLimit;
  while (!axil.operation(index).done) {
    if (cycle() >= limit) {
      fail("AXI-Lite write to 0x%06x got no response", addr);
      return Resp::Slverr;
    }
    tick();
  }
  const auto& operation = axil.operation(index);
  if (operation.resp == Resp::Okay) model.host_write(addr, data, strobe, operation.done_cycle);
  return operation.resp;
}

Resp Harness::read_resp(uint32_t addr, uint32_t* data) {
  size_t index = axil.issue_read(addr);
  uint64_t limit = cycle() + kAccessLimit;
  while (!axil.operation(index).done) {
    if (cycle() >= limit) {
      fail("AXI-Lite read of 0x%06x got no response", addr);
      *data = 0;
      return Resp::Slverr;
    }
    tick();
  }
  *data = axil.operation(index).data;
  return axil.operation(index).resp;
}

uint32_t Harness::read(uint32_t addr) {
  uint32_t data = 0;
  Resp resp = read_resp(addr, &data);
  if (resp != Resp::Okay) fail("read of 0x%06x answered %s", addr, resp_name(resp));
  return data;
}

void Harness::write(uint32_t addr, uint32_t data) {
  Resp resp = write_resp(addr, data);
  if (resp != Resp::Okay) fail("write of 0x%08x to 0x%06x answered %s", data, addr, resp_name(resp));
}

void Harness::expect_read(uint32_t addr, uint32_t expected, uint32_t mask, const std::string& what) {
  uint32_t data = read(addr);
  if ((data & mask) != (expected & mask)) {
    fail("%s: read 0x%08x from 0x%06x, expected 0x%08x (mask 0x%08x)", what.c_str(), data, addr, expected, mask);
  }
}

void Harness::expect_resp(Resp got, Resp expected, const std::string& what) {
  if (got != expected) fail("%s: response %s, expected %s", what.c_str(), resp_name(got), resp_name(expected));
}

void Harness::write_instruction(unsigned sequencer, unsigned index, uint64_t word) {
  write(KRK_IMEM_ADDR(sequencer, index), static_cast<uint32_t>(word));
  write(KRK_IMEM_ADDR(sequencer, index) + 4, static_cast<uint32_t>(word >> 32));
}

uint64_t Harness::read_instruction(unsigned sequencer, unsigned index) {
  uint64_t low = read(KRK_IMEM_ADDR(sequencer, index));
  uint64_t high = read(KRK_IMEM_ADDR(sequencer, index) + 4);
  return low | (high << 32);
}

void Harness::load_program(unsigned sequencer, const std::vector<uint64_t>& words, unsigned first) {
  for (size_t n = 0; n < words.size(); ++n) write_instruction(sequencer, first + n, words[n]);
}

void Harness::write_weight(unsigned channel, unsigned index, int16_t wi, int16_t wq) {
  uint32_t data = (static_cast<uint32_t>(static_cast<uint16_t>(wq)) << 16) | static_cast<uint16_t>(wi);
  write(KRK_WEIGHT_ADDR(channel, index), data);
}

void Harness::write_weights(unsigned channel, unsigned first, const std::vector<std::complex<int>>& weights) {
  for (size_t n = 0; n < weights.size(); ++n) {
    write_weight(channel, first + n, static_cast<int16_t>(weights[n].real()), static_cast<int16_t>(weights[n].imag()));
  }
}

void Harness::setup_channel(unsigned channel, const ChannelSetup& setup) {
  write(krk_nco_reg(channel, KRK_NCO_FREQ), setup.frequency);
  write(krk_nco_reg(channel, KRK_NCO_PHASE), setup.phase);
  write(krk_nco_reg(channel, KRK_NCO_CTRL), setup.feedline & KRK_NCO_CTRL_FEEDLINE_MASK);
  write(krk_readout_reg(channel, KRK_RO_SHIFT), setup.shift);
  write(krk_readout_reg(channel, KRK_RO_M00), static_cast<uint16_t>(setup.m00));
  write(krk_readout_reg(channel, KRK_RO_M01), static_cast<uint16_t>(setup.m01));
  write(krk_readout_reg(channel, KRK_RO_M10), static_cast<uint16_t>(setup.m10));
  write(krk_readout_reg(channel, KRK_RO_M11), static_cast<uint16_t>(setup.m11));
  write(krk_readout_reg(channel, KRK_RO_THRESHOLD0), static_cast<uint32_t>(setup.threshold0));
  write(krk_readout_reg(channel, KRK_RO_THRESHOLD1), static_cast<uint32_t>(setup.threshold1));
  write(krk_readout_reg(channel, KRK_RO_MARGIN), setup.margin);
  write(krk_readout_reg(channel, KRK_RO_COMMIT), 1);
}

bool Harness::aligned() const { return model.ts_known(); }

uint64_t Harness::ts() const { return model.ts_at(cycle()); }

uint64_t Harness::cycle_of_ts(uint64_t ts) const { return model.cycle_at(ts); }

void Harness::align(uint64_t value, unsigned width) {
  write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, width);
  uint32_t control = read(KRK_WIN_TIMEBASE + KRK_TB_CTRL) & KRK_TB_CTRL_REALIGN;
  write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, control | KRK_TB_CTRL_SYNC_ARM);

  // Send the pulse and wait for the load to show
  uint64_t edge = cycle() + 3;
  sync.pulse(edge, width + 2);
  uint64_t shows = edge + (width == 0 ? 1 : width) + 1;
  while (cycle() <= shows) tick();
  if (!model.ts_known() || model.last_load_cycle() != shows) {
    fail("alignment: model did not load the timestamp in cycle %llu", static_cast<unsigned long long>(shows));
  }
  progress("timestamp aligned: cycle %llu reads %llu", static_cast<unsigned long long>(edge),
           static_cast<unsigned long long>(value));
}

void Harness::run_until_ts(uint64_t target) {
  if (!model.ts_known()) {
    fail("run_until_ts before the timestamp is aligned");
    return;
  }
  while (static_cast<int64_t>(ts() - target) < 0) tick();
}

void Harness::start_at(uint32_t mask, uint64_t time) {
  write(KRK_WIN_GLOBAL + KRK_START_TIME_LO, static_cast<uint32_t>(time));
  write(KRK_WIN_GLOBAL + KRK_START_TIME_HI, static_cast<uint32_t>(time >> 32));
  write(KRK_WIN_GLOBAL + KRK_START_MASK, mask);

  // Fail a start that cannot land on its time, because START_MASK is in
  // force only from the third cycle after its handshakes
  uint64_t armed = last_write_accept() + 3;
  if (model.ts_known() && static_cast<int64_t>(time - model.ts_at(armed)) < 0) {
    fail("start time %llu passed before START_MASK was in force in cycle %llu", static_cast<unsigned long long>(time),
         static_cast<unsigned long long>(armed));
  }
}

void Harness::start_now(unsigned sequencer) {
  uint32_t control = read(krk_seq_reg(sequencer, KRK_SQ_CTRL)) & KRK_SQ_CTRL_LATE_FIRE;
  write(krk_seq_reg(sequencer, KRK_SQ_CTRL), control | KRK_SQ_CTRL_START);
}

bool Harness::wait_until(const std::function<bool()>& condition, uint64_t max_cycles, const std::string& what) {
  uint64_t limit = cycle() + max_cycles;
  while (!condition()) {
    if (cycle() >= limit) {
      fail("timed out after %llu cycles waiting for %s", static_cast<unsigned long long>(max_cycles), what.c_str());
      return false;
    }
    tick();
  }
  return true;
}

unsigned Harness::sequencer_state(unsigned sequencer) {
  return read(krk_seq_reg(sequencer, KRK_SQ_STATUS)) & KRK_SQ_STATUS_STATE_MASK;
}

bool Harness::wait_sequencer_state(unsigned sequencer, unsigned state, uint64_t max_cycles) {
  return wait_until([&] { return sequencer_state(sequencer) == state; }, max_cycles,
                    "sequencer " + std::to_string(sequencer) + " state " + std::to_string(state));
}

ResultRecord Harness::read_last_result(unsigned channel) {
  uint32_t words[4];
  for (unsigned w = 0; w < 4; ++w) words[w] = read(KRK_WIN_ROUTER + KRK_RT_LAST_RESULT(channel, w));
  return decode_result(words);
}

ErrorRecord Harness::read_last_error() {
  uint32_t words[4];
  for (unsigned w = 0; w < 4; ++w) words[w] = read(KRK_WIN_GLOBAL + KRK_LAST_ERROR0 + 4 * w);
  return decode_error(words);
}

uint32_t Harness::result_count(unsigned channel) { return read(krk_readout_reg(channel, KRK_RO_RESULT_COUNT)); }

void Harness::check(bool ok, const char* format, ...) {
  if (ok) return;
  va_list args;
  va_start(args, format);
  bench_.vfail(name_, format, args);
  va_end(args);
}

void Harness::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  bench_.vfail(name_, format, args);
  va_end(args);
}

void Harness::progress(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  bench_.progress(has_peer() ? name_ + ": " + text : std::string(text));
}

void Harness::info(const char* format, ...) {
  if (!options().verbose) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[%8llu] %s\n", static_cast<unsigned long long>(cycle()), text);
}

}  // namespace krk
