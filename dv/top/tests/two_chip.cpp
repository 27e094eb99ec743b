// Shared steps of the two-chip tests, and two chips on one sync pulse

#include "two_chip.h"

namespace krk::tests {

void align_both(Harness& full, uint64_t value, unsigned width) {
  Harness& drive = full.peer();
  for (Harness* chip : {&full, &drive}) {
    chip->write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, static_cast<uint32_t>(value));
    chip->write(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, static_cast<uint32_t>(value >> 32));
    chip->write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, width);
    uint32_t control = chip->read(KRK_WIN_TIMEBASE + KRK_TB_CTRL) & KRK_TB_CTRL_REALIGN;
    chip->write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, control | KRK_TB_CTRL_SYNC_ARM);
  }

  // One pulse for both chips
  uint64_t edge = full.cycle() + 3;
  full.sync.pulse(edge, width + 2);
  uint64_t shows = edge + (width == 0 ? 1 : width) + 1;
  while (full.cycle() <= shows) full.tick();
  for (Harness* chip : {&full, &drive}) {
    chip->check(chip->model.ts_known() && chip->model.last_load_cycle() == shows,
                "alignment: model did not load the timestamp in cycle %llu", static_cast<unsigned long long>(shows));
  }
  full.check(full.ts() == drive.ts(), "alignment: timestamps %llu and %llu differ",
             static_cast<unsigned long long>(full.ts()), static_cast<unsigned long long>(drive.ts()));
  full.progress("both chips aligned: cycle %llu reads %llu", static_cast<unsigned long long>(edge),
                static_cast<unsigned long long>(value));
}

void enable_link(Harness& full, uint32_t export_mask) {
  Harness& drive = full.peer();
  full.write(link_reg(KRK_LK_TX_EXPORT_MASK), export_mask);
  full.write(link_reg(KRK_LK_TX_CTRL), KRK_LK_TX_CTRL_ENABLE);
  drive.write(link_reg(KRK_LK_RX_CTRL), KRK_LK_RX_CTRL_ENABLE);
  full.progress("link enabled, export mask 0x%04x", export_mask);
}

uint64_t start_both(Harness& full, uint32_t full_mask, uint32_t drive_mask, uint64_t lead) {
  Harness& drive = full.peer();
  uint64_t time = full.ts() + lead;
  if (full_mask != 0) full.start_at(full_mask, time);
  if (drive_mask != 0) drive.start_at(drive_mask, time);
  full.progress("start of full chip sequencers 0x%04x and drive-only chip sequencers 0x%04x at timestamp %llu",
                full_mask, drive_mask, static_cast<unsigned long long>(time));
  full.run_until_ts(time + 1);
  return time;
}

void wait_both_stopped(Harness& full, uint32_t full_mask, uint32_t drive_mask, uint64_t max_cycles) {
  Harness& drive = full.peer();
  wait_stopped(full, full_mask, max_cycles);
  wait_stopped(drive, drive_mask, max_cycles);
}

void check_receiver(Harness& drive, const std::string& what) {
  model::LinkCounters expected = drive.model.link_counters();
  struct Counter {
    uint32_t offset;
    const char* name;
    uint32_t value;
  };
  const Counter counters[] = {
      {KRK_LK_RX_PACKET_COUNT, "RX_PACKET_COUNT", expected.rx_packets},
      {KRK_LK_RX_CRC_ERROR_COUNT, "RX_CRC_ERROR_COUNT", expected.crc_errors},
      {KRK_LK_RX_FRAMING_ERROR_COUNT, "RX_FRAMING_ERROR_COUNT", expected.framing_errors},
      {KRK_LK_RX_GAP_COUNT, "RX_GAP_COUNT", expected.gaps},
      {KRK_LK_RX_VERSION_ERROR_COUNT, "RX_VERSION_ERROR_COUNT", expected.version_errors},
      {KRK_LK_RX_CHANNEL_DROP_COUNT, "RX_CHANNEL_DROP_COUNT", expected.channel_drops},
  };
  for (const Counter& counter : counters) {
    uint32_t value = drive.read(link_reg(counter.offset));
    drive.check(value == counter.value, "%s: %s %u, expected %u", what.c_str(), counter.name, value, counter.value);
  }
  uint32_t sequence = drive.read(link_reg(KRK_LK_RX_SEQUENCE));
  bool expectation = sequence & KRK_LK_RX_SEQUENCE_EXPECTED;
  drive.check(expectation == expected.expectation && (!expectation || (sequence & 0xffff) == expected.rx_sequence),
              "%s: RX_SEQUENCE 0x%05x, expected %s %u", what.c_str(), sequence,
              expected.expectation ? "an expectation of" : "no expectation, model at", expected.rx_sequence);
  drive.progress("%s: receiver counted %u good packets, %u CRC errors, %u framing errors, %u gaps", what.c_str(),
                 expected.rx_packets, expected.crc_errors, expected.framing_errors, expected.gaps);
}

