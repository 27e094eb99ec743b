// Top-level testbench harness

#include "harness.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vdut.h"
#include "ports.h"
#include "verilated.h"

namespace krk {

namespace {

constexpr unsigned kTriggerPorts = 16;
constexpr uint64_t kAccessLimit = 20000;

}  // namespace

std::map<std::string, TestEntry>& test_registry() {
  static std::map<std::string, TestEntry> registry;
  return registry;
}

TestRegistration::TestRegistration(const char* name, TestFunction function, bool full_only) {
  test_registry()[name] = TestEntry{name, function, full_only};
}

Harness::Harness(const Options& options, int argc, char** argv)
    : model(kFullBuild), options_(options), context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->randReset(2);
  dut_.reset(new Vdut(context_.get(), "top"));
  rng_.seed(options.seed);

  // Seed every model from the test seed
  axil.seed(options.seed * 7 + 1);
  converter.seed(options.seed * 7 + 2);
  qubits.seed(options.seed * 7 + 3);
  dma_memory.seed(options.seed * 7 + 4);
  qubits.attach(&converter);
  set_watchdog(options.max_cycles);

  // Route model and protocol errors into the test verdict
  auto sink = [this](const std::string& message) { fail("%s", message.c_str()); };
  axil.set_error_sink(sink);
  dma_memory.set_error_sink(sink);
  link.set_error_sink(sink);
  scoreboard.set_error_sink(sink);
  scoreboard.set_verbose(options.verbose);
  model.set_error_sink([this](const std::string& message) { fail("model: %s", message.c_str()); });
  if (options.verbose) {
    model.set_log([this](const std::string& message) {
      std::printf("[%8llu] model %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
    });
  }

  // Settle the clock low before the first cycle
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
}

Harness::~Harness() {
  if (dut_) dut_->final();
}

void Harness::drive_inputs() {
  Vdut& dut = *dut_;
  dut.clk_i = 0;
  dut.rst_ni = reset_asserted_ ? 0 : 1;

  // AXI4-Lite master
  AxiLiteSignals bus;
  if (!reset_asserted_) axil.drive(bus, cycle_);
  dut.s_axil_awvalid_i = bus.awvalid;
  dut.s_axil_awaddr_i = bus.awaddr & 0xFFFFFF;
  dut.s_axil_wvalid_i = bus.wvalid;
  dut.s_axil_wdata_i = bus.wdata;
  dut.s_axil_wstrb_i = bus.wstrb;
  dut.s_axil_bready_i = bus.bready;
  dut.s_axil_arvalid_i = bus.arvalid;
  dut.s_axil_araddr_i = bus.araddr & 0xFFFFFF;
  dut.s_axil_rready_i = bus.rready;

  // AXI4 slave memory
  AxiSignals memory;
  dma_memory.drive(memory, cycle_);
  dut.m_axi_awready_i = memory.awready;
  dut.m_axi_wready_i = memory.wready;
  dut.m_axi_bvalid_i = memory.bvalid;
  dut.m_axi_bresp_i = memory.bresp;

  // Link receive port
  LinkSignals link_signals;
  link.drive(link_signals, cycle_);
  if (link_source) link_source(link_signals, cycle_);
  dut.link_rx_valid_i = link_signals.rx_valid;
  dut.link_rx_sop_i = link_signals.rx_sop;
  dut.link_rx_data_i = link_signals.rx_data;

  // Sync and converters
  model::PortInputs inputs;
  inputs.reset = reset_asserted_;
  inputs.sync = sync.level(cycle_);
  dut.sync_i = inputs.sync;
#ifndef KRK_DRIVE_ONLY
  // Keep the tones coherent with the NCOs, which restart at every load
  std::optional<uint64_t> load = model.pending_load_cycle();
  if (load && *load == cycle_) converter.set_reference_cycle(cycle_);
  converter.generate(cycle_, inputs.adc);
  for (unsigned f = 0; f < 2; ++f) {
    const AdcCycle& adc = inputs.adc[f];
    set_bits(dut.adc_valid_i, f, 1, adc.valid);
    set_bits(dut.adc_overrange_i, f * 6, 6, adc.overrange);
    for (unsigned k = 0; k < 6; ++k) {
      set_bits(dut.adc_sample_i, (f * 6 + k) * 12, 12, static_cast<uint16_t>(adc.sample[k]) & 0xFFF);
    }
  }
#endif
  dut.eval();

  // Step the model on the same inputs, collecting this cycle's predictions
  model.step(cycle_, inputs);
  std::vector<model::ExpectedTrigger> expected = model.take_triggers();
  scoreboard.expect(expected);
  if (options_.loopback) {
    for (const auto& trigger : expected) {
      loopback_.push_back(Trigger{trigger.first, trigger.port, trigger.wave, trigger.amplitude, trigger.frame_phase,
                                  trigger.fine_delay, trigger.late});
    }
  }
}

void Harness::sample_outputs() {
  Vdut& dut = *dut_;

  // Registers settle at the first edge of a reset that starts from random
  // state, so the outputs of that cycle are not checked
  if (reset_asserted_ && cycle_ == reset_cycle_) {
    scoreboard.end_cycle(cycle_);
    return;
  }

  // AXI4-Lite handshakes at the closing edge
  AxiLiteSignals bus;
  bus.awvalid = dut.s_axil_awvalid_i;
  bus.wvalid = dut.s_axil_wvalid_i;
  bus.bready = dut.s_axil_bready_i;
  bus.arvalid = dut.s_axil_arvalid_i;
  bus.rready = dut.s_axil_rready_i;
  bus.awready = dut.s_axil_awready_o;
  bus.wready = dut.s_axil_wready_o;
  bus.bvalid = dut.s_axil_bvalid_o;
  bus.bresp = dut.s_axil_bresp_o;
  bus.arready = dut.s_axil_arready_o;
  bus.rvalid = dut.s_axil_rvalid_o;
  bus.rdata = dut.s_axil_rdata_o;
  bus.rresp = dut.s_axil_rresp_o;
  if (!reset_asserted_) axil.sample(bus, cycle_);

  // AXI4 master of the result DMA
  AxiSignals memory;
  memory.awvalid = dut.m_axi_awvalid_o;
  memory.awaddr = dut.m_axi_awaddr_o;
  memory.awlen = dut.m_axi_awlen_o;
  memory.awsize = dut.m_axi_awsize_o;
  memory.awburst = dut.m_axi_awburst_o;
  memory.wvalid = dut.m_axi_wvalid_o;
  for (unsigned w = 0; w < 4; ++w) memory.wdata[w] = static_cast<uint32_t>(get_bits(dut.m_axi_wdata_o, 32 * w, 32));
  memory.wstrb = dut.m_axi_wstrb_o;
  memory.wlast = dut.m_axi_wlast_o;
  memory.bready = dut.m_axi_bready_o;
  if (!reset_asserted_) dma_memory.sample(memory, cycle_);

  // Link transmit port
  LinkSignals link_signals;
#ifndef KRK_DRIVE_ONLY
  link_signals.tx_valid = dut.link_tx_valid_o;
  link_signals.tx_sop = dut.link_tx_sop_o;
  link_signals.tx_data = dut.link_tx_data_o;
#endif
  if (!reset_asserted_) link.sample(link_signals, cycle_);

  // Pulse triggers
  std::vector<Trigger> observed;
  for (unsigned port = 0; port < kTriggerPorts && !options_.loopback; ++port) {
    if (!get_bits(dut.trig_valid_o, port, 1)) continue;
    Trigger trigger;
    trigger.cycle = cycle_;
    trigger.port = port;
    trigger.wave = static_cast<unsigned>(get_bits(dut.trig_wave_o, port * 10, 10));
    trigger.amplitude = static_cast<unsigned>(get_bits(dut.trig_amplitude_o, port * 16, 16));
    trigger.frame_phase = static_cast<unsigned>(get_bits(dut.trig_frame_phase_o, port * 16, 16));
    trigger.fine_delay = static_cast<unsigned>(get_bits(dut.trig_fine_delay_o, port * 3, 3));
    trigger.late = get_bits(dut.trig_late_o, port, 1);
    observed.push_back(trigger);
  }
  for (auto entry = loopback_.begin(); entry != loopback_.end();) {
    if (entry->cycle <= cycle_) {
      observed.push_back(*entry);
      observed.back().cycle = cycle_;
      entry = loopback_.erase(entry);
    } else {
      ++entry;
    }
  }
  for (const Trigger& trigger : observed) {
    if (trigger.fine_delay > 5) fail("trigger with fine delay %u: %s", trigger.fine_delay, trigger.str().c_str());
    wavegen.record(trigger);
    qubits.on_trigger(trigger);
    scoreboard.observe(trigger);
    if (options_.verbose) std::printf("[%8llu] trigger %s\n", static_cast<unsigned long long>(cycle_), trigger.str().c_str());
  }
  scoreboard.end_cycle(cycle_);

  // Interrupt agrees with the model
  irq_ = dut.irq_o;
}

void Harness::tick(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    if (cycle_ >= watchdog_) {
      fail("watchdog: cycle limit reached at cycle %llu", static_cast<unsigned long long>(cycle_));
      std::exit(finish());
    }
    drive_inputs();
    sample_outputs();
    for (auto& hook : hooks_) hook(cycle_);

    // Rising edge that ends the cycle
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    if (context_->gotFinish()) {
      fail("simulation stopped by the design ($finish or $stop)");
      std::exit(finish());
    }
    ++cycle_;
  }
}

