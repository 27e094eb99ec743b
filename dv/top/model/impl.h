// Reference model internals

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <list>
#include <memory>
#include <optional>
#include <string>
#include <vector>

#include "chip.h"
#include "krk_regs.h"
#include "link.h"

namespace krk::model {

// Instructions in memory order issue one per cycle and a taken JUMP, BRANCH
// or DBNZ adds two. Where the model knows a delay only to a range it carries
// an earliest and a latest issue cycle and reports any event whose on-time or
// late verdict differs across them. The first instruction executes three
// cycles after the start pulse.
constexpr unsigned kStartToExecute = 3;

// Events that PLAY or ACQUIRE can leave in front of a full queue
constexpr unsigned kPushBufferDepth = 2;

// Cycles after its placement for which a take is kept, for instructions
// that issue behind the cycle the model is in
constexpr uint64_t kTakeHistory = 64;

// Cycles after the issue of a program CANCEL in which it may still take the
// cancel port, since its wait for the push buffers is not modelled
constexpr unsigned kCancelSpread = 8;

// Loads a result may see before it qualifies for nothing
constexpr unsigned kLoadLimit = 4;

// Cycles around the integrator's own take and leave cycles that the model,
// working at port timing, cannot place exactly
constexpr unsigned kTakeSlack = 3;

// Cycles around a window opening, and after a result, in which a load
// makes the outcome depend on open timing
constexpr uint64_t kHazardBeforeOpen = 40;
constexpr uint64_t kHazardAfterOpen = 24;
constexpr uint64_t kHazardAfterResult = 80;

enum SeqState : unsigned {
  SEQ_IDLE = 0,
  SEQ_RUNNING = 1,
  SEQ_WAITING = 2,
  SEQ_BARRIER = 3,
  SEQ_DONE = 4,
  SEQ_HALTED = 5,
  SEQ_RESET = 6,
};

inline uint32_t saturating_increment(uint32_t counter, uint32_t amount = 1) {
  uint64_t sum = uint64_t{counter} + amount;
  return sum > 0xffffffffu ? 0xffffffffu : static_cast<uint32_t>(sum);
}

inline bool reached(uint32_t now, uint32_t deadline) { return static_cast<int32_t>(now - deadline) >= 0; }
inline int32_t serial_difference(uint32_t a, uint32_t b) { return static_cast<int32_t>(a - b); }

// Error collector and interrupt causes
struct Collector {
  uint64_t count = 0;
  std::optional<ExpectedError> last;
  std::vector<ExpectedError> last_cycle_records;  // candidates for LAST_ERROR
  bool last_ambiguous = false;
  std::deque<ExpectedError> staged;  // one per source, moved oldest first
  std::vector<ExpectedError> burst;
  bool drop_possible = false;
  uint32_t irq_uncertain = 0;
  std::vector<ExpectedError> taken;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t done_status = 0;
  uint32_t halt_status = 0;
};

// Timebase and sync
struct Timebase {
  bool known = false;
  uint64_t base_cycle = 0;
  uint64_t base_value = 0;
  struct Segment {
    uint64_t cycle;
    uint64_t value;
    bool host = false;  // a LOAD_NOW
  };
  std::deque<Segment> history;
  std::deque<Segment> pending;  // loads that show in later cycles, earliest first
  uint64_t last_load_cycle = 0;
  bool loaded_this_cycle = false;
  unsigned epoch = 0;
  uint64_t load_total = 0;  // loads applied since reset

  uint64_t load_value = 0;
  bool sync_arm = false;
  bool realign = false;
  unsigned sync_width = 4;
  uint32_t sync_period = 0;
  bool aligned = false;
  bool alarm = false;
  uint64_t expected = 0;
  uint32_t missing_margin = 0;
  uint32_t glitch_count = 0;
  uint32_t alarm_count = 0;
  uint32_t missing_count = 0;
  uint32_t sync_count = 0;
  unsigned high_run = 0;
  uint64_t edge_cycle = 0;

