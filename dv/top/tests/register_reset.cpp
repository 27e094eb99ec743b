// Register reset values

#include <map>
#include <string>
#include <vector>

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {
namespace {

constexpr uint32_t kSyncPeriod = 2000;
constexpr unsigned kSyncWidth = 6;
constexpr unsigned kPeerPackets = 3;

// Sequencers of the traffic: 0 and 2 reach HALT, 1 halts on a fault, 3 ends
// with events still queued, 4 waits and 5 is held in its software reset
constexpr unsigned kReadout = 0;
constexpr unsigned kFault = 1;
constexpr unsigned kLate = 2;
constexpr unsigned kQueued = 3;
constexpr unsigned kWaiting = 4;
constexpr unsigned kHeld = 5;
constexpr uint32_t kRunMask = 0x1f;

// Sequencers armed for a masked start far ahead when the chip is reset. An
// armed set that survived rst_ni would start them at once, because
// START_TIME resets to zero, and their STATUS would show it.
constexpr uint32_t kArmedMask = 0x0f00;

constexpr const char* kSectionGlobal = "Global, every global register resets to zero";
constexpr const char* kSectionTimebase = "Timebase, every register resets to zero except SYNC_WIDTH";
constexpr const char* kSectionIngress = "Ingress (per feedline)";
constexpr const char* kSectionDc = "Converter input and ingress, the DC estimate resets to zero";
constexpr const char* kSectionFrozen = "Converter input and ingress, FROZEN_RUN of zero freezes no lane";
constexpr const char* kSectionCounter = "Register map, a counter counts from reset";
constexpr const char* kSectionNco = "NCO (per channel), every register resets to zero";
constexpr const char* kSectionDiscrimination = "Discrimination, the parameter sets after reset";
constexpr const char* kSectionReadout = "Readout (per channel)";
constexpr const char* kSectionRouter = "Router";
constexpr const char* kSectionKept = "Result router, every reset clears the kept results";
constexpr const char* kSectionLink = "Feedback link, every register resets to zero";
constexpr const char* kSectionDma = "Result DMA and notification";
constexpr const char* kSectionCapture = "Capture";
constexpr const char* kSectionSequencer = "Sequencer (per sequencer)";
constexpr const char* kSectionControl = "Resets, rst_ni resets every control register";
constexpr const char* kSectionPulse = "Register map, pulse bits read as zero";

// One readable register and the value that the specification gives it after
// rst_ni
struct ResetValue {
  uint32_t addr;
  uint32_t value;
  std::string window;
  std::string unit;
  std::string name;
  const char* section;
  std::string label() const { return unit.empty() ? name : unit + " " + name; }
};

class ResetTable {
 public:
  void add(uint32_t addr, uint32_t value, const std::string& window, const std::string& unit, const std::string& name,
           const char* section) {
    entries_.push_back(ResetValue{addr, value, window, unit, name, section});
  }
  const std::vector<ResetValue>& entries() const { return entries_; }

 private:
  std::vector<ResetValue> entries_;
};

std::string indexed(const char* name, unsigned index) { return std::string(name) + "(" + std::to_string(index) + ")"; }

// Every readable register of the build in read order. Word 0 of LAST_ERROR
// and of each LAST_RESULT is read before words 1 to 3 because it holds them.
// TIME_LO and TIME_HI are live and checked apart. With ring_written the DMA
// registers that the harness programs before a test starts are left out.
ResetTable reset_table(bool full, bool ring_written) {
  ResetTable table;

  // Global registers
  auto global = [&](uint32_t offset, uint32_t value, const char* name, const char* section = kSectionGlobal) {
    table.add(KRK_WIN_GLOBAL + offset, value, "global", "", name, section);
  };
  global(KRK_ID, KRK_ID_VALUE, "ID", "Global, ID");
  global(KRK_VERSION, full ? KRK_VERSION_VALUE_FULL : KRK_VERSION_VALUE_DRIVE, "VERSION", "Global, VERSION");
  global(KRK_BUILD, full ? KRK_BUILD_FULL : 0, "BUILD", "Global, BUILD");
  global(KRK_SCRATCH, 0, "SCRATCH");
  global(KRK_IRQ_STATUS, 0, "IRQ_STATUS");
  global(KRK_IRQ_ENABLE, 0, "IRQ_ENABLE");
  global(KRK_START_TIME_LO, 0, "START_TIME_LO");
  global(KRK_START_TIME_HI, 0, "START_TIME_HI");
  global(KRK_START_MASK, 0, "START_MASK", "Global, START_MASK reads as zero");
  global(KRK_SEQ_DONE_STATUS, 0, "SEQ_DONE_STATUS");
  global(KRK_SEQ_HALT_STATUS, 0, "SEQ_HALT_STATUS");
  global(KRK_ERROR_COUNT, 0, "ERROR_COUNT");
  global(KRK_ERROR_DROP_COUNT, 0, "ERROR_DROP_COUNT");
  global(KRK_LAST_ERROR0, 0, "LAST_ERROR0");
  global(KRK_LAST_ERROR1, 0, "LAST_ERROR1");
  global(KRK_LAST_ERROR2, 0, "LAST_ERROR2");
  global(KRK_LAST_ERROR3, 0, "LAST_ERROR3");

  // Timebase
  auto timebase = [&](uint32_t offset, uint32_t value, const char* name) {
    table.add(KRK_WIN_TIMEBASE + offset, value, "timebase", "", name, kSectionTimebase);
  };
  timebase(KRK_TB_LOAD_VALUE_LO, 0, "LOAD_VALUE_LO");
  timebase(KRK_TB_LOAD_VALUE_HI, 0, "LOAD_VALUE_HI");
  timebase(KRK_TB_CTRL, 0, "CTRL");
  timebase(KRK_TB_SYNC_WIDTH, 4, "SYNC_WIDTH");
  timebase(KRK_TB_SYNC_PERIOD, 0, "SYNC_PERIOD");
  timebase(KRK_TB_STATUS, 0, "STATUS");
  timebase(KRK_TB_EPOCH, 0, "EPOCH");
  timebase(KRK_TB_GLITCH_COUNT, 0, "GLITCH_COUNT");
  timebase(KRK_TB_ALARM_COUNT, 0, "ALARM_COUNT");
  timebase(KRK_TB_MISSING_COUNT, 0, "MISSING_COUNT");
  timebase(KRK_TB_SYNC_COUNT, 0, "SYNC_COUNT");
  timebase(KRK_TB_EXPECTED_LO, 0, "EXPECTED_LO");
  timebase(KRK_TB_EXPECTED_HI, 0, "EXPECTED_HI");

  // Readout units of the full build
  if (full) {
    for (unsigned f = 0; f < KRK_N_FEEDLINES; ++f) {
      std::string unit = "feedline " + std::to_string(f);
      auto ingress = [&](uint32_t offset, uint32_t value, const char* name, const char* section) {
        table.add(krk_ingress_reg(f, offset), value, "ingress", unit, name, section);
      };
      ingress(KRK_IN_DC_CTRL, 10u << KRK_IN_DC_CTRL_SHIFT_LSB, "DC_CTRL", kSectionIngress);
      ingress(KRK_IN_DC_VALUE, 0, "DC_VALUE", kSectionDc);
      ingress(KRK_IN_FROZEN_RUN, 0, "FROZEN_RUN", kSectionIngress);
      ingress(KRK_IN_OVERRANGE_COUNT, 0, "OVERRANGE_COUNT", kSectionCounter);
      ingress(KRK_IN_FULLSCALE_COUNT, 0, "FULLSCALE_COUNT", kSectionCounter);
      ingress(KRK_IN_FROZEN_COUNT, 0, "FROZEN_COUNT", kSectionCounter);
      ingress(KRK_IN_INVALID_COUNT, 0, "INVALID_COUNT", kSectionCounter);
      ingress(KRK_IN_FROZEN_LANES, 0, "FROZEN_LANES", kSectionFrozen);
    }
    for (unsigned c = 0; c < KRK_N_CHANNELS; ++c) {
      std::string unit = "channel " + std::to_string(c);
      table.add(krk_nco_reg(c, KRK_NCO_FREQ), 0, "NCO", unit, "FREQ", kSectionNco);
      table.add(krk_nco_reg(c, KRK_NCO_PHASE), 0, "NCO", unit, "PHASE", kSectionNco);
      table.add(krk_nco_reg(c, KRK_NCO_CTRL), 0, "NCO", unit, "CTRL", kSectionNco);
    }
    for (unsigned c = 0; c < KRK_N_CHANNELS; ++c) {
      std::string unit = "channel " + std::to_string(c);
      auto readout = [&](uint32_t offset, uint32_t value, const char* name, const char* section) {
        table.add(krk_readout_reg(c, offset), value, "readout", unit, name, section);
      };
      readout(KRK_RO_SHIFT, 0, "SHIFT", kSectionDiscrimination);
      readout(KRK_RO_M00, 0x4000, "M00", kSectionDiscrimination);
      readout(KRK_RO_M01, 0, "M01", kSectionDiscrimination);
      readout(KRK_RO_M10, 0, "M10", kSectionDiscrimination);
      readout(KRK_RO_M11, 0x4000, "M11", kSectionDiscrimination);
      readout(KRK_RO_THRESHOLD0, 0, "THRESHOLD0", kSectionDiscrimination);
      readout(KRK_RO_THRESHOLD1, 0, "THRESHOLD1", kSectionDiscrimination);
      readout(KRK_RO_MARGIN, 0, "MARGIN", kSectionDiscrimination);
      readout(KRK_RO_COMMIT, 0, "COMMIT", kSectionPulse);
      readout(KRK_RO_STATUS, 0, "STATUS", kSectionReadout);
      readout(KRK_RO_REFUSED_COUNT, 0, "REFUSED_COUNT", kSectionCounter);
      readout(KRK_RO_RESULT_COUNT, 0, "RESULT_COUNT", kSectionCounter);
    }
  }

  // Router
  for (unsigned u = 0; u < KRK_N_PARITY; ++u) {
    table.add(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(u), 0, "router", "", indexed("PARITY_OWNER", u), kSectionRouter);
  }
  table.add(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, 0, "router", "", "REMOTE_RECORD_ENABLE", kSectionRouter);
  for (unsigned c = 0; c < KRK_N_CHANNELS; ++c) {
    for (unsigned w = 0; w < 4; ++w) {
      table.add(KRK_WIN_ROUTER + KRK_RT_LAST_RESULT(c, w), 0, "router", "channel " + std::to_string(c),
                indexed("LAST_RESULT word", w), kSectionKept);
    }
  }

  // Feedback link, whose transmit registers read zero in the drive-only build
  auto link = [&](uint32_t offset, const char* name) {
    table.add(KRK_WIN_LINK + offset, 0, "link", "", name, kSectionLink);
  };
  link(KRK_LK_TX_CTRL, "TX_CTRL");
  link(KRK_LK_TX_EXPORT_MASK, "TX_EXPORT_MASK");
  link(KRK_LK_TX_PACKET_COUNT, "TX_PACKET_COUNT");
  link(KRK_LK_TX_SEQUENCE, "TX_SEQUENCE");
  link(KRK_LK_TX_DROP_COUNT, "TX_DROP_COUNT");
  link(KRK_LK_RX_CTRL, "RX_CTRL");
  link(KRK_LK_RX_PACKET_COUNT, "RX_PACKET_COUNT");
  link(KRK_LK_RX_CRC_ERROR_COUNT, "RX_CRC_ERROR_COUNT");
  link(KRK_LK_RX_FRAMING_ERROR_COUNT, "RX_FRAMING_ERROR_COUNT");
  link(KRK_LK_RX_GAP_COUNT, "RX_GAP_COUNT");
  link(KRK_LK_RX_SEQUENCE, "RX_SEQUENCE");
  link(KRK_LK_RX_VERSION_ERROR_COUNT, "RX_VERSION_ERROR_COUNT");
  link(KRK_LK_RX_CHANNEL_DROP_COUNT, "RX_CHANNEL_DROP_COUNT");

  // Result DMA and notification
  auto dma = [&](uint32_t offset, uint32_t value, const char* name, const char* section) {
    table.add(KRK_WIN_DMA + offset, value, "DMA", "", name, section);
  };
  if (!ring_written) dma(KRK_DMA_CTRL, 0, "CTRL", kSectionDma);
  dma(KRK_DMA_STATUS, 0, "STATUS", kSectionControl);
  if (!ring_written) {
    dma(KRK_DMA_RING_BASE_LO, 0, "RING_BASE_LO", kSectionDma);
    dma(KRK_DMA_RING_BASE_HI, 0, "RING_BASE_HI", kSectionDma);
    dma(KRK_DMA_RING_SIZE, 16, "RING_SIZE", kSectionDma);
  }
  dma(KRK_DMA_HEAD, 0, "HEAD", kSectionControl);
  dma(KRK_DMA_TAIL, 0, "TAIL", kSectionDma);
  dma(KRK_DMA_DROP_COUNT, 0, "DROP_COUNT", kSectionCounter);
  dma(KRK_DMA_COALESCE_COUNT, 0, "COALESCE_COUNT", kSectionDma);
  dma(KRK_DMA_COALESCE_TIMER, 0, "COALESCE_TIMER", kSectionDma);
  dma(KRK_DMA_NOTIFY_ARM, 0, "NOTIFY_ARM", kSectionPulse);
  dma(KRK_DMA_PENDING, 0, "PENDING", kSectionDma);
  dma(KRK_DMA_RECORD_DROP_COUNT, 0, "RECORD_DROP_COUNT", kSectionCounter);

  // Capture control
  if (full) {
    auto capture = [&](uint32_t offset, const char* name) {
      table.add(KRK_WIN_CAPTURE + offset, 0, "capture", "", name, kSectionCapture);
    };
    capture(KRK_CAP_CTRL, "CTRL");
    capture(KRK_CAP_STATUS, "STATUS");
    capture(KRK_CAP_START_TIME_LO, "START_TIME_LO");
    capture(KRK_CAP_START_TIME_HI, "START_TIME_HI");
    capture(KRK_CAP_COUNT, "COUNT");
  }

  // Sequencers and their queues. The acquire queue registers read zero in
  // the drive-only build.
  for (unsigned s = 0; s < KRK_N_SEQUENCERS; ++s) {
    std::string unit = "sequencer " + std::to_string(s);
    auto sequencer = [&](uint32_t offset, const std::string& name, const char* section) {
      table.add(krk_seq_reg(s, offset), 0, "sequencer", unit, name, section);
    };
    sequencer(KRK_SQ_CTRL, "CTRL", kSectionSequencer);
    sequencer(KRK_SQ_STATUS, "STATUS", kSectionSequencer);
    sequencer(KRK_SQ_PC, "PC", kSectionControl);
    sequencer(KRK_SQ_START_PC, "START_PC", kSectionSequencer);
    sequencer(KRK_SQ_CURSOR_LO, "CURSOR_LO", kSectionControl);
    sequencer(KRK_SQ_CURSOR_HI, "CURSOR_HI", kSectionControl);
    sequencer(KRK_SQ_CURSOR_PHASE, "CURSOR_PHASE", kSectionControl);
    sequencer(KRK_SQ_PARITY_INJECT, "PARITY_INJECT", kSectionSequencer);
    for (unsigned f = 0; f < 4; ++f) sequencer(KRK_SQ_FRAME(f), indexed("FRAME", f), kSectionControl);
    for (unsigned r = 0; r < 16; ++r) sequencer(KRK_SQ_REG(r), indexed("REG", r), kSectionControl);
    sequencer(KRK_SQ_TQ_STATUS, "TQ_STATUS", kSectionSequencer);
    sequencer(KRK_SQ_TQ_NEXT_DEADLINE, "TQ_NEXT_DEADLINE", kSectionSequencer);
    sequencer(KRK_SQ_TQ_LATE_COUNT, "TQ_LATE_COUNT", kSectionCounter);
    sequencer(KRK_SQ_TQ_CANCEL_MISS, "TQ_CANCEL_MISS", kSectionCounter);
    sequencer(KRK_SQ_AQ_STATUS, "AQ_STATUS", kSectionSequencer);
    sequencer(KRK_SQ_AQ_NEXT_DEADLINE, "AQ_NEXT_DEADLINE", kSectionSequencer);
    sequencer(KRK_SQ_AQ_LATE_COUNT, "AQ_LATE_COUNT", kSectionCounter);
    sequencer(KRK_SQ_AQ_CANCEL_MISS, "AQ_CANCEL_MISS", kSectionCounter);
    sequencer(KRK_SQ_QUEUE_CANCEL, "QUEUE_CANCEL", kSectionPulse);
    sequencer(KRK_SQ_QUEUE_FLUSH, "QUEUE_FLUSH", kSectionPulse);
  }
  return table;
}

// The timestamp is live. TIME_HI is read first, when it still holds the copy
// that rst_ni cleared, and TIME_LO must lie within the cycles since rst_ni fell.
unsigned check_timestamp(Harness& tb, uint64_t reset_cycle, const std::string& what) {
  unsigned failures = 0;
  uint32_t held = tb.read(KRK_WIN_TIMEBASE + KRK_TB_TIME_HI);
  if (held != 0) {
    ++failures;
    tb.fail("%s: timebase TIME_HI reads 0x%08x before any TIME_LO read, expected 0x00000000 (%s)", what.c_str(), held,
            kSectionTimebase);
  }
  uint32_t first = tb.read(KRK_WIN_TIMEBASE + KRK_TB_TIME_LO);
  uint32_t high = tb.read(KRK_WIN_TIMEBASE + KRK_TB_TIME_HI);
  uint32_t second = tb.read(KRK_WIN_TIMEBASE + KRK_TB_TIME_LO);
  uint64_t elapsed = tb.cycle() - reset_cycle;
  if (high != 0 || first == 0 || second <= first || second > elapsed) {
    ++failures;
    tb.fail("%s: timestamp reads 0x%08x_%08x and then 0x%08x within %llu cycles of rst_ni falling (Time)",
            what.c_str(), high, first, second, static_cast<unsigned long long>(elapsed));
  }
  return failures;
}

// Reads every register of the table and fails each one that differs from its
// reset value. Returns the number of failing registers.
unsigned check_reset_values(Harness& tb, const ResetTable& table, uint64_t reset_cycle, const std::string& what) {
  tb.progress("%s: %zu registers and the timestamp", what.c_str(), table.entries().size());
  unsigned failures = check_timestamp(tb, reset_cycle, what);
  std::map<std::string, unsigned> failed_by_name;
  for (const ResetValue& entry : table.entries()) {
    uint32_t observed = tb.read(entry.addr);
    if (observed == entry.value) continue;
    ++failures;
    ++failed_by_name[entry.window + " " + entry.name];
    tb.fail("%s: %s at 0x%06x reads 0x%08x, expected 0x%08x (%s)", what.c_str(), entry.label().c_str(), entry.addr,
            observed, entry.value, entry.section);
  }

  // Summarize by register, since the verdict prints only the first errors
  for (const auto& [name, count] : failed_by_name) {
    tb.progress("%s: %s differs from its reset value in %u instances", what.c_str(), name.c_str(), count);
  }
  tb.progress("%s: %u registers differ from their reset values", what.c_str(), failures);
  return failures;
}

// Reads the table without failing and reports how many registers hold a
// value other than their reset value, so that the next reset has something
// to clear
void count_moved(Harness& tb, const ResetTable& table, const std::string& what) {
  std::map<std::string, std::pair<unsigned, unsigned>> by_window;
  for (const ResetValue& entry : table.entries()) {
    uint32_t observed = tb.read(entry.addr);
    auto& [moved, total] = by_window[entry.window];
    ++total;
    if (observed != entry.value) {
      ++moved;
    } else {
      tb.info("%s: %s still reads its reset value 0x%08x", what.c_str(), entry.label().c_str(), observed);
    }
  }
  for (const auto& [window, counts] : by_window) {
    tb.progress("%s: %s window, %u of %u registers away from their reset values", what.c_str(), window.c_str(),
                counts.first, counts.second);
    tb.check(counts.first > 0, "%s: no register of the %s window is away from its reset value", what.c_str(),
             window.c_str());
  }
}

// Writes that move registers off their reset values, each read back before
// the reset
class Settings {
 public:
  explicit Settings(Harness& tb) : tb_(tb) {}
  void set(uint32_t addr, uint32_t value, uint32_t readback) {
    tb_.write(addr, value);
    writes_.push_back(Write{addr, value, readback});
  }
  void set(uint32_t addr, uint32_t value) { set(addr, value, value); }
  void check(const std::string& what) {
    for (const Write& write : writes_) {
      char name[96];
      std::snprintf(name, sizeof name, "%s: read-back of 0x%08x written to 0x%06x", what.c_str(), write.value,
                    write.addr);
      tb_.expect_read(write.addr, write.readback, 0xffffffff, name);
    }
    tb_.progress("%s: %zu written registers read back", what.c_str(), writes_.size());
  }

 private:
  struct Write {
    uint32_t addr;
    uint32_t value;
    uint32_t readback;
  };
  Harness& tb_;
  std::vector<Write> writes_;
};

uint32_t register_value(unsigned sequencer, unsigned r) { return 0x5a000000u | (sequencer << 12) | (r << 4) | 3; }

uint32_t frame_value(unsigned sequencer, unsigned f) { return 0x1000u * (f + 1) + 0x11u * sequencer + 1; }

// Loads r1 to r15 and adds to every frame
void load_values(as::Program& p, unsigned sequencer) {
  for (unsigned r = 1; r < 16; ++r) p << as::li(r, register_value(sequencer, r));
  for (unsigned f = 0; f < 4; ++f) p << as::frame_add(f, frame_value(sequencer, f));
}

as::Program traffic_program(unsigned sequencer, bool full) {
  as::Program p;
  switch (sequencer) {
    case kReadout:
      // Two measure-then-pulse rounds on the full chip, plays alone on the
      // drive-only chip
      if (full) {
        p << as::li(9, 2) << as::advance(100);
        p.label("loop") << as::play(kWaveReadout, 0x4000)
                        << as::acquire(1, kWindowLength, 0, kWindowOffset, true, 0)
                        << as::advance(kWindowOffset + kWindowLength) << as::wait(0, 1, 0, 40)
                        << as::play_if(1, 1, kWaveX, 0x7fff, 30) << as::advance(100);
        p.emit(as::dbnz(9, 0), "loop");
      } else {
        p << as::advance(100) << as::play(kWaveMark, 0x1234, 1, 20) << as::advance(60);
      }
      load_values(p, sequencer);
      p << as::halt();
      break;
    case kFault:
      load_values(p, sequencer);
      p << (uint64_t{0x3f} << 58);
      break;
    case kLate:
      // The cursor is still the start cycle, so this event is late, and both
      // cancels find nothing. The acquire is refused for its length.
      load_values(p, sequencer);
      p << as::play(kWaveMark, 0x0222) << as::cancel(7, full, true);
      if (full) p << as::acquire(3, 16, 0, 200);
      p << as::advance(400) << as::halt();
      break;
    case kQueued:
      // Events far ahead, still queued when the chip is reset
      load_values(p, sequencer);
      p << as::advance(300000) << as::play(kWaveMark, 0x0333, 2, 5, 9);
      if (full) p << as::acquire(2, 64, 0, 16, false, 0, 9);
      p << as::halt();
      break;
    case kWaiting:
      load_values(p, sequencer);
      p << as::advance(100) << as::arm(0, as::LOCAL, kWaiting, 3, 0) << as::wait(0, 5, 2, 500000) << as::halt();
      break;
  }
  return p;
}

// Traffic that leaves registers of most windows away from their reset values.
// The ring reader goes out of scope at the end, so that the interrupt enables
// written later do not meet its notification check.
void run_traffic(Harness& tb) {
  bool full = kFullBuild;
  tb.progress("traffic before the third reset");

  // Ring of the test's own
  RingReader ring(tb);
  RingSetup setup;
  setup.size = 256;
  ring.setup(setup);

  // Alignment with an expected period, a late sync and a glitch
  if (full) setup_readout(tb, kReadout);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, kSyncPeriod);
  tb.align(kAlignValue, kSyncWidth);
  uint64_t late_edge = kAlignValue + kSyncPeriod + 5;
  tb.sync.pulse(tb.cycle_of_ts(late_edge), kSyncWidth + 2);
  tb.run_until_ts(late_edge + 40);
  tb.write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  tb.sync.pulse(tb.cycle() + 10, 2);
  tb.tick(40);
  tb.progress("aligned, one late sync and one glitch");

  // Converter faults on feedline 0 while no window is open
  if (full) {
    uint64_t now = tb.cycle();
    tb.converter.add_overrange(0, 0x01, now + 10, 2);
    tb.converter.add_saturation(0, now + 20, 2);
    tb.converter.add_valid_gap(0, now + 30, 2);
    tb.tick(60);
  }

  // Good link packets from a peer, then one whose trailer does not hold its
  // CRC. Its words are fixed, so the trailer is wrong for every seed.
  {
    LinkPeer peer(tb, ring);
    peer.set_gap(20);
    peer.send(0x00ff, kPeerPackets);
    tb.wait_until([&] { return peer.idle(); }, 4000, "the peer's packets");
    tb.tick(20);
  }
  const std::vector<uint64_t> bad_packet = {
      (uint64_t{kPeerPackets} << 48) | (uint64_t{1} << 40) | (uint64_t{kFormatVersion} << 24),
      uint64_t{0x10800000} << 32, 0x5a5a};
  size_t next_word = 0;
  tb.link_source = [&](LinkSignals& link, uint64_t) {
    if (next_word >= bad_packet.size()) return;
    link.rx_valid = true;
    link.rx_sop = next_word == 0;
    link.rx_data = bad_packet[next_word++];
  };
  tb.tick(40);
  tb.link_source = nullptr;
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_PACKET_COUNT, kPeerPackets, 0xffffffff, "RX_PACKET_COUNT of the peer");
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_CRC_ERROR_COUNT, 1, 0xffffffff, "RX_CRC_ERROR_COUNT of the bad packet");
  tb.progress("%u link packets received and one dropped for its CRC", kPeerPackets);

  // Link transmit of channel 0 and converter faults on feedline 1, whose
  // frozen lane lasts through the reset
  if (full) {
    tb.write(KRK_WIN_LINK + KRK_LK_TX_EXPORT_MASK, 1u << kReadout);
    tb.write(KRK_WIN_LINK + KRK_LK_TX_CTRL, KRK_LK_TX_CTRL_ENABLE);
    tb.write(krk_ingress_reg(1, KRK_IN_FROZEN_RUN), 32);
    uint64_t now = tb.cycle();
    tb.converter.add_overrange(1, 0x03, now + 100, 4);
    tb.converter.add_saturation(1, now + 200, 3);
    tb.converter.add_valid_gap(1, now + 300, 5);
    tb.converter.add_frozen(1, 2, 321, now + 400, 10000000);
  }

  // Programs that run and halt
  for (unsigned s = kReadout; s <= kWaiting; ++s) tb.load_program(s, traffic_program(s, full).words());
  start(tb, kRunMask, 200);
  wait_stopped(tb, kRunMask & ~(1u << kWaiting), 20000);
  tb.check(tb.sequencer_state(kWaiting) == KRK_SEQ_WAITING, "sequencer %u is not waiting", kWaiting);
  for (unsigned s = kReadout; s <= kWaiting; ++s) check_sequencer(tb, s, "traffic");
  tb.progress("programs done, halted, queued and waiting");

  // Raw capture of feedline 1
  if (full) {
    uint32_t control = (1u << KRK_CAP_CTRL_SELECT_LSB) | (3u << KRK_CAP_CTRL_TRIGGER_LSB);
    tb.write(KRK_WIN_CAPTURE + KRK_CAP_CTRL, control | KRK_CAP_CTRL_START);
    tb.wait_until([&] { return (tb.read(KRK_WIN_CAPTURE + KRK_CAP_STATUS) & KRK_CAP_STATUS_DONE) != 0; }, 8000,
                  "the capture to finish");
    tb.expect_read(KRK_WIN_CAPTURE + KRK_CAP_COUNT, KRK_CAP_ENTRIES, 0xffffffff, "capture COUNT");
    tb.progress("capture of feedline 1 done");
  }

  // Match the ring, which leaves the DMA disabled with HEAD past zero
  ring.drain(600, 20000);
  ring.close("ring before the third reset");
  check_errors(tb, "traffic");
}

