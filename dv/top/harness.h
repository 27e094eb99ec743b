// Top-level testbench harness

#pragma once

#include <complex>
#include <cstdarg>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "krk_regs.h"
#include "model/chip.h"
#include "models.h"
#include "records.h"
#include "scoreboard.h"

class VerilatedContext;

namespace krk {

class Bench;
class DutPorts;
class LinkChannel;
class RingReader;
struct PinInputs;
struct PinOutputs;

// Build of the first chip of the run, set by the runner
extern const bool kFullBuild;

struct Options {
  std::string test;
  uint64_t seed = 1;
  uint64_t max_cycles = 2000000;
  bool verbose = false;
  // Feeds the model's own triggers to the qubits and the scoreboard in place
  // of the design's, to check a test's stimulus before the design runs it
  bool loopback = false;
};

// One chip of the run: its Verilated top, its neighbours, its reference model
// and its scoreboard. The clock, the sync source and the verdict belong to
// the Bench and are shared by every chip.
class Harness {
 public:
  Harness(Bench& bench, std::unique_ptr<DutPorts> dut, const std::string& name, uint64_t seed);
  ~Harness();
  Harness(const Harness&) = delete;
  Harness& operator=(const Harness&) = delete;

  bool full() const { return full_; }
  const std::string& name() const { return name_; }
  // The other chip of a two-chip run; fails the test in a one-chip run
  Harness& peer();
  bool has_peer() const;
  Bench& bench() { return bench_; }

  // Clock. One tick is one clk_i cycle of every chip. cycle() is the port
  // cycle that the next tick drives, counted from construction.
  void tick(uint64_t cycles = 1);
  uint64_t cycle() const;
  void set_watchdog(uint64_t max_cycles);
  void on_cycle(std::function<void(uint64_t)> hook);

  // Hardware reset of this chip: rst_ni low for low_cycles, then released.
  // The model restarts from its reset state.
  void reset(unsigned low_cycles = 4);
  void set_reset(bool asserted);
  bool in_reset() const { return reset_asserted_; }

  // Register access through the AXI4-Lite master. The plain forms expect
  // OKAY and count an error otherwise.
  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);
  Resp read_resp(uint32_t addr, uint32_t* data);
  Resp write_resp(uint32_t addr, uint32_t data, uint8_t strobe = 0xF);
  void expect_read(uint32_t addr, uint32_t expected, uint32_t mask, const std::string& what);
  void expect_resp(Resp got, Resp expected, const std::string& what);

  // Memories
  void load_program(unsigned sequencer, const std::vector<uint64_t>& words, unsigned first = 0);
  void write_instruction(unsigned sequencer, unsigned index, uint64_t word);
  uint64_t read_instruction(unsigned sequencer, unsigned index);
  void write_weight(unsigned channel, unsigned index, int16_t wi, int16_t wq);
  void write_weights(unsigned channel, unsigned first, const std::vector<std::complex<int>>& weights);

  // Readout set-up of one channel: NCO, feedline and discriminator, then COMMIT
  void setup_channel(unsigned channel, const ChannelSetup& setup);

  // Timeline. align() sends a sync pulse with SYNC_ARM set so that the edge
  // cycle reads value, and returns once the load shows. ts() is the model
  // timestamp of the current cycle.
  void align(uint64_t value, unsigned width = 4);
  bool aligned() const;
  uint64_t ts() const;
  uint64_t cycle_of_ts(uint64_t ts) const;
  void run_until_ts(uint64_t ts);
  void start_at(uint32_t mask, uint64_t ts);
  void start_now(unsigned sequencer);

  // Waits for a condition, failing the test after max_cycles
  bool wait_until(const std::function<bool()>& condition, uint64_t max_cycles,
                  const std::string& what);
  bool wait_sequencer_state(unsigned sequencer, unsigned state, uint64_t max_cycles);
  unsigned sequencer_state(unsigned sequencer);

  // Results and error records seen through registers
  ResultRecord read_last_result(unsigned channel);
  ErrorRecord read_last_error();
  uint32_t result_count(unsigned channel);