  uint64_t at(uint64_t cycle) const;
  unsigned loads_between(uint64_t after, uint64_t last) const;
  void schedule(const Segment& load);
};

// Sample ingress of one feedline
struct Ingress {
  int64_t dc = 0;
  bool run = false;
  unsigned shift = 10;
  uint32_t frozen_run = 0;
  // FROZEN_RUN writes accepted on the bus, by the port cycle they apply from
  struct RunWrite {
    uint64_t cycle = 0;
    uint32_t value = 0;
  };
  std::deque<RunWrite> run_writes;
  std::optional<uint64_t> last_run_write;
  std::array<int16_t, 6> last_code{};
  std::array<uint32_t, 6> run_length{};
  std::array<bool, 6> frozen{};
  unsigned report_pending = 0;            // lanes whose frozen-lane record waits
  unsigned report_next = 0;              // first lane in the round-robin order
  std::array<int16_t, 6> report_code{};  // newest code of each waiting lane
  uint32_t overrange_count = 0;
  uint32_t fullscale_count = 0;
  uint32_t frozen_count = 0;
  uint32_t invalid_count = 0;
};

// Table values that the specification allows at one phase: the ideal
// cosine and sine and the integers within the table error of each
struct TableValue {
  long double cos = 0;
  long double sin = 0;
  int64_t cos_low = 0;
  int64_t cos_high = 0;
  int64_t sin_low = 0;
  int64_t sin_high = 0;
};
TableValue table_value(uint32_t phase);

// Mixer output of one cycle: the sums SI and SQ of the ideal cosine and sine,
// and the values of the 29-bit i and q that the allowed table values give
struct MixerOutput {
  long double si = 0;
  long double sq = 0;
  int64_t i_low = 0;
  int64_t i_high = 0;
  int64_t q_low = 0;
  int64_t q_high = 0;
};
MixerOutput mix(const std::array<int64_t, kLanes>& y, uint32_t phase, uint32_t step);

// Mixer output of one channel for one port cycle with the lanes that made
// it. An invalid cycle mixes zeros.
struct ComplexSample {
  bool valid = false;
  bool taint = false;
  MixerOutput mixed;
  std::array<int16_t, kLanes> y{};
  uint32_t phase = 0;  // lane 0
  uint32_t step = 0;
  bool phase_known = true;
};

// One lane of one window sample, weighted, for the table error of its phase
struct LaneTerm {
  uint32_t phase = 0;
  int64_t by_wi = 0;
  int64_t by_wq = 0;
};

// A mixer output with the timestamp and epoch of its port cycle
struct TimedSample {
  uint64_t ts = 0;
  unsigned epoch = 0;
  ComplexSample value;
};

// Cycles from the converter port to the integrator's input
constexpr unsigned kSampleDelay = 6;

struct Nco {
  uint32_t frequency = 0;
  uint32_t phase = 0;
  unsigned feedline = 0;
  uint32_t frequency_latched = 0;
  uint32_t phase_latched = 0;
  unsigned feedline_latched = 0;
  bool known = false;
};

struct AcquireEvent {
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned length = 0;
  unsigned base = 0;
  unsigned id = 0;
  uint32_t deadline = 0;
  bool late = false;
  bool late_uncertain = false;
  uint64_t taken_cycle = 0;
  uint64_t taken_last = 0;     // latest take cycle, for a take the model knows to a range
  bool take_loose = false;     // taken from the port once the order store had room
  uint64_t loads_before = 0;   // load_total before the take cycle
  bool loads_uncertain = false;
};

struct Window {
  AcquireEvent acquire;
  bool refused = false;
  int context = -1;
  unsigned epoch = 0;
  bool opened = false;
  bool due = false;  // deadline reached on a sample it may open on
  uint64_t open_cycle = 0;
  uint64_t open_ts = 0;
  bool open_uncertain = false;
  std::optional<uint64_t> open_spread;  // later opening samples a take range allows
  unsigned integrated = 0;
  bool done = false;
  uint64_t last_cycle = 0;
  // Accumulator ranges. The box sums the range of every product that the
  // allowed i and q of its sample give. The other bound takes the products
  // of i and q known exactly as they are, and for the rest the ideal mixer
  // with the errors of the table, by phase, of the mixer rounding and of the
  // dropped fractions, the last two in units of 2^-17.
  int64_t box_low_i = 0;
  int64_t box_high_i = 0;
  int64_t box_low_q = 0;
  int64_t box_high_q = 0;
  int64_t exact_i = 0;
  int64_t exact_q = 0;
  long double ideal_i = 0;
  long double ideal_q = 0;
  int64_t offset_low_i = 0;
  int64_t offset_high_i = 0;
  int64_t offset_low_q = 0;
  int64_t offset_high_q = 0;
  std::vector<LaneTerm> cos_terms;
  std::vector<LaneTerm> sin_terms;
  uint32_t flags = 0;
  uint32_t flags_uncertain = 0;
  bool iq_known = true;
  uint64_t ready_cycle = 0;       // integrator output, earliest
  uint64_t ready_cycle_last = 0;  // integrator output, latest
  bool retired = false;
  bool stranded = false;          // retired from its queue's port, never taken
  uint64_t retire_cycle = 0;
  bool left = false;              // result predicted, context still busy
  uint64_t leave_first = 0;
  uint64_t leave_last = 0;
  // State before the opening sample, kept so that a retirement in the
  // integrator's cycle of that sample can undo the opening
  std::shared_ptr<Window> before_open;
  // Integrator cycles from which the first weight word of a window that took
  // the place of a retired run window is held, earliest and latest
  std::optional<uint64_t> word_from;
  uint64_t word_from_last = 0;
};

// A parameter set committed for the results that enter the discriminator
// from cycle on
struct Commit {
  uint64_t cycle = 0;
  DiscParams params;
};

// A result that has left the integrator, held until every commit that can
// apply to it is known
struct Leaving {
  Window window;
  uint64_t first = 0;
  uint64_t last = 0;
};

struct Channel {
  std::array<Weight, kWeightDepth> weights{};
  DiscParams shadow;
  DiscParams active;
  std::deque<Commit> commits;
  std::deque<Leaving> leaving;
  std::deque<Window> held;  // acquire order, until the result leaves
  std::optional<std::pair<uint64_t, TimedSample>> last_sample;  // mixed in this or an earlier cycle
  // Samples of the last port cycles, which the integrator sees up to six
  // cycles after the model mixed them
  std::deque<std::pair<uint64_t, TimedSample>> recent_samples;
  // Cycle in which a run window of each context was retired with no window
  // behind it, for an acquire taken in that cycle
  std::array<std::optional<uint64_t>, 2> word_retire_cycle{};
  uint64_t last_leave = 0;
  uint64_t last_leave_late = 0;
  bool has_left = false;  // a result left since reset, so the pacing gap applies
  uint32_t refused_count = 0;
  uint32_t result_count = 0;
};

// Result on a bus slot as the wait units see it
struct BusResult {
  unsigned serial = 0;
  unsigned state = 0;
  uint32_t flags = 0;
  uint32_t flags_uncertain = 0;
  bool state_certain = true;
  unsigned epoch = 0;
  uint32_t open_cycle = 0;
  uint64_t cycle = 0;       // at the wait units, earliest
  uint64_t cycle_last = 0;  // latest
  uint64_t loads_before = 0;
  bool loads_uncertain = false;
  unsigned loads = 0;         // loads seen when a request slot tests it
  unsigned parity_loads = 0;  // loads seen when a parity unit tests it
  Result full;
};

struct RequestSlot {
  bool armed = false;
  unsigned kind = 0;
  unsigned index = 0;
  unsigned serial = 0;
  uint32_t not_before = 0;
  unsigned epoch = 0;
  uint64_t arm_first = 0;  // cycles in which the arm may issue
  uint64_t arm_last = 0;
  bool filled = false;
  BusResult result;
  uint64_t fill_cycle = 0;
  uint64_t fill_cycle_last = 0;
  bool link_gap = false;
};

struct ParityUnit {
  bool bound = false;
  unsigned owner = 0;
  bool armed = false;
  uint32_t local_mask = 0;
  uint32_t remote_mask = 0;
  uint32_t not_before = 0;
  unsigned epoch = 0;
  uint32_t arrived = 0;
  uint32_t arrived_remote = 0;
  unsigned ones = 0;
  bool erasure = false;
  uint32_t flags = 0;
  uint32_t flags_uncertain = 0;
  bool certain = true;
  uint64_t last_arrival = 0;
  uint64_t last_arrival_late = 0;
  uint64_t loads_before = 0;
  bool loads_uncertain = false;
};

struct Event {
  unsigned id = 0;
  uint32_t deadline = 0;
  unsigned phase = 0;
  uint32_t period = 0;
  // trigger payload
  unsigned wave = 0;
  unsigned amplitude = 0;
  unsigned frame_phase = 0;
  // acquire payload
  unsigned serial = 0;
  unsigned length = 0;
  unsigned base = 0;
  uint64_t order = 0;
  bool late = false;           // found late, waiting to fire
  bool unreported = false;     // pushed late, its record written when it leaves
  bool drop = false;           // pushed late with LATE_FIRE clear, dropped at the head
  uint64_t slack = 0;          // uncertainty of the deadline's port cycle
  uint64_t ready = 0;          // first port cycle of a decision at the head
  uint64_t ready_last = 0;     // the same, latest, for a push known to a range
};

// An event in the push buffer, with the issue range of its instruction
struct Buffered {
  Event event;
  uint64_t issue_first = 0;
  uint64_t issue_last = 0;
};

// An event handed to its queue, with the cycles in which the queue takes it
// and places it, each known to a range. A taken event is placed in the next
// cycle unless the queue keeps that cycle for a re-arm or a chain end.
struct Take {
  uint64_t order = 0;
  uint64_t take_first = 0;
  uint64_t take_last = 0;
  uint64_t place_first = 0;
  uint64_t place_last = 0;
};

// A cycle that the queue keeps for the placement of a re-arm, known to a
// range. A chain end keeps it as well although it places nothing.
struct Hold {
  uint64_t first = 0;
  uint64_t last = 0;
};

struct Queue {
  bool acquire = false;
  std::vector<Event> entries;   // sorted by deadline and phase, then order
  std::deque<Buffered> buffer;  // waiting for room in a full queue
  std::deque<Take> takes;       // handed to the queue, in push order, until placed
  std::deque<Hold> holds;       // kept placement cycles, in the order they became known
  uint64_t last_take = 0;       // cycle of the last take, to a range
  uint64_t last_take_late = 0;
  uint64_t take_from = 0;       // first cycle of a take after one that a re-arm refused
  uint64_t take_from_late = 0;
  uint32_t late_count = 0;
  uint32_t cancel_miss = 0;
  uint64_t last_leave = 0;
  uint64_t last_leave_late = 0;  // latest port cycle of that pop
  bool last_pop_ended = false;
  // Port cycle of the last pop that ended its chain, to a range. Its slot
  // stays held through that cycle, which the queue keeps for its placement.
  uint64_t end_slot_first = 0;
  uint64_t end_slot_last = 0;
  // Head: its order, first cycle at the head and the cycle in which it
  // leaves once found late
  uint64_t head_order = 0;
  uint64_t head_first = 0;
  uint64_t head_leave = 0;
  uint64_t port_order = 0;  // late acquire that left and waits at the port
  // Last event that reached its port, with the range of that port cycle
  bool fired = false;
  unsigned fired_id = 0;
  uint64_t fired_first = 0;
  uint64_t fired_last = 0;
};

struct Sequencer {
  unsigned index = 0;
  unsigned state = SEQ_IDLE;
  unsigned cause = 0;
  unsigned pc = 0;
  unsigned start_pc = 0;
  bool late_fire = false;
  bool soft_reset = false;    // software reset in force
  uint64_t flush_from = 0;    // first cycle of a held reset that clears the sequencer and its queues
  uint64_t idle_from = 0;     // first cycle in IDLE after a release
  bool parity_inject = false;
  std::array<uint32_t, 16> regs{};
  std::array<uint32_t, 16> unknown{};  // register bits the model cannot fix
  std::array<uint16_t, 4> frames{};
  uint64_t cursor = 0;
  unsigned cursor_phase = 0;
  uint64_t cursor_slack = 0;
  uint64_t issue_first = 0;  // earliest cycle of the next issue
  uint64_t issue_last = 0;   // latest cycle of the next issue
  std::optional<uint64_t> program_cancel;  // latest issue of a CANCEL
  Queue trigger;
  Queue acquire;
  std::array<RequestSlot, kSlots> slots{};
  std::array<uint64_t, kImemWords> imem{};
  std::array<bool, kImemWords> imem_bad{};
  std::vector<uint64_t> program;
  uint32_t imem_low = 0;
  // WAIT in progress
  unsigned wait_slot = 0;
  unsigned wait_rd = 0;
  unsigned wait_default = 0;
  uint32_t wait_deadline = 0;
  uint64_t wait_issue_first = 0;
  uint64_t wait_issue_last = 0;
  // BARRIER in progress
  uint32_t barrier_mask = 0;
  unsigned barrier_rd = 0;
  uint64_t barrier_arrival = 0;
  uint64_t barrier_arrival_last = 0;
  uint32_t barrier_timeout_ts = 0;
  // PLAY or ACQUIRE held by a full push buffer
  std::optional<Event> stalled_push;
  bool stalled_on_acquire = false;
  // CANCEL held until the push buffers of its queues are empty
  struct StalledCancel {
    unsigned id = 0;
    bool acquire = false;
    bool trigger = false;
  };
  std::optional<StalledCancel> stalled_cancel;
};

// Whether a sequencer executes a program, waiting or not
inline bool is_running(const Sequencer& s) {
  return s.state == SEQ_RUNNING || s.state == SEQ_WAITING || s.state == SEQ_BARRIER;
}

// Index of the sequencer whose register window holds addr
inline std::optional<unsigned> sequencer_window(uint32_t addr) {
  if (addr < KRK_WIN_SEQUENCER || addr >= KRK_WIN_SEQUENCER + kSequencers * KRK_SEQUENCER_STRIDE) return std::nullopt;
  return (addr - KRK_WIN_SEQUENCER) / KRK_SEQUENCER_STRIDE;
}

struct StartRequest {
  bool armed = false;
  uint32_t mask = 0;
};

// SEQ_DONE_STATUS bit and SEQ_DONE cause of a STOP, set in a later cycle
struct StopDone {
  uint64_t cycle = 0;
  unsigned sequencer = 0;
};

struct Capture;

struct Chip::Impl {
  bool full = true;
  ErrorSink error;
  std::function<void(const std::string&)> log;

