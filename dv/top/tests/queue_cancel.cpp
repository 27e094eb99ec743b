// Host QUEUE_CANCEL around the fire of its identifier

#include <iterator>

#include "common.h"

namespace krk::tests {
namespace {

constexpr unsigned kSequencer = 0;
constexpr unsigned kLead = 100;
constexpr unsigned kSpacing = 300;
constexpr unsigned kOffset = 200;
constexpr unsigned kPeriod = 40;
constexpr uint64_t kReachesQueue = 4;

// One PLAY per case. The cancel reaches the queue in cycle q, and the event
// is due at the port in q + shift.
struct Case {
  const char* name;
  unsigned id;
  bool periodic;
  int shift;
  unsigned fires;
  bool found;
};

const Case kCases[] = {
    {"one-shot on the port in q", 1, false, 0, 1, true},
    {"one-shot on the port in q - 1", 2, false, -1, 1, false},
    {"periodic on the port in q", 3, true, 0, 1, true},
    {"periodic due in q + 1", 4, true, 1, 0, true},
    {"one-shot due in q + 1", 5, false, 1, 0, true},
    {"periodic on the port in q - 1", 6, true, -1, 1, true},
};

unsigned wave_of(unsigned id) { return 0x100 + id; }

}  // namespace

KRK_TEST(queue_cancel, false) {
  tb.set_watchdog(20000);
  tb.axil.set_stall(0.0);
  align(tb);

  // Measure the cycles from issue to the handshake of a write
  uint64_t latency = write_latency(tb, KRK_WIN_GLOBAL + KRK_SCRATCH, 0x5a5a0001);

  // Push every case at the start, one spacing apart
  as::Program p;
  p << as::li(2, kPeriod) << as::advance(kLead);
  for (const Case& c : kCases) {
    as::Play play;
    play.wave = wave_of(c.id);
    play.amplitude = 0x2000;
    play.id = c.id;
    play.period_reg = c.periodic ? 2 : 0;
    play.offset = kOffset;
    p << as::play(play) << as::advance(kSpacing);
  }
  p << as::halt();
  tb.load_program(kSequencer, p.words());
  uint64_t start_ts = start(tb, 1u << kSequencer);

  // Cancel each identifier from the host so that it meets its fire, and
  // read the miss count once the case is over
  unsigned case_index = 0;
  unsigned misses = 0;
  std::vector<uint64_t> due(std::size(kCases));
  for (const Case& c : kCases) {
    due[case_index] = tb.cycle_of_ts(start_ts + kLead + kSpacing * case_index + kOffset);
    uint64_t q = due[case_index] - c.shift;
    write_accepted_in(tb, krk_seq_reg(kSequencer, KRK_SQ_QUEUE_CANCEL), c.id | KRK_SQ_QUEUE_CANCEL_TRIGGER,
                      q - kReachesQueue, latency, "QUEUE_CANCEL of id " + std::to_string(c.id));
    tb.tick(10);
    misses += c.found ? 0 : 1;
    uint32_t miss_count = tb.read(krk_seq_reg(kSequencer, KRK_SQ_TQ_CANCEL_MISS));
    tb.check(miss_count == misses, "%s: TQ_CANCEL_MISS %u after the cancel of id %u, expected %u", c.name, miss_count,
             c.id, misses);
    misses = miss_count;
    tb.progress("%s: id %u due in cycle %llu, cancel accepted in %llu and at the queue in %llu, %u misses", c.name,
                c.id, static_cast<unsigned long long>(due[case_index]),
                static_cast<unsigned long long>(tb.last_write_accept()), static_cast<unsigned long long>(q),
                miss_count);
    ++case_index;
  }
  wait_stopped(tb, 1u << kSequencer, 4000);
  tb.tick(3 * kPeriod);
  settle(tb);

  // Count the fires of each identifier at the port
  case_index = 0;
  for (const Case& c : kCases) {
    unsigned fires = 0;
    bool on_time = true;
    for (const Trigger& trigger : tb.wavegen.on_port(kSequencer)) {
      if (trigger.wave != wave_of(c.id)) continue;
      on_time = on_time && trigger.cycle == due[case_index] && !trigger.late;
      ++fires;
    }
    tb.check(fires == c.fires && (fires == 0 || on_time), "%s: id %u fired %u times%s, expected %u", c.name, c.id,
             fires, on_time ? "" : " off its cycle", c.fires);
    tb.progress("%s: id %u fired %u times", c.name, c.id, fires);
    ++case_index;
  }
  tb.check(tb.model.sequencer(kSequencer).tq_occupancy == 0, "the model still holds %u triggers",
           tb.model.sequencer(kSequencer).tq_occupancy);
  tb.expect_read(krk_seq_reg(kSequencer, KRK_SQ_TQ_STATUS), 0, 0x1f, "TQ_STATUS occupancy");
  check_sequencer(tb, kSequencer, "queue_cancel");
  check_errors(tb, "queue_cancel");
  check_irq(tb);
}

// The same cases on the acquire queue, where an acquire reaches its port
// when the integrator takes it, ACQ_LEAD cycles before its window opens
KRK_TEST(queue_cancel_acquire, true) {
  constexpr unsigned kAcquirePeriod = 200;
  tb.set_watchdog(40000);
  tb.axil.set_stall(0.0);
  setup_readout(tb, kSequencer);
  align(tb);

  uint64_t latency = write_latency(tb, KRK_WIN_GLOBAL + KRK_SCRATCH, 0x5a5a0003);

  as::Program p;
  p << as::li(2, kAcquirePeriod) << as::advance(kLead);
  unsigned serial = 1;
  for (const Case& c : kCases) {
    as::Acquire window;
    window.serial = serial++;
    window.length = kWindowLength;
    window.id = c.id;
    window.period_reg = c.periodic ? 2 : 0;
    window.offset = kOffset;
    p << as::acquire(window) << as::advance(kSpacing);
  }
  p << as::halt();
  tb.load_program(kSequencer, p.words());
  uint64_t start_ts = start(tb, 1u << kSequencer);

  unsigned case_index = 0;
  unsigned misses = 0;
  unsigned opened = 0;
  for (const Case& c : kCases) {
    uint64_t taken = tb.cycle_of_ts(start_ts + kLead + kSpacing * case_index + kOffset) - model::kAcqLead;
    uint64_t q = taken - c.shift;
    write_accepted_in(tb, krk_seq_reg(kSequencer, KRK_SQ_QUEUE_CANCEL), c.id | KRK_SQ_QUEUE_CANCEL_ACQUIRE,
                      q - kReachesQueue, latency, "QUEUE_CANCEL of id " + std::to_string(c.id));
    tb.tick(10);
    misses += c.found ? 0 : 1;
    opened += c.fires;
    uint32_t miss_count = tb.read(krk_seq_reg(kSequencer, KRK_SQ_AQ_CANCEL_MISS));
    tb.check(miss_count == misses, "%s: AQ_CANCEL_MISS %u after the cancel of id %u, expected %u", c.name, miss_count,
             c.id, misses);
    misses = miss_count;
    tb.progress("%s: acquire id %u taken in cycle %llu, cancel accepted in %llu and at the queue in %llu, %u misses",
                c.name, c.id, static_cast<unsigned long long>(taken),
                static_cast<unsigned long long>(tb.last_write_accept()), static_cast<unsigned long long>(q),
                miss_count);
    ++case_index;
  }
  wait_stopped(tb, 1u << kSequencer, 4000);
  tb.tick(kAcquirePeriod + kWindowLength + 100);
  settle(tb);

  // Expect one result per acquire that reached its port, and none after a cancel
  uint32_t results = tb.read(krk_readout_reg(kSequencer, KRK_RO_RESULT_COUNT));
  tb.check(results == opened, "RESULT_COUNT %u, expected %u windows", results, opened);
  tb.progress("%u windows opened, %u expected", results, opened);
  tb.expect_read(krk_seq_reg(kSequencer, KRK_SQ_AQ_STATUS), 0, 0x1f, "AQ_STATUS occupancy");
  check_result_count(tb, kSequencer);
  check_sequencer(tb, kSequencer, "queue_cancel_acquire");
  check_errors(tb, "queue_cancel_acquire");
  check_irq(tb);
}

}  // namespace krk::tests
