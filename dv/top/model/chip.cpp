// Transaction-level reference model of the chip

#include "chip.h"

namespace krk::model {

struct Chip::Impl {
  bool full = true;
  ErrorSink error;
  std::function<void(const std::string&)> log;
  std::array<std::vector<uint64_t>, kSequencers> programs;
};

Chip::Chip(bool full_build) : impl_(new Impl) { impl_->full = full_build; }
Chip::~Chip() { delete impl_; }
void Chip::set_error_sink(ErrorSink sink) { impl_->error = std::move(sink); }
void Chip::set_log(std::function<void(const std::string&)> log) { impl_->log = std::move(log); }
void Chip::reset(uint64_t) {}
void Chip::host_write(uint32_t, uint32_t, uint8_t, uint64_t) {}
void Chip::step(uint64_t, const PortInputs&) {}
std::vector<ExpectedTrigger> Chip::take_triggers() { return {}; }
std::vector<Result> Chip::take_results() { return {}; }
std::vector<ExpectedError> Chip::take_errors() { return {}; }
bool Chip::ts_known() const { return false; }
uint64_t Chip::ts() const { return 0; }
uint64_t Chip::ts_at(uint64_t) const { return 0; }
uint64_t Chip::cycle_at(uint64_t) const { return 0; }
uint64_t Chip::last_load_cycle() const { return 0; }
unsigned Chip::epoch() const { return 0; }
SequencerView Chip::sequencer(unsigned) const { return {}; }
std::optional<Result> Chip::last_result(unsigned) const { return std::nullopt; }
uint32_t Chip::result_count(unsigned) const { return 0; }
uint32_t Chip::refused_count(unsigned) const { return 0; }
uint64_t Chip::error_count() const { return 0; }
std::optional<ExpectedError> Chip::last_error() const { return std::nullopt; }
uint32_t Chip::irq_status() const { return 0; }
uint32_t Chip::seq_done_status() const { return 0; }
uint32_t Chip::seq_halt_status() const { return 0; }
uint32_t Chip::timebase_counter(uint32_t) const { return 0; }
uint32_t Chip::ingress_counter(unsigned, uint32_t) const { return 0; }
uint64_t Chip::expected_edge() const { return 0; }
bool Chip::aligned() const { return false; }
const std::vector<uint64_t>& Chip::program(unsigned s) const { return impl_->programs[s]; }
Discriminated discriminate(int64_t, int64_t, const DiscParams&) { return {}; }
int32_t nco_cos(uint32_t) { return 0; }
int32_t nco_sin(uint32_t) { return 0; }
std::string ExpectedTrigger::str() const { return ""; }
std::string Result::str() const { return ""; }
std::string ExpectedError::str() const { return ""; }

}  // namespace krk::model