void Harness::set_reset(bool asserted) {
  if (asserted && !reset_asserted_) {
    reset_cycle_ = cycle_;
    axil.reset();
    dma_memory.reset();
    model.reset(cycle_);
  }
  reset_asserted_ = asserted;

  // Assert asynchronously, in the middle of the cycle
  dut_->rst_ni = asserted ? 0 : 1;
  dut_->eval();
}

void Harness::reset(unsigned low_cycles) {
  set_reset(true);
  tick(low_cycles);
  set_reset(false);
}

Resp Harness::write_resp(uint32_t addr, uint32_t data, uint8_t strobe) {
  size_t index = axil.issue_write(addr, data, strobe);
  uint64_t limit = cycle_ + kAccessLimit;
  while (!axil.operation(index).done) {
    if (cycle_ >= limit) {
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
  uint64_t limit = cycle_ + kAccessLimit;
  while (!axil.operation(index).done) {
    if (cycle_ >= limit) {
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
  write(krk_nco_reg(channel, KRK_NCO_CTRL), setup.feedline & 1);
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

uint64_t Harness::ts() const { return model.ts_at(cycle_); }

uint64_t Harness::cycle_of_ts(uint64_t ts) const { return model.cycle_at(ts); }

void Harness::align(uint64_t value, unsigned width) {
  write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
  write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
  write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, width);
  uint32_t control = read(KRK_WIN_TIMEBASE + KRK_TB_CTRL) & KRK_TB_CTRL_REALIGN;
  write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, control | KRK_TB_CTRL_SYNC_ARM);

  // Send the pulse and wait for the load to show
  uint64_t edge = cycle_ + 3;
  sync.pulse(edge, width + 2);
  uint64_t shows = edge + (width == 0 ? 1 : width) + 1;
  while (cycle_ <= shows) tick();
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
  if (model.ts_known() && static_cast<int64_t>(time - ts()) <= 0) {
    fail("start time %llu passed before START_MASK was written", static_cast<unsigned long long>(time));
  }
}

void Harness::start_now(unsigned sequencer) {
  uint32_t control = read(krk_seq_reg(sequencer, KRK_SQ_CTRL)) & KRK_SQ_CTRL_LATE_FIRE;
  write(krk_seq_reg(sequencer, KRK_SQ_CTRL), control | KRK_SQ_CTRL_START);
}

bool Harness::wait_until(const std::function<bool()>& condition, uint64_t max_cycles, const std::string& what) {
  uint64_t limit = cycle_ + max_cycles;
  while (!condition()) {
    if (cycle_ >= limit) {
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

void Harness::vfail(const char* format, va_list args) {
  char text[2048];
  std::vsnprintf(text, sizeof text, format, args);
  ++errors_;
  if (errors_ <= 40 || std::strncmp(text, "model:", 6) == 0) std::printf("ERROR [%8llu] %s\n", static_cast<unsigned long long>(cycle_), text);
  if (errors_ == 40) std::printf("ERROR further errors are counted only\n");
}

void Harness::check(bool ok, const char* format, ...) {
  if (ok) return;
  va_list args;
  va_start(args, format);
  vfail(format, args);
  va_end(args);
}

void Harness::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  vfail(format, args);
  va_end(args);
}

void Harness::progress(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[%8llu] %s: %s\n", static_cast<unsigned long long>(cycle_), options_.test.c_str(), text);
  std::fflush(stdout);
}

void Harness::info(const char* format, ...) {
  if (!options_.verbose) return;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[%8llu] %s\n", static_cast<unsigned long long>(cycle_), text);
}

int Harness::finish() {
  if (finished_) return errors_ == 0 ? 0 : 1;
  finished_ = true;

  // Let the model's queued triggers and outstanding predictions come due,
  // then report anything unmatched
  uint64_t limit = cycle_ + 20000;
  while ((model.queued_triggers() > 0 || scoreboard.pending() > 0) && cycle_ < limit && cycle_ < watchdog_) tick();
  scoreboard.drain(cycle_);
  std::printf("%s: %llu cycles, %llu triggers matched (%llu late), %zu triggers recorded\n",
              options_.test.c_str(), static_cast<unsigned long long>(cycle_),
              static_cast<unsigned long long>(scoreboard.matched()),
              static_cast<unsigned long long>(scoreboard.matched_late()), wavegen.triggers().size());
  if (errors_ == 0) {
    std::printf("PASS %s\n", options_.test.c_str());
    return 0;
  }
  std::printf("FAIL %s: %llu errors\n", options_.test.c_str(), static_cast<unsigned long long>(errors_));
  return 1;
}

}  // namespace krk
