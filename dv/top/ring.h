// Host side of the result ring

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <string>
#include <utility>
#include <vector>

#include "harness.h"
#include "model/records_model.h"

namespace krk {

struct RingSetup {
  uint64_t base = 0x0000001234560000ull;
  uint32_t size = 256;
  uint32_t coalesce_count = 8;
  uint32_t coalesce_timer = 300;
};

// Reads the ring as a host driver would: it polls by the phase bit while
// records remain, returns them with TAIL, arms the notification and sleeps
// until irq_o. It checks that it never misses a record, that the DMA never
// overwrites an unread one and that it never sleeps past the notification
// rule with records pending.
class RingReader {
 public:
  explicit RingReader(Harness& tb);
  ~RingReader();
  RingReader(const RingReader&) = delete;
  RingReader& operator=(const RingReader&) = delete;

  // Disables the DMA and reads what it still writes, then clears the ring
  // memory, sets the ring up and enables it
  void setup(const RingSetup& setup);
  // Sets a ring up that the testbench reads on its own, from memory alone:
  // no TAIL write, no notification and no register access until close()
  void watch(const RingSetup& setup);
  // Lets the traffic settle, disables the DMA, reads the rest and matches
  // the ring against the model and the drop counters
  void close(const std::string& what);
  // A hardware reset of the chip: the DMA stops and forgets the ring
  void note_reset();
  // Writes CTRL, or notes a CTRL write made elsewhere
  void control(bool enable, bool soft_reset);
  void note_control(bool enable, bool soft_reset);
  // Waits until STATUS busy reads 0
  void wait_not_busy(uint64_t max_cycles);
  // Starts the host's view over at index 0 on the first lap of the same
  // ring, as a software reset does
  void restart();
  void set_coalescing(uint32_t count, uint32_t timer);
  const RingSetup& ring() const { return setup_; }

  // Runs the host loop for a number of cycles; it may stop asleep
  void run(uint64_t cycles);
  // Runs the host loop until the memory is quiet and every record is read
  void drain(uint64_t quiet_cycles, uint64_t max_cycles);
  // Reads every record that shows and returns TAIL, without sleeping
  unsigned poll(bool return_tail = true);
  // Returns TAIL up to records past the last return, never past the
  // records read, and gives the number returned
  uint64_t return_tail(uint64_t records);
  // Queues the same TAIL write without waiting for its response and gives
  // the index of the AXI4-Lite operation, or nothing when no record is read
  std::optional<size_t> issue_tail(uint64_t records);
  // Records returned with the last TAIL write
  uint64_t returned() const { return tail_; }
  // Stops reading: a stopped host neither polls nor wakes
  void set_reading(bool on) {
    reading_ = on;
    if (!on) asleep_ = false;
  }
  // Arms the notification without polling first and sleeps until irq_o or
  // for at most max_cycles; returns whether it woke
  bool arm_and_sleep(uint64_t max_cycles);

  // Called with every record read, in ring order
  void on_record(std::function<void(const std::array<uint32_t, 4>&)> hook) { record_hook_ = std::move(hook); }

  // A remote result that the link receiver releases, with its cycle
  void expect_remote(const model::Result& result);

  // Entries made from cycle first to cycle last may be dropped
  void excuse(uint64_t first, uint64_t last) { excused_.emplace_back(first, last); }
  bool excused(uint64_t cycle) const;

  // Matches the ring so far against the model and checks the drop counters
  model::RecordModel::Counts check(const std::string& what, const model::RecordModel::Rules& rules);
  // Every missing record is counted: the overflow records against DROP_COUNT
  // and RECORD_DROP_COUNT, and the records missing against those counts and
  // ERROR_DROP_COUNT
  void check_losses_counted(const model::RecordModel::Counts& counts, uint32_t ring_drops, uint32_t path_drops,
                            uint32_t collector_drops);
  // HEAD, TAIL, PENDING and STATUS at a quiet point
  void check_registers(const std::string& what, bool error_expected = false);

  uint64_t read_count() const { return read_; }
  // Record type of each record read since the last setup
  const std::vector<unsigned>& types() const { return types_; }
  uint64_t visible_count() const { return visible_; }
  uint64_t wakes() const { return wakes_; }
  uint64_t overflow_records() const { return overflow_records_; }
  uint64_t overflow_total() const { return overflow_total_; }
  uint64_t overflow_path_total() const { return overflow_path_total_; }
  uint64_t answered() const;

 private:
  void on_cycle(uint64_t cycle);
  void clear_view();
  void arm();
  void on_visible(uint64_t addr, const Beat& beat, uint64_t cycle);
  uint64_t slot_addr(uint64_t index) const { return setup_.base + 16 * (index % setup_.size); }
  unsigned phase_of(uint64_t index) const { return ((index / setup_.size) + 1) & 1; }
  void sleep_until(uint64_t end);

  Harness& tb_;
  std::shared_ptr<bool> alive_;
  model::RecordModel records_;
  RingSetup setup_;
  bool configured_ = false;
  bool watching_ = false;
  bool reset_seen_ = false;
  bool reading_ = true;
  bool enabled_ = false;
  bool soft_reset_ = false;
  uint64_t closed_since_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> excused_;

  // Host view since the last setup
  uint64_t read_ = 0;
  uint64_t tail_ = 0;  // records returned with the last TAIL write
  uint64_t visible_ = 0;
  uint64_t okay_base_ = 0;
  uint64_t error_base_ = 0;
  bool stopped_ = false;  // an error response was seen
  uint64_t answered_at_stop_ = 0;
  std::deque<uint64_t> visible_cycles_;  // of records not yet read
  std::vector<unsigned> types_;
  uint64_t overflow_records_ = 0;
  uint64_t overflow_total_ = 0;
  uint64_t overflow_path_total_ = 0;
  std::function<void(const std::array<uint32_t, 4>&)> record_hook_;

  // Notification
  bool armed_ = false;
  bool asleep_ = false;
  bool last_irq_ = false;
  uint64_t arm_cycle_ = 0;  // response of the NOTIFY_ARM write
  uint64_t arm_issue_cycle_ = 0;
  uint64_t pending_since_ = 0;
  bool pending_ = false;
  uint64_t count_since_ = 0;
  bool count_reached_ = false;
  struct Recent {
    uint64_t pending = 0;
    uint64_t since = 0;
  };
  std::deque<Recent> recent_;
  uint64_t wakes_ = 0;
  uint64_t sleep_reports_ = 0;
};

}  // namespace krk