void check_drive_sequencer(Harness& drive, unsigned sequencer, const std::string& what) {
  model::SequencerView view = drive.model.sequencer(sequencer);
  std::string name = what + ", sequencer " + std::to_string(sequencer);
  uint32_t status = drive.read(krk_seq_reg(sequencer, KRK_SQ_STATUS));
  drive.check((status & 7) == view.state, "%s: state %u, expected %u", name.c_str(), status & 7, view.state);
  for (unsigned r = 1; r < 16; ++r) {
    uint32_t value = read_reg(drive, sequencer, r);
    drive.check(value == view.regs[r], "%s: r%u = 0x%08x, expected 0x%08x", name.c_str(), r, value, view.regs[r]);
  }
  uint32_t late = drive.read(krk_seq_reg(sequencer, KRK_SQ_TQ_LATE_COUNT));
  drive.check(late == view.tq_late, "%s: TQ_LATE_COUNT %u, expected %u", name.c_str(), late, view.tq_late);
}

void check_transmitter(Harness& full, const std::string& what) {
  model::LinkCounters expected = full.model.link_counters();
  uint32_t packets = full.read(link_reg(KRK_LK_TX_PACKET_COUNT));
  uint64_t seen = full.link.packets_checked();
  full.check(packets == seen, "%s: TX_PACKET_COUNT %u, %llu packets seen at the port", what.c_str(), packets,
             static_cast<unsigned long long>(seen));
  uint32_t sequence = full.read(link_reg(KRK_LK_TX_SEQUENCE));
  full.check(sequence == expected.tx_sequence, "%s: TX_SEQUENCE %u, expected %u", what.c_str(), sequence,
             expected.tx_sequence);
  uint32_t drops = full.read(link_reg(KRK_LK_TX_DROP_COUNT));
  full.check(drops == expected.tx_drops, "%s: TX_DROP_COUNT %u, expected %u", what.c_str(), drops, expected.tx_drops);
}

// Both chips fired the same triggers in the same cycles and phases
void compare_triggers(Harness& full, size_t full_first, size_t drive_first, const std::string& what) {
  Harness& drive = full.peer();
  const auto& a = full.wavegen.triggers();
  const auto& b = drive.wavegen.triggers();
  size_t count_a = a.size() - full_first;
  size_t count_b = b.size() - drive_first;
  full.check(count_a == count_b && count_a > 0, "%s: %zu triggers on the full chip, %zu on the drive-only chip",
             what.c_str(), count_a, count_b);
  for (size_t n = 0; n < std::min(count_a, count_b); ++n) {
    const Trigger& x = a[full_first + n];
    const Trigger& y = b[drive_first + n];
    full.check(x.cycle == y.cycle && x.fine_delay == y.fine_delay && x.port == y.port && x.late == y.late &&
                   x.wave == y.wave,
               "%s: trigger %zu is %s on the full chip and %s on the drive-only chip", what.c_str(), n,
               x.str().c_str(), y.str().c_str());
  }
  full.progress("%s: %zu triggers in the same cycles and phases on both chips", what.c_str(), count_a);
}

namespace {

// Triggers of one deadline at every phase on both chips
as::Program phase_program() {
  as::Program p;
  p << as::advance(200);
  for (unsigned phase = 0; phase < 6; ++phase) {
    p << as::play(kWaveMark, 0x100 + phase) << as::advance(37, phase == 5 ? 1 : phase + 1);
  }
  p << as::halt();
  return p;
}

}  // namespace

KRK_TWO_CHIP_TEST(two_chip_sync) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(60000);

  // Two alignments on one pulse each, the second with another width and value
  const unsigned widths[] = {4, 1};
  const uint64_t values[] = {kAlignValue, 5000000};
  for (unsigned round = 0; round < 2; ++round) {
    align_both(full, values[round], widths[round]);
    as::Program program = phase_program();
    for (Harness* chip : {&full, &drive}) {
      for (unsigned s : {0u, 7u, 15u}) {
        chip->load_program(s, program.words());
        chip->write(krk_seq_reg(s, KRK_SQ_START_PC), 0);
      }
    }
    size_t full_first = full.wavegen.triggers().size();
    size_t drive_first = drive.wavegen.triggers().size();
    start_both(full, 0x8081, 0x8081);
    wait_both_stopped(full, 0x8081, 0x8081, 4000);

    // The programs run 420 cycles ahead of their triggers
    settle(full, 600);
    compare_triggers(full, full_first, drive_first, "alignment " + std::to_string(round + 1));
  }

  for (Harness* chip : {&full, &drive}) {
    for (unsigned s : {0u, 7u, 15u}) check_drive_sequencer(*chip, s, chip->name());
    check_errors(*chip, chip->name());
  }
}

}  // namespace krk::tests
