// Overlapping and back-to-back windows on one channel

#include "common.h"

namespace krk::tests {
namespace {

// Every LAST_RESULT seen while polling, matched against the model's results
class ResultWatch {
 public:
  ResultWatch(Harness& tb, unsigned channel) : tb_(tb), channel_(channel) { tb.model.take_results(); }

  void poll() {
    for (const model::Result& result : tb_.model.take_results()) {
      if (result.channel == channel_) expected_.push_back(result);
    }
    ResultRecord record = tb_.read_last_result(channel_);
    if (record.type == RECORD_NONE) return;
    if (have_last_ && last_.serial == record.serial && last_.open_time == record.open_time) return;
    last_ = record;
    have_last_ = true;
    seen_.push_back(record);
  }

  void run(uint64_t cycles) {
    uint64_t end = tb_.cycle() + cycles;
    while (tb_.cycle() < end) poll();
  }

  // Each result seen matches one the model made, in model order
  void check(const std::string& what, size_t minimum) {
    poll();
    size_t next = 0;
    for (const ResultRecord& record : seen_) {
      size_t found = next;
      while (found < expected_.size() && (expected_[found].serial != record.serial ||
                                          ((record.open_time - expected_[found].open_time) & 0xffffffffffull) >
                                              expected_[found].open_time_slack)) {
        ++found;
      }
      if (found == expected_.size()) {
        tb_.fail("%s: result %s is not one the model expects next", what.c_str(), record.str().c_str());
        continue;
      }
      std::string why;
      if (!tb_.scoreboard.compare(record, expected_[found], &why)) {
        tb_.fail("%s: result %s, expected %s (%s)", what.c_str(), record.str().c_str(), expected_[found].str().c_str(),
                 why.c_str());
      }
      next = found + 1;
    }
    tb_.check(seen_.size() >= minimum, "%s: saw %zu distinct results, expected at least %zu", what.c_str(),
              seen_.size(), minimum);
    tb_.progress("%s: %zu results seen and matched, %zu made by the model", what.c_str(), seen_.size(),
                 expected_.size());
    seen_.clear();
    expected_.clear();
  }

 private:
  Harness& tb_;
  unsigned channel_;
  std::vector<ResultRecord> seen_;
  ResultRecord last_;
  bool have_last_ = false;
  std::vector<model::Result> expected_;
};

uint64_t run_program(Harness& tb, ResultWatch& watch, const as::Program& program, uint64_t cycles) {
  tb.load_program(0, program.words());
  uint64_t start_ts = start(tb, 1);
  watch.run(cycles);
  return start_ts;
}

}  // namespace

KRK_TEST(overlap, true) {
  tb.set_watchdog(120000);
  setup_readout(tb, 0, 300.0, 256);
  QubitConfig qubit = tb.qubits.config(0);
  qubit.readout_length = 2400;
  tb.qubits.configure(0, qubit);
  align(tb);
  tb.qubits.set_state(0, 1);
  ResultWatch watch(tb, 0);

  // Windows of 96 cycles every 48 cycles: always two open
  tb.progress("continuous two-deep overlapping windows");
  uint32_t refused = tb.read(krk_readout_reg(0, KRK_RO_REFUSED_COUNT));
  as::Program deep;
  deep << as::advance(100) << as::play(kWaveReadout, 0x4000);
  for (unsigned k = 0; k < 14; ++k) deep << as::acquire(k, 96, 0, kWindowOffset + 48 * k);
  deep << as::halt();
  run_program(tb, watch, deep, 1200);
  tb.expect_read(krk_readout_reg(0, KRK_RO_REFUSED_COUNT), refused, 0xffffffff, "two-deep: REFUSED_COUNT");
  check_result_count(tb, 0);
  watch.check("two-deep windows", 10);

  // Back-to-back windows of 48 to 51 cycles over random weights
  tb.progress("back-to-back windows of 48 to 51 cycles");
  std::vector<std::complex<int>> weights;
  for (unsigned n = 0; n < 52; ++n) {
    weights.emplace_back(static_cast<int>(tb.rng()() % 32768) - 16384, static_cast<int>(tb.rng()() % 32768) - 16384);
  }
  tb.write_weights(0, 0, weights);
  as::Program back;
  back << as::advance(100) << as::play(kWaveReadout, 0x4000);
  unsigned offset = kWindowOffset;
  for (unsigned k = 0; k < 16; ++k) {
    unsigned length = 48 + k % 4;
    back << as::acquire(k, length, 0, offset);
    offset += length;
  }
  back << as::halt();
  run_program(tb, watch, back, 1400);
  check_result_count(tb, 0);
  watch.check("back-to-back windows", 12);

  // A third window while two are open is refused, and its result keeps its
  // place in the order
  tb.progress("refused acquire");
  std::vector<std::complex<int>> flat(256, std::complex<int>(8192, 0));
  tb.write_weights(0, 0, flat);
  as::Program third;
  third << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(1, 200, 0, kWindowOffset)
        << as::acquire(2, 200, 0, kWindowOffset + 50) << as::acquire(3, 100, 0, kWindowOffset + 100)
        << as::acquire(4, 100, 0, kWindowOffset + 400) << as::halt();
  uint64_t start_ts = run_program(tb, watch, third, 900);
  tb.expect_read(krk_readout_reg(0, KRK_RO_REFUSED_COUNT), refused + 1, 0xffffffff, "refused: REFUSED_COUNT");
  check_result_count(tb, 0);
  watch.check("refused acquire", 3);
  ErrorRecord record = tb.read_last_error();
  uint64_t deadline = (start_ts + 100 + kWindowOffset + 100) & 0xffffffff;
  tb.check(record.source == SOURCE_INTEGRATOR && record.cause == CAUSE_REFUSED &&
               record.detail == ((uint64_t{3} << 32) | deadline),
           "refused: LAST_ERROR %s, expected channel 0's integrator with cause 0x60 serial 3 deadline %llu",
           record.str().c_str(), static_cast<unsigned long long>(deadline));
  check_last_result(tb, 0, "overlap");
  check_errors(tb, "overlap");
}

}  // namespace krk::tests
