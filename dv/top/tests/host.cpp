// Host interface: identification, responses and memory read-back

#include "common.h"

namespace krk::tests {
namespace {

void expect_decerr(Harness& tb, uint32_t addr) {
  uint32_t data = 0;
  char what[64];
  std::snprintf(what, sizeof what, "read of unmapped 0x%06x", addr);
  tb.expect_resp(tb.read_resp(addr, &data), Resp::Decerr, what);
  std::snprintf(what, sizeof what, "write to unmapped 0x%06x", addr);
  tb.expect_resp(tb.write_resp(addr, 0x5a5a5a5a), Resp::Decerr, what);
}

// A window of a channel or sequencer that the chip lacks, below 32
void expect_absent(Harness& tb, uint32_t addr) {
  uint32_t data = 0;
  char what[64];
  std::snprintf(what, sizeof what, "write to absent 0x%06x", addr);
  tb.expect_resp(tb.write_resp(addr, 0x5a5a5a5a), Resp::Okay, what);
  std::snprintf(what, sizeof what, "read of absent 0x%06x", addr);
  tb.expect_resp(tb.read_resp(addr, &data), Resp::Okay, what);
  tb.check(data == 0, "%s: 0x%08x, expected zero", what, data);
}

}  // namespace

KRK_TEST(host, false) {
  tb.set_watchdog(200000);
  auto& rng = tb.rng();

  // Identification
  tb.progress("identification and scratch");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_ID, KRK_ID_VALUE, 0xffffffff, "ID");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_VERSION, kFullBuild ? KRK_VERSION_VALUE_FULL : KRK_VERSION_VALUE_DRIVE,
                 0xffffffff, "VERSION");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_BUILD, kFullBuild ? KRK_BUILD_FULL : 0, KRK_BUILD_FULL, "BUILD");
  for (unsigned n = 0; n < 8; ++n) {
    uint32_t value = static_cast<uint32_t>(rng());
    tb.write(KRK_WIN_GLOBAL + KRK_SCRATCH, value);
    tb.expect_read(KRK_WIN_GLOBAL + KRK_SCRATCH, value, 0xffffffff, "SCRATCH");
  }

  // A write to a read-only register is ignored and answered OKAY
  tb.expect_resp(tb.write_resp(KRK_WIN_GLOBAL + KRK_ID, 0), Resp::Okay, "write to ID");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_ID, KRK_ID_VALUE, 0xffffffff, "ID after a write");

  // Unmapped windows and offsets
  tb.progress("DECERR for unmapped windows and offsets");
  for (uint32_t addr : {0x009000u, 0x00c000u, 0x00f004u, 0x030000u, 0x0ff000u, 0x308000u, 0x400000u, 0x7ffffcu,
                        0xfffffcu, 0x000060u, 0x000ffcu, 0x00103cu, 0x001800u, 0x0050a0u, 0x005300u, 0x0100a8u,
                        0x010800u}) {
    expect_decerr(tb, addr);
  }
  if (kFullBuild) {
    for (uint32_t addr : {0x002200u, 0x004030u}) expect_decerr(tb, addr);
  } else {
    tb.progress("DECERR for the readout units absent from the drive-only build");
    for (uint32_t addr : {0x002000u, 0x002100u, 0x003000u, 0x0031e4u, 0x004000u, 0x00402cu, 0x200000u, 0x20f004u,
                          0x210000u}) {
      expect_decerr(tb, addr);
    }
  }

  // Channels and sequencers that the chip lacks, up to index 31
  tb.progress("OKAY and zero for the windows of sequencers and channels %u to 31", kSequencers);
  for (unsigned index : {kSequencers, kFormatUnits - 1}) {
    expect_absent(tb, krk_seq_reg(index, KRK_SQ_START_PC));
    expect_absent(tb, KRK_IMEM_ADDR(index, 0) + KRK_IMEM_HIGH_HALF);
    expect_absent(tb, KRK_WIN_ROUTER + KRK_RT_LAST_RESULT(index, 0));
    if (kFullBuild) {
      expect_absent(tb, krk_nco_reg(index, KRK_NCO_FREQ));
      expect_absent(tb, krk_readout_reg(index, KRK_RO_THRESHOLD0));
      expect_absent(tb, KRK_WEIGHT_ADDR(index, KRK_WEIGHTS - 1));
    }
  }

  // Misaligned addresses and partial strobes
  tb.progress("SLVERR for misaligned and partial-strobe accesses");
  uint32_t scratch = 0x13572468;
  tb.write(KRK_WIN_GLOBAL + KRK_SCRATCH, scratch);
  uint32_t data = 0;
  for (uint32_t offset : {1u, 2u, 3u}) {
    tb.expect_resp(tb.read_resp(KRK_WIN_GLOBAL + KRK_SCRATCH + offset, &data), Resp::Slverr, "misaligned read");
    tb.expect_resp(tb.write_resp(KRK_WIN_GLOBAL + KRK_SCRATCH + offset, 0xffffffff), Resp::Slverr,
                   "misaligned write");
  }
  for (uint8_t strobe : {0x0, 0x1, 0x3, 0x7, 0x8, 0xe}) {
    tb.expect_resp(tb.write_resp(KRK_WIN_GLOBAL + KRK_SCRATCH, 0xffffffff, strobe), Resp::Slverr,
                   "write with strobe " + std::to_string(strobe));
  }
  tb.expect_read(KRK_WIN_GLOBAL + KRK_SCRATCH, scratch, 0xffffffff, "SCRATCH after refused writes");

  // Alignment and strobes are checked before the window is decoded
  tb.expect_resp(tb.read_resp(0x400002, &data), Resp::Slverr, "misaligned read of an unmapped window");
  tb.expect_resp(tb.write_resp(0x400001, 0), Resp::Slverr, "misaligned write to an unmapped window");
  tb.expect_resp(tb.write_resp(0x400000, 0, 0x3), Resp::Slverr, "partial-strobe write to an unmapped window");

  // A read and a write presented together: the write goes first
  tb.progress("read and write in the same cycle");
  tb.axil.set_stall(0.0);
  for (unsigned n = 0; n < 4; ++n) {
    uint32_t value = static_cast<uint32_t>(rng());
    size_t write = tb.axil.issue_write(KRK_WIN_GLOBAL + KRK_SCRATCH, value);
    size_t read = tb.axil.issue_read(KRK_WIN_GLOBAL + KRK_SCRATCH);
    tb.wait_until([&] { return tb.axil.operation(write).done && tb.axil.operation(read).done; }, 200,
                  "read and write to finish");
    tb.check(tb.axil.operation(read).data == value, "read beside a write of 0x%08x returned 0x%08x", value,
             tb.axil.operation(read).data);
  }
  tb.axil.set_stall(0.3);

  // Instruction memory: the low half is held until the high half commits
  tb.progress("instruction memory read-back");
  for (unsigned n = 0; n < 24; ++n) {
    unsigned sequencer = rng() % 16;
    unsigned index = n < 2 ? (n == 0 ? 0 : 4095) : rng() % 4096;
    uint64_t word = rng();
    tb.write_instruction(sequencer, index, word);
    uint64_t back = tb.read_instruction(sequencer, index);
    tb.check(back == word, "instruction %u of sequencer %u reads 0x%016llx, wrote 0x%016llx", index, sequencer,
             static_cast<unsigned long long>(back), static_cast<unsigned long long>(word));
    uint32_t held = static_cast<uint32_t>(rng());
    tb.write(KRK_IMEM_ADDR(sequencer, index), held);
    back = tb.read_instruction(sequencer, index);
    tb.check(back == word, "instruction %u of sequencer %u changed to 0x%016llx before its high half was written",
             index, sequencer, static_cast<unsigned long long>(back));
    uint32_t high = static_cast<uint32_t>(rng());
    tb.write(KRK_IMEM_ADDR(sequencer, index) + 4, high);
    back = tb.read_instruction(sequencer, index);
    uint64_t expected = (uint64_t{high} << 32) | held;
    tb.check(back == expected, "instruction %u of sequencer %u reads 0x%016llx after commit, expected 0x%016llx",
             index, sequencer, static_cast<unsigned long long>(back), static_cast<unsigned long long>(expected));
  }

  // Weight memory
  if (kFullBuild) {
    tb.progress("weight read-back");
    std::vector<std::pair<uint32_t, uint32_t>> written;
    for (unsigned n = 0; n < 32; ++n) {
      uint32_t addr = KRK_WEIGHT_ADDR(rng() % 16, n < 2 ? (n == 0 ? 0 : 1023) : rng() % 1024);
      uint32_t value = static_cast<uint32_t>(rng());
      tb.write(addr, value);
      written.emplace_back(addr, value);
    }
    std::map<uint32_t, uint32_t> last;
    for (const auto& [addr, value] : written) last[addr] = value;
    for (const auto& [addr, value] : last) tb.expect_read(addr, value, 0xffffffff, "weight read-back");
  }

  check_errors(tb, "host");
  check_irq(tb);
}

}  // namespace krk::tests
