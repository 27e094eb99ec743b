// Transaction-level reference model of the chip

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "../models.h"
#include "../records.h"
#include "../sizes.h"
#include "link.h"

namespace krk::model {

constexpr unsigned kParityUnits = 4;
constexpr unsigned kSlots = 4;
constexpr unsigned kQueueDepth = 16;
constexpr unsigned kAcqOrderDepth = 8;
constexpr unsigned kAcqLead = 8;
constexpr unsigned kImemWords = 4096;
constexpr unsigned kWeightDepth = 1024;

// Fixed latencies from the last sample of a window at the port
constexpr unsigned kIntegratorOut = 9;
constexpr unsigned kDiscriminatorOut = 15;
constexpr unsigned kWaitUnitIn = 17;
// From an instruction's issue to the first port cycle in which its event is on
// time
constexpr unsigned kInsertToPort = 4;
// Extra cycles before the target of a taken JUMP, BRANCH or DBNZ issues
constexpr unsigned kBranchRedirect = 2;

// A trigger the model expects at a port. On-time triggers have first == last;
// a late trigger fired under LATE_FIRE may come in any cycle of the range.
struct ExpectedTrigger {
  unsigned port = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  unsigned wave = 0;
  unsigned amplitude = 0;
  unsigned frame_phase = 0;
  unsigned fine_delay = 0;
  bool late = false;
  unsigned id = 0;
  std::string str() const;
};

// A result as the model predicts it at the discriminator output
struct Result {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  bool state_certain = true;
  uint32_t flags = 0;
  uint32_t flags_uncertain = 0;
  unsigned epoch = 0;
  bool epoch_certain = true;
  int64_t i = 0;
  int64_t q = 0;
  double iq_tolerance = 0;
  bool iq_checked = true;
  uint64_t open_time = 0;
  uint64_t open_time_slack = 0;
  uint64_t cycle = 0;          // discriminator output, earliest
  uint64_t cycle_last = 0;     // discriminator output, latest
  double u = 0;                // projections, for margin reports
  double v = 0;
  std::string str() const;
};

// An error record the model expects in the collector
struct ExpectedError {
  unsigned source = 0;
  unsigned cause = 0;
  uint64_t detail = 0;
  uint64_t detail_mask = ~uint64_t{0};
  uint64_t cycle = 0;
  std::string str() const;
};

// A local result or an error record as it enters the record path
struct RecordEntry {
  bool error = false;
  bool remote = false;
  Result result;
  ExpectedError error_record;
};

struct PortInputs {
  bool reset = false;
  std::array<AdcCycle, kFeedlines> adc{};
  bool sync = false;
  bool link_valid = false;
  bool link_sop = false;
  uint64_t link_data = 0;
};

class Chip;

// Capture entry of one port cycle for both sources: the raw feedline and the
// mixer output of the channel selected in CTRL at that cycle, or by a start
// write just after it. The mixer's I and Q are the ranges of (i + 64) >>> 7
// that the table error leaves.
struct CaptureEntry {
  std::array<uint32_t, 3> raw{};
  int64_t i_low = 0;
  int64_t i_high = 0;
  int64_t q_low = 0;
  int64_t q_high = 0;
  bool taint = false;
  bool valid = false;
  bool mixer_known = true;
};

struct CaptureView {
  bool armed = false;
  bool waiting = false;
  bool busy = false;
  bool done = false;
  bool start_exact = false;
  uint64_t start_cycle = 0;
  uint64_t start_ts = 0;
};

// Complex weight
struct Weight {
  int16_t i = 0;
  int16_t q = 0;
  // The memory is not cleared, so a weight never written is unknown
  bool known = false;
};

struct DiscParams {
  unsigned shift = 0;
  int16_t m00 = 0x4000, m01 = 0, m10 = 0, m11 = 0x4000;
  int32_t t0 = 0, t1 = 0;
  uint32_t margin = 0;
};

// NCO cosine and sine scale and the table error allowed at each phase, in
// LSB of the 24-bit values. The mixer rounds its sums at 2^10, and the
// integrator drops the seven fraction bits that are left.
constexpr long double kNcoScale = 8388352.0L;
constexpr long double kNcoTableError = 1.07L;
constexpr unsigned kMixerShift = 10;
constexpr unsigned kMixerFraction = 7;

// Ideal NCO values, 8388352 cos and 8388352 sin of the phase
long double nco_cos(uint32_t phase);
long double nco_sin(uint32_t phase);

// Sequencer state as the model sees it
struct SequencerView {
  unsigned state = 0;
  unsigned cause = 0;
  unsigned pc = 0;
  std::array<uint32_t, 16> regs{};
  std::array<uint32_t, 16> regs_unknown{};  // bits from results whose state or flags are open
  std::array<uint16_t, 4> frames{};
  uint64_t cursor = 0;
  unsigned cursor_phase = 0;
  uint32_t tq_late = 0;
  uint32_t aq_late = 0;
  uint32_t tq_cancel_miss = 0;
  uint32_t aq_cancel_miss = 0;
  unsigned tq_occupancy = 0;
  unsigned aq_occupancy = 0;
};

class Chip {
 public:
  explicit Chip(bool full_build = true);
  ~Chip();
  Chip(const Chip&) = delete;
  Chip& operator=(const Chip&) = delete;