  bool in_reset = false;
  uint64_t cycle = 0;
  uint64_t order = 0;

  Collector collector;
  Timebase timebase;
  std::array<Ingress, kFeedlines> ingress{};
  std::array<Nco, kChannels> nco{};
  std::array<Channel, kChannels> channels{};
  // Cycle 0 of the first-word slots, when the testbench has measured it
  std::optional<uint64_t> word_origin;
  std::array<Sequencer, kSequencers> sequencers{};
  std::array<ParityUnit, kParityUnits> parity{};
  std::array<std::optional<BusResult>, kChannels> kept{};
  std::array<std::optional<BusResult>, kParityUnits> kept_parity{};
  std::array<std::optional<BusResult>, kChannels> kept_remote{};
  std::array<std::optional<Result>, kChannels> last_result{};
  std::deque<BusResult> bus_local[kChannels];
  std::deque<BusResult> bus_parity[kParityUnits];
  StartRequest start;
  uint64_t start_time = 0;
  std::deque<StopDone> stop_done;
  Link link;

  std::vector<ExpectedTrigger> triggers;
  std::vector<Result> results;
  std::vector<RecordEntry> record_entries;
  bool collect_records = false;
  std::shared_ptr<Capture> capture;

  // helpers
  void fail(const std::string& message) const;
  void note(const std::string& message) const;
  uint64_t now_ts() const { return timebase.at(cycle); }
  uint32_t now32() const { return static_cast<uint32_t>(now_ts()); }
  uint64_t cycle_of(uint64_t ts) const;
  void raise_error(unsigned source, unsigned cause, uint64_t detail, uint64_t detail_mask = ~uint64_t{0});
  void raise_irq(unsigned bit) { collector.irq_status |= 1u << bit; }
  void move_error();
  void copy_records(size_t results_before, size_t errors_before);