  // Checks and progress. PASS is printed by finish() only when no check
  // failed; the return value is the process exit status.
  void check(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void progress(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void info(const char* format, ...) __attribute__((format(printf, 2, 3)));
  uint64_t errors() const;
  int finish();

  // Level of irq_o in the cycle last sampled
  bool irq() const { return irq_; }

  // Pins of the current cycle, for checks made at the port from a cycle hook
  const PinInputs& port_inputs() const;
  const PinOutputs& port_outputs() const;

  // Cycle in which the latest AXI4-Lite write had both its address and its
  // data accepted. The model hears of every write at that cycle as well as
  // at its response.
  uint64_t last_write_accept() const { return write_accept_cycle_; }

  // Holds a write response on the DMA's B channel, as a slave that missed the
  // chip's reset would, until the chip takes it or cycle until is reached.
  // The slave memory model knows nothing of it.
  void present_late_response(Resp resp, uint64_t until);
  bool late_response_active() const { return late_active_; }
  // Cycle in which the chip took the late response, if it did
  std::optional<uint64_t> late_response_taken() const { return late_taken_; }

  const Options& options() const;
  std::mt19937_64& rng() { return rng_; }

  // Testbench models. The sync source is the Bench's, shared by the chips.
  AxiLiteMaster axil;
  Converter converter;
  SyncSource& sync;
  WaveGen wavegen;
  QubitModel qubits;
  AxiMemory dma_memory;
  LinkPort link;
  // Drives the link receive port in place of the idle link when set
  std::function<void(LinkSignals&, uint64_t)> link_source;

  // Reference model and scoreboard
  model::Chip model;
  Scoreboard scoreboard;

  // Result ring of the default set-up. The DMA is on from the start of every
  // test, and the testbench reads the ring from memory and matches it
  // against the model when the test ends. A test that sets up a ring of its
  // own releases this one first.
  void open_default_ring();
  void close_default_ring();
  void release_default_ring();
  RingReader* default_ring() { return default_ring_.get(); }

 private:
  friend class Bench;
  void drive_inputs(uint64_t cycle);
  void sample_outputs(uint64_t cycle);
  void clock(bool level);
  void final();
  void note_write_accept(uint64_t cycle);
  void drive_late_response(PinInputs& pins, uint64_t cycle);
  void sample_late_response(uint64_t cycle);

  Bench& bench_;
  std::unique_ptr<DutPorts> dut_;
  std::unique_ptr<RingReader> default_ring_;
  std::unique_ptr<PinInputs> inputs_;
  std::unique_ptr<PinOutputs> outputs_;
  std::string name_;
  bool full_ = true;
  std::mt19937_64 rng_;
  bool reset_asserted_ = false;
  uint64_t reset_cycle_ = 0;
  bool irq_ = false;
  std::vector<Trigger> loopback_;

  // Write accept tracking
  bool address_taken_ = false;
  bool data_taken_ = false;
  uint32_t accept_addr_ = 0;
  uint32_t accept_data_ = 0;
  uint8_t accept_strobe_ = 0;
  uint64_t write_accept_cycle_ = 0;

  // Late write response
  bool late_active_ = false;
  Resp late_resp_ = Resp::Okay;
  uint64_t late_until_ = 0;
  std::optional<uint64_t> late_taken_;
};

// The clock, sync source, chips and verdict of one run. A two-chip run has
// the full chip first and the drive-only chip second, joined by a link
// channel from the full chip's transmit port to the drive-only chip's
// receive port.
class Bench {
 public:
  Bench(const Options& options, int argc, char** argv);
  ~Bench();
  Bench(const Bench&) = delete;
  Bench& operator=(const Bench&) = delete;

  // Adds a chip; make_full_ports() and make_drive_ports() give the tops
  Harness& add_chip(std::unique_ptr<DutPorts> dut, const std::string& name = "");
  // Joins the first chip's transmit port to the second chip's receive port
  void connect_link();
  size_t chips() const { return chips_.size(); }
  Harness& chip(size_t index) { return *chips_.at(index); }
  LinkChannel& channel();
  bool has_channel() const { return channel_ != nullptr; }
  VerilatedContext* context() { return context_.get(); }

  void tick(uint64_t cycles = 1);
  uint64_t cycle() const { return cycle_; }
  void set_watchdog(uint64_t max_cycles) { watchdog_ = cycle_ + max_cycles; }
  uint64_t watchdog() const { return watchdog_; }
  void on_cycle(std::function<void(uint64_t)> hook) { hooks_.push_back(std::move(hook)); }
  // Resets every chip together
  void reset(unsigned low_cycles = 4);

  void vfail(const std::string& chip, const char* format, va_list args);
  void progress(const std::string& text);
  uint64_t errors() const { return errors_; }
  int finish();

  const Options& options() const { return options_; }
  SyncSource sync;

 private:
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::vector<std::unique_ptr<Harness>> chips_;
  std::unique_ptr<LinkChannel> channel_;
  std::vector<std::function<void(uint64_t)>> hooks_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  uint64_t errors_ = 0;
  bool finished_ = false;
  bool aborted_ = false;
};

// A named top-level test. A two-chip test gets the full chip, whose peer()
// is the drive-only chip.
using TestFunction = void (*)(Harness&);
struct TestEntry {
  const char* name;
  TestFunction function;
  bool full_only;
  bool two_chip;
};
std::map<std::string, TestEntry>& test_registry();
struct TestRegistration {
  TestRegistration(const char* name, TestFunction function, bool full_only, bool two_chip = false);
};

#define KRK_TEST(name, full_only)                                               \
  static void test_##name(::krk::Harness&);                                     \
  static ::krk::TestRegistration registration_##name(#name, test_##name, full_only); \
  static void test_##name(::krk::Harness& tb)

#define KRK_TWO_CHIP_TEST(name)                                                          \
  static void test_##name(::krk::Harness&);                                              \
  static ::krk::TestRegistration registration_##name(#name, test_##name, true, true);    \
  static void test_##name(::krk::Harness& tb)

}  // namespace krk