// Host writes of the registers that the traffic left at their reset values
void write_settings(Harness& tb, Settings& settings) {
  bool full = kFullBuild;

  // Global registers. The armed start set is far in the future.
  tb.progress("host writes before the third reset");
  settings.set(KRK_WIN_GLOBAL + KRK_SCRATCH, 0x13579bdf);
  settings.set(KRK_WIN_GLOBAL + KRK_IRQ_ENABLE, 0x3ff);
  settings.set(KRK_WIN_GLOBAL + KRK_START_TIME_LO, 0xfffff000);
  settings.set(KRK_WIN_GLOBAL + KRK_START_TIME_HI, 0x7fffffff);
  settings.set(KRK_WIN_GLOBAL + KRK_START_MASK, kArmedMask, 0);

  // Timebase, armed for a sync that never comes
  settings.set(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_LO, 0x89abcdef);
  settings.set(KRK_WIN_TIMEBASE + KRK_TB_LOAD_VALUE_HI, 0x01234567);
  settings.set(KRK_WIN_TIMEBASE + KRK_TB_SYNC_WIDTH, 9);
  settings.set(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0x10000000);
  settings.set(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_SYNC_ARM | KRK_TB_CTRL_REALIGN);

  // Ingress, NCO and readout. FROZEN_RUN of feedline 1 keeps its value, so
  // that its frozen lane raises no new record.
  if (full) {
    settings.set(krk_ingress_reg(0, KRK_IN_DC_VALUE), 0x00012345);
    settings.set(krk_ingress_reg(0, KRK_IN_FROZEN_RUN), 0x100);
    settings.set(krk_ingress_reg(0, KRK_IN_DC_CTRL), 12u << KRK_IN_DC_CTRL_SHIFT_LSB);
    settings.set(krk_ingress_reg(1, KRK_IN_DC_CTRL), KRK_IN_DC_CTRL_RUN | (12u << KRK_IN_DC_CTRL_SHIFT_LSB));
    for (unsigned c = 0; c < KRK_N_CHANNELS; ++c) {
      settings.set(krk_nco_reg(c, KRK_NCO_FREQ), 0x01000000u + c);
      settings.set(krk_nco_reg(c, KRK_NCO_PHASE), 0x100u * c + 7);
      settings.set(krk_nco_reg(c, KRK_NCO_CTRL), 1u << KRK_NCO_CTRL_FEEDLINE_LSB);
      settings.set(krk_readout_reg(c, KRK_RO_SHIFT), 20 + c);
      settings.set(krk_readout_reg(c, KRK_RO_M00), 0x3000u + c);
      settings.set(krk_readout_reg(c, KRK_RO_M01), 0x0100u + c);
      settings.set(krk_readout_reg(c, KRK_RO_M10), 0x0200u + c);
      settings.set(krk_readout_reg(c, KRK_RO_M11), 0x2000u + c);
      settings.set(krk_readout_reg(c, KRK_RO_THRESHOLD0), 0x00001234u + c);
      settings.set(krk_readout_reg(c, KRK_RO_THRESHOLD1), 0xfffff000u + c);
      settings.set(krk_readout_reg(c, KRK_RO_MARGIN), 0x00000456u + c);
      if (c % 2 == 1) tb.write(krk_readout_reg(c, KRK_RO_COMMIT), 1);
    }
  }

  // Router, link and DMA
  for (unsigned u = 0; u < KRK_N_PARITY; ++u) {
    settings.set(KRK_WIN_ROUTER + KRK_RT_PARITY_OWNER(u), KRK_RT_PARITY_OWNER_ENABLE | (8 + u));
  }
  settings.set(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, 0xa5a5a5a5u, 0xa5a5a5a5u & kChannelMask);
  settings.set(KRK_WIN_LINK + KRK_LK_TX_EXPORT_MASK, 0xffffffffu, full ? kChannelMask : 0);
  settings.set(KRK_WIN_LINK + KRK_LK_TX_CTRL, KRK_LK_TX_CTRL_ENABLE, full ? KRK_LK_TX_CTRL_ENABLE : 0);
  settings.set(KRK_WIN_LINK + KRK_LK_RX_CTRL, KRK_LK_RX_CTRL_ENABLE);
  settings.set(KRK_WIN_DMA + KRK_DMA_COALESCE_COUNT, 12);
  settings.set(KRK_WIN_DMA + KRK_DMA_COALESCE_TIMER, 999);
  tb.write(KRK_WIN_DMA + KRK_DMA_NOTIFY_ARM, 1);

  // Sequencers that are idle, done or halted take register writes
  for (unsigned s = 0; s < KRK_N_SEQUENCERS; ++s) {
    if (s == kWaiting) continue;
    settings.set(krk_seq_reg(s, KRK_SQ_START_PC), 0x100 + s);
    if (s > kHeld) {
      for (unsigned r = 1; r < 16; ++r) settings.set(krk_seq_reg(s, KRK_SQ_REG(r)), register_value(s, r));
    }
    if (s > kHeld && s % 2 == 0) settings.set(krk_seq_reg(s, KRK_SQ_PARITY_INJECT), 1);
    if (s > kHeld && s % 2 == 1) settings.set(krk_seq_reg(s, KRK_SQ_CTRL), KRK_SQ_CTRL_LATE_FIRE);
  }
  tb.write(krk_seq_reg(kHeld, KRK_SQ_CTRL), KRK_SQ_CTRL_SOFT_RESET | KRK_SQ_CTRL_LATE_FIRE);
  tb.tick(20);
  settings.check("before the third reset");
  tb.expect_read(krk_seq_reg(kHeld, KRK_SQ_STATUS), KRK_SEQ_RESET, KRK_SQ_STATUS_STATE_MASK,
                 "sequencer held in its software reset");
}