  // reset and host
  void hard_reset();
  void host_write(uint32_t addr, uint32_t data, uint64_t cycle);
  void reset_sequencer(Sequencer& s);
  void sequencer_control(Sequencer& s, bool soft_reset);
  void step_soft_resets();
  void start_and_stop(uint32_t starts, uint32_t stops);

  // timebase and readout
  void step_timebase(bool sync);
  void apply_load(uint64_t value);
  void apply_run_writes();
  void step_readout(const PortInputs& inputs);
  void take_acquire(unsigned channel, const AcquireEvent& acquire);
  void integrate(Channel& c, Window& window, uint64_t sample_cycle, const TimedSample& sample);
  bool acquire_store_full(unsigned channel) const;
  bool waits_to_open(const Channel& c, const Window& window, uint64_t sample_cycle) const;
  bool waits_for_previous(const Channel& c, const Window& window, uint64_t sample_cycle) const;
  void emit_results(unsigned channel);
  void finish_result(unsigned channel, Window& window, uint64_t leave_first, uint64_t leave_last);
  int choose_context(const Channel& c, const AcquireEvent& acquire, bool count_leaving, bool late_ended) const;
  void retire_held(unsigned channel);
  void advance_window(Channel& c, Window& window, uint64_t sample_cycle, const TimedSample& sample);
  void need_first_word(Window& window, uint64_t retire_cycle);
  void count_loads(BusResult& result) const;