  // Reports a model-side problem: a stimulus whose outcome the specification
  // leaves open, or an internal inconsistency
  void set_error_sink(ErrorSink sink);
  void set_log(std::function<void(const std::string&)> log);

  // Hardware reset, held from the given cycle; the timestamp is unknown
  // until the next alignment
  void reset(uint64_t cycle);

  // Host register write, applied in the cycle its response arrives. Writes
  // that performed_at_unit() names are left to host_write_accepted().
  void host_write(uint32_t addr, uint32_t data, uint8_t strobe, uint64_t cycle);
  // The same write in the cycle h of the later of its AW and W handshakes.
  // The global, router, readout and capture registers are in force from
  // h + 3, the timebase, ingress, NCO and sequencer registers from h + 4,
  // START and STOP act in h + 3, QUEUE_CANCEL reaches the queues in h + 4,
  // and LOAD_NOW, FROZEN_RUN, COMMIT and the link controls have cycles of
  // their own.
  void host_write_accepted(uint32_t addr, uint32_t data, uint8_t strobe, uint64_t cycle);
  bool performed_at_unit(uint32_t addr) const;
  // Cycles from h to the model step that performs the write
  uint64_t in_force_after(uint32_t addr) const;
  // Port cycle from which the last accepted FROZEN_RUN write of a feedline
  // applies
  std::optional<uint64_t> frozen_run_cycle(unsigned feedline) const;

  // Cycle 0 of the integrator's first-word slots, the cycle before the
  // timestamp first reads 1 after reset, which the testbench measures. A reset
  // forgets it.
  void set_first_word_origin(uint64_t cycle);

  // Advances the model by one port cycle with that cycle's inputs
  void step(uint64_t cycle, const PortInputs& inputs);

  // Predictions collected since the last call
  std::vector<ExpectedTrigger> take_triggers();
  std::vector<Result> take_results();
  std::vector<ExpectedError> take_errors();
  // The same results and error records, in the order made, for the record
  // path; taking these leaves the two lists above alone. Collection starts
  // with the first call.
  std::vector<RecordEntry> take_record_entries();

  // Timeline
  bool ts_known() const;
  uint64_t ts() const;                       // TS of the cycle last stepped
  uint64_t ts_at(uint64_t cycle) const;      // TS of a recent or next cycle
  uint64_t cycle_at(uint64_t ts) const;      // port cycle of a TS in the current timebase
  uint64_t last_load_cycle() const;
  std::optional<uint64_t> pending_load_cycle() const;
  unsigned epoch() const;

  // State for register checks
  SequencerView sequencer(unsigned index) const;
  std::optional<Result> last_result(unsigned channel) const;
  uint32_t result_count(unsigned channel) const;
  uint32_t refused_count(unsigned channel) const;
  uint64_t error_count() const;
  std::optional<ExpectedError> last_error() const;
  uint32_t irq_status() const;
  uint32_t irq_enable() const;
  // Cause bits whose setting depends on timing the specification leaves open
  uint32_t irq_uncertain() const;
  // Records that LAST_ERROR may hold, when several came in one cycle
  std::vector<ExpectedError> last_error_candidates() const;
  // Trigger events still queued in the model
  unsigned queued_triggers() const;
  // Whether a load showing in load_cycle would meet a window opening, a
  // result on its way to the wait units or the pushes that follow it, where
  // the outcome depends on timing the specification leaves open
  bool load_hazard(uint64_t load_cycle) const;
  uint32_t seq_done_status() const;
  uint32_t seq_halt_status() const;
  uint32_t timebase_counter(uint32_t offset) const;
  uint32_t ingress_counter(unsigned feedline, uint32_t offset) const;
  uint64_t expected_edge() const;
  bool aligned() const;

  // Feedback link: packets the transmitter must send and its software resets
  // since the last call, the link counters and the released remote results
  std::vector<LinkPacket> take_link_packets();
  std::vector<uint64_t> take_link_tx_resets();
  LinkCounters link_counters() const;
  const std::vector<RemoteRelease>& remote_releases() const;
  std::optional<RemoteRelease> kept_remote(unsigned channel) const;
  bool link_tx_active() const;
  uint32_t link_export_mask() const;

  // Capture buffer
  CaptureView capture() const;
  std::optional<CaptureEntry> capture_entry(uint64_t cycle) const;

  // Model-side knobs that the register map leaves implicit
  const std::vector<uint64_t>& program(unsigned sequencer) const;

 private:
  struct Impl;
  Impl* impl_;

  // Register writes accepted on the bus, by the first cycle in which they
  // are in force, and the START and STOP pulses by the cycle they act in
  enum class WriteKind { Register, LateFire };
  struct PendingWrite {
    uint64_t cycle = 0;
    uint32_t addr = 0;
    uint32_t data = 0;
    WriteKind kind = WriteKind::Register;
  };
  std::deque<PendingWrite> pending_writes_;
  std::deque<PendingWrite> pending_pulses_;
  void queue_write(std::deque<PendingWrite>& queue, const PendingWrite& write);
  void take_pulses(uint64_t cycle, uint32_t& starts, uint32_t& stops);
  void perform_writes(uint64_t cycle);
};

}  // namespace krk::model