// Hardware reset of the chip, returning the cycle in which rst_ni fell
uint64_t chip_reset(Harness& tb, const std::string& what) {
  uint64_t cycle = tb.cycle();
  tb.reset();
  tb.progress("%s", what.c_str());
  return cycle;
}

}  // namespace

// Every readable register after rst_ni, against the reset value that the
// specification gives it. The instruction memories, the weights and the
// capture buffer have no reset and are not read.
KRK_TEST(register_reset, false) {
  tb.set_watchdog(600000);
  bool full = kFullBuild;
  unsigned failures = 0;

  // After the reset from random state, with the harness ring programmed
  failures += check_reset_values(tb, reset_table(full, true), 0, "after the first reset");

  // After a reset that follows the ring set-up
  uint64_t reset_cycle = chip_reset(tb, "second chip reset, after the ring set-up");
  failures += check_reset_values(tb, reset_table(full, false), reset_cycle, "after the second reset");

  // After traffic and host writes
  Settings settings(tb);
  run_traffic(tb);
  write_settings(tb, settings);
  ResetTable table = reset_table(full, false);
  count_moved(tb, table, "before the third reset");
  reset_cycle = chip_reset(tb, "third chip reset, after traffic");
  failures += check_reset_values(tb, table, reset_cycle, "after the third reset");

  tb.progress("%u register checks failed in three passes", failures);
}

}  // namespace krk::tests