  // capture buffer
  void reset_capture();
  void capture_write(uint32_t offset, uint32_t data);
  void capture_sample(const PortInputs& inputs);
  size_t capture_trigger_held() const;
  void capture_acquires(size_t held_before);

  // control
  void step_control();
  void step_queues(Sequencer& s);
  void step_router();
  void deliver(unsigned kind, unsigned index, const BusResult& result);
  void join_parity(ParityUnit& unit, unsigned kind, unsigned index, const BusResult& result);
  bool qualifies(const RequestSlot& slot, const BusResult& result) const;
  void arm_slot(Sequencer& s, unsigned slot, unsigned kind, unsigned index, unsigned serial, uint32_t not_before);
  void step_sequencer(Sequencer& s);
  void execute(Sequencer& s);
  void halt(Sequencer& s, unsigned cause, unsigned opcode);
  uint64_t push_event(Sequencer& s, Event event, bool acquire, uint64_t issue_first, uint64_t issue_last);
  bool offer_event(Sequencer& s, const Event& event, bool acquire, uint64_t issue_first, uint64_t issue_last);
  bool drain_push_buffer(Sequencer& s, Queue& queue);
  void hand_over(Sequencer& s, Queue& queue, const Event& event, uint64_t take_first, uint64_t take_last);
  unsigned buffered(const Queue& queue, uint64_t at, bool latest) const;
  uint64_t room_from(const Queue& queue, uint64_t from, bool latest) const;
  void insert(Queue& queue, const Event& event);
  bool rearm(Sequencer& s, Queue& queue, const Event& event, uint64_t ready, uint64_t ready_last, uint32_t from_first,
             uint32_t from_last);
  void delay_pushes(Queue& queue, uint64_t placed_first, uint64_t placed_last);
  uint64_t push_port_last(const Queue& queue, const Event& head) const;
  void expect_trigger(const Sequencer& s, const Event& event, bool late, uint64_t first, uint64_t last);
  std::vector<Event>::iterator head_of(Queue& queue);
  std::vector<Event>::iterator port_waiting(Queue& queue);
  void leave_queue(Sequencer& s, Queue& queue, std::vector<Event>::iterator position, uint64_t port_last);
  void leave_late(Sequencer& s, Queue& queue, std::vector<Event>::iterator position);
  void fire_behind(Sequencer& s, std::vector<Event>::iterator head);
  void leave_acquire(Sequencer& s, std::vector<Event>::iterator position, bool late);
  void take_behind(Sequencer& s, std::vector<Event>::iterator head);
  void take_head(Sequencer& s, std::vector<Event>::iterator position, uint64_t taken_last, bool loose);
  void report_late(Sequencer& s, Queue& queue, const Event& event, unsigned cause, uint32_t deadline);
  void cancel(Sequencer& s, unsigned id, bool acquire, bool trigger, bool from_host);
  void note_fired(Queue& queue, unsigned id, uint64_t first, uint64_t last);
  void start_sequencer(Sequencer& s);
  void step_barriers();
  void leave_barrier(Sequencer& s, bool broken, uint64_t cursor, unsigned cursor_phase, uint64_t first,
                     uint64_t last);
  void check_wait(Sequencer& s);
  void release_wait(Sequencer& s, uint64_t first, uint64_t last, uint32_t value, uint32_t unknown);
  // feedback link
  void step_link_tx();
  void link_tx_soft_reset();
  void step_link_rx(const PortInputs& inputs);
  void link_error(unsigned cause, uint64_t detail, uint64_t mask);
  void link_framing_error(unsigned words);
  void link_packet_end();
  void route_remote(RemoteRelease& release);
  void release_remote(const RemoteRelease& release);
  void link_host_write(uint32_t offset, uint32_t data);
  void apply_link_controls(uint32_t offset, uint64_t until);
  void link_reset();
  void link_load();

  uint32_t reg(const Sequencer& s, unsigned r) const { return r == 0 ? 0 : s.regs[r]; }
  void set_reg(Sequencer& s, unsigned r, uint32_t value, uint32_t unknown = 0) {
    if (r == 0) return;
    s.regs[r] = value;
    s.unknown[r] = unknown;
  }
  uint32_t unknown_bits(const Sequencer& s, unsigned r) const { return r == 0 ? 0 : s.unknown[r]; }
};

}  // namespace krk::model
