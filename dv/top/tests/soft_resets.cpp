// Software resets released under traffic

#include <algorithm>

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {
namespace {

// A write taken in cycle h reaches its unit in h + 2, so its bit reads
// clear from h + 3
constexpr uint64_t kFirstClear = 3;
// A result reaches the record path seven cycles after it leaves the
// integrator
constexpr uint64_t kRecordIn = model::kIntegratorOut + 7;

// The releasing write and the access queued behind it
struct Release {
  AxiLiteMaster::Operation write;
  AxiLiteMaster::Operation access;
  uint64_t accepted = 0;
  uint64_t first = 0;
};

// Writes data to addr with a read of behind queued in the same cycle. The
// slave holds both and performs the read right after the write, which is
// the earliest a host access can follow the release.
Release release_with_read(Harness& tb, uint32_t addr, uint32_t data, uint32_t behind) {
  tb.wait_until([&] { return tb.axil.idle(); }, 200, "an idle AXI4-Lite master");
  size_t write = tb.axil.issue_write(addr, data);
  size_t read = tb.axil.issue_read(behind);
  tb.wait_until([&] { return tb.axil.operation(write).done && tb.axil.operation(read).done; }, 200,
                "the release and the access behind it");
  Release release;
  release.write = tb.axil.operation(write);
  release.access = tb.axil.operation(read);
  release.accepted = tb.last_write_accept();
  release.first = release.accepted + kFirstClear;
  if (release.write.resp == Resp::Okay) tb.model.host_write(addr, data, 0xF, release.write.done_cycle);
  tb.check(release.write.resp == Resp::Okay, "releasing write to 0x%06x answered %s", addr,
           resp_name(release.write.resp));
  tb.progress("release written in cycle %llu, bit clear from %llu, read of 0x%06x answered in %llu",
              static_cast<unsigned long long>(release.accepted), static_cast<unsigned long long>(release.first),
              behind, static_cast<unsigned long long>(release.access.done_cycle));
  return release;
}

// One window per channel and round, channel c opening c cycles after
// channel 0, so that the results of a round reach the record path in sixteen
// consecutive cycles
constexpr unsigned kRoundCycles = 96;
constexpr unsigned kRounds = 12;

as::Program staggered_program(unsigned channel) {
  as::Program p;
  p << as::li(1, kRounds) << as::advance(100 + channel) << as::play(kWaveReadout, 0x4000)
    << as::advance(kWindowOffset);
  p.label("round") << as::acquire(channel & 15, 48, 0, 0) << as::advance(kRoundCycles);
  p.emit(as::dbnz(1, 0), "round");
  p << as::halt();
  return p;
}

// Collects the model's results as they are made
class ResultLog {
 public:
  explicit ResultLog(Harness& tb) : tb_(tb) { tb.model.take_results(); }
  const std::vector<model::Result>& results() {
    for (const model::Result& result : tb_.model.take_results()) results_.push_back(result);
    return results_;
  }

 private:
  Harness& tb_;
  std::vector<model::Result> results_;
};

bool same_window(const ResultRecord& record, const model::Result& result) {
  constexpr uint64_t kOpenMask = (uint64_t{1} << 40) - 1;
  return record.type == RECORD_RESULT && record.channel == result.channel && record.serial == result.serial &&
         record.open_time == (result.open_time & kOpenMask);
}

// Raw capture entry of one converter cycle, words 0 to 2
std::array<uint32_t, 3> raw_words(const AdcCycle& adc) {
  std::array<uint32_t, 3> words{};
  if (!adc.valid) return words;
  auto put = [&](unsigned lsb, unsigned width, uint32_t value) {
    for (unsigned bit = 0; bit < width; ++bit) {
      if ((value >> bit) & 1) words[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
    }
  };
  for (unsigned k = 0; k < 6; ++k) {
    put(12 * k, 12, static_cast<uint32_t>(adc.sample[k]) & 0xfff);
    put(72 + k, 1, (adc.overrange >> k) & 1);
  }
  return words;
}

uint32_t capture_reg(uint32_t offset) { return KRK_WIN_CAPTURE + offset; }

}  // namespace

// DMA software reset released while the results of a round reach the
// record path one per cycle
KRK_TEST(dma_reset_record_after, true) {
  tb.set_watchdog(300000);
  tb.axil.set_stall(0.0);
  setup_record_channels(tb, kChannelMask, kWindowMin);
  align(tb);
  RingReader ring(tb);
  RingSetup setup;
  setup.size = 1u << 20;
  ring.watch(setup);
  AxiMemory& memory = tb.dma_memory;
  memory.set_stall(0.2, 0.3);
  memory.set_response_delay(20, 40);

  for (unsigned s = 0; s < kSequencers; ++s) tb.load_program(s, staggered_program(s).words());
  ResultLog log(tb);
  uint64_t start_ts = start(tb, kSequencerMask, 200);
  auto round_arrival = [&](unsigned round) {
    uint64_t last_sample = start_ts + 100 + kWindowOffset + uint64_t{kRoundCycles} * round + 47;
    return tb.cycle_of_ts(last_sample) + kRecordIn;
  };

  // Assert the reset once the records of round 3 are in, with bursts
  // outstanding behind slow responses
  tb.wait_until([&] { return tb.cycle() >= round_arrival(3) + 20; }, 4000, "round 3");
  tb.progress("DMA software reset with %u bursts outstanding", memory.outstanding());
  ring.control(true, true);
  uint64_t held_from = tb.last_write_accept() + kFirstClear;
  tb.wait_until([&] { return memory.idle(); }, 4000, "the started bursts to finish");
  ring.wait_not_busy(4000);
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_HEAD, 0, 0xffffffff, "HEAD in the software reset");
  ring.restart();

  // Every record of the ring after the release, in ring order
  std::vector<ResultRecord> after;
  ring.on_record([&after](const std::array<uint32_t, 4>& words) { after.push_back(decode_result(words.data())); });

  // Release so that channel 8 of round 7 arrives in the first cycle
  constexpr unsigned kReleaseRound = 7;
  constexpr unsigned kChannelAtRelease = 8;
  uint64_t target = round_arrival(kReleaseRound) + kChannelAtRelease - kFirstClear;
  tb.check(tb.cycle() < target, "the software reset is still busy at the release cycle %llu",
           static_cast<unsigned long long>(target));
  while (tb.cycle() < target) tb.tick();
  memory.set_stall(0.2, 0.2);
  memory.set_response_delay(0, 24);
  Release release = release_with_read(tb, KRK_WIN_DMA + KRK_DMA_CTRL, KRK_DMA_CTRL_ENABLE, KRK_WIN_DMA + KRK_DMA_HEAD);
  ring.note_control(true, false);
  tb.check(release.access.resp == Resp::Okay && release.access.data == 0,
           "HEAD read behind the release: %s %u, expected OKAY 0", resp_name(release.access.resp),
           release.access.data);

  // Let the last round reach the ring
  wait_stopped(tb, kSequencerMask, 4 * kRounds * kRoundCycles);
  tb.wait_until([&] { return memory.idle(); }, 4000, "the last bursts");
  tb.tick(600);
  ring.poll(false);

  // Records that arrived while the bit was set are counted, and the one of
  // the first cycle after it is on the ring with the rest
  const std::vector<model::Result>& results = log.results();
  unsigned held = 0;
  unsigned at_first = 0;
  unsigned misplaced = 0;
  unsigned missing = 0;
  for (const model::Result& result : results) {
    uint64_t arrival = result.cycle + 1;
    bool on_ring = std::any_of(after.begin(), after.end(), [&](const ResultRecord& r) { return same_window(r, result); });
    if (arrival >= held_from && arrival < release.first) {
      ++held;
      if (on_ring && ++misplaced <= 4) {
        tb.fail("result %s arrived in cycle %llu, in the software reset, and is on the ring", result.str().c_str(),
                static_cast<unsigned long long>(arrival));
      }
    } else if (arrival >= release.first) {
      at_first += arrival == release.first;
      if (!on_ring && ++missing <= 4) {
        tb.fail("result %s arrived in cycle %llu, %llu cycles after the release, and is not on the ring",
                result.str().c_str(), static_cast<unsigned long long>(arrival),
                static_cast<unsigned long long>(arrival - release.first));
      }
    }
  }
  tb.check(at_first == 1, "%u results reached the record path in the first cycle after the release, expected 1",
           at_first);
  tb.check(!after.empty() && after.front().type == RECORD_RESULT, "no result at index 0 after the release");
  uint32_t drops = tb.read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT);
  tb.check(drops == held, "DROP_COUNT %u, expected the %u results that arrived in cycles %llu to %llu", drops, held,
           static_cast<unsigned long long>(held_from), static_cast<unsigned long long>(release.first - 1));
  tb.progress("%u results arrived in the software reset, %zu records on the ring after it, DROP_COUNT %u", held,
              after.size(), drops);

  model::RecordModel::Rules rules;
  ring.check("DMA software reset", rules);
  ring.check_registers("after the DMA software reset");
  check_errors(tb, "DMA software reset");
}

// Sequencer software reset with its window integrating and its triggers
// queued, released with an access to it right behind
KRK_TEST(seq_reset_release, true) {
  tb.set_watchdog(120000);
  setup_readout(tb, 0);
  align(tb);
  as::Program periodic;
  as::Play every;
  every.wave = 0x155;
  every.amplitude = 0x1234;
  every.id = 1;
  every.period_reg = 2;
  periodic << as::li(2, 200) << as::advance(100) << as::play(every) << as::play(kWaveReadout, 0x4000, 0, 550)
           << as::acquire(4, kWindowLength, 0, 550 + kWindowOffset) << as::advance(2000) << as::halt();
  as::Program player;
  player << as::li(1, 60) << as::advance(100);
  player.label("loop") << as::play(kWaveMark, 0x0777, 1, 3) << as::frame_add(1, 0x0101) << as::advance(50, 1);
  player.emit(as::dbnz(1, 0), "loop");
  player << as::halt();
  tb.load_program(0, periodic.words());
  tb.load_program(1, player.words());

  // Reset sequencer 0 while its window integrates
  uint32_t results = tb.result_count(0);
  uint64_t start_ts = start(tb, 0x3);
  tb.run_until_ts(start_ts + 100 + 550 + kWindowOffset + 40);
  tb.progress("sequencer software reset in mid-window");
  tb.write(krk_seq_reg(0, KRK_SQ_CTRL), KRK_SQ_CTRL_SOFT_RESET);
  tb.expect_read(krk_seq_reg(0, KRK_SQ_STATUS), KRK_SEQ_RESET, 0x7, "STATUS in the software reset");
  uint32_t data = 0;
  tb.expect_resp(tb.read_resp(KRK_IMEM_ADDR(0, 1), &data), Resp::Slverr, "instruction read in the software reset");
  tb.tick(300);
  tb.check(tb.result_count(0) == results + 1, "window in flight gave %u results, expected 1",
           tb.result_count(0) - results);

  // Instruction read right behind the release
  tb.axil.set_stall(0.0);
  Release first = release_with_read(tb, krk_seq_reg(0, KRK_SQ_CTRL), 0, KRK_IMEM_ADDR(0, 1));
  tb.check(first.access.resp == Resp::Okay && first.access.data == static_cast<uint32_t>(periodic.words()[1]),
           "instruction read behind the release: %s 0x%08x, expected OKAY 0x%08x", resp_name(first.access.resp),
           first.access.data, static_cast<uint32_t>(periodic.words()[1]));
  check_sequencer(tb, 0, "after the first release");

  // STATUS read right behind a second release, with sequencer 1 still
  // playing
  tb.write(krk_seq_reg(0, KRK_SQ_CTRL), KRK_SQ_CTRL_SOFT_RESET);
  tb.tick(40);
  tb.axil.set_stall(0.0);
  Release second = release_with_read(tb, krk_seq_reg(0, KRK_SQ_CTRL), 0, krk_seq_reg(0, KRK_SQ_STATUS));
  tb.check(second.access.resp == Resp::Okay && (second.access.data & KRK_SQ_STATUS_STATE_MASK) == KRK_SEQ_IDLE,
           "STATUS read behind the release: %s state %u, expected OKAY and idle", resp_name(second.access.resp),
           second.access.data & KRK_SQ_STATUS_STATE_MASK);
  tb.axil.set_stall(0.3);
  tb.check(tb.sequencer_state(1) == KRK_SEQ_RUNNING, "sequencer 1 stopped during the software resets of 0");

  // The released sequencer runs a measurement loop clean
  tb.progress("active reset after the software resets");
  tb.qubits.set_state(0, 1);
  tb.load_program(0, reset_loop(2).words());
  start(tb, 1);
  wait_stopped(tb, 0x3, 20000);
  settle(tb, 100);
  tb.check(tb.qubits.state(0) == 0, "after the software resets: qubit ends in state %u", tb.qubits.state(0));
  check_sequencer(tb, 0, "after the software resets");
  check_sequencer(tb, 1, "neighbour of the software resets");
  check_last_result(tb, 0, "after the software resets");
  check_result_count(tb, 0);
  check_errors(tb, "sequencer software resets");
}

// Capture software reset in mid-capture, released with a data window read
// and a STATUS read right behind
KRK_TEST(capture_reset_release, true) {
  tb.set_watchdog(120000);
  setup_readout(tb, 0);
  align(tb);
  tb.converter.set_recording(true);
  tb.qubits.set_state(0, 1);
  tb.load_program(0, reset_loop(6).words());
  start(tb, 1);

  // Raw capture of feedline 0 while the loop measures on it
  uint32_t source = 0;
  tb.write(capture_reg(KRK_CAP_CTRL), source);
  tb.write(capture_reg(KRK_CAP_CTRL), source | KRK_CAP_CTRL_START);
  uint64_t start_time = tb.read(capture_reg(KRK_CAP_START_TIME_LO));
  start_time |= uint64_t{tb.read(capture_reg(KRK_CAP_START_TIME_HI))} << 32;
  uint64_t start_cycle = tb.cycle_of_ts(start_time);
  tb.wait_until([&] { return tb.read(capture_reg(KRK_CAP_COUNT)) >= 300; }, 3000, "COUNT to reach 300");
  tb.progress("capture software reset in mid-capture, entry 0 holds port cycle %llu",
              static_cast<unsigned long long>(start_cycle));
  tb.write(capture_reg(KRK_CAP_CTRL), source | KRK_CAP_CTRL_SOFT_RESET);
  tb.expect_read(capture_reg(KRK_CAP_STATUS), 0, 0xffffffff, "STATUS in the software reset");
  tb.expect_read(capture_reg(KRK_CAP_COUNT), 0, 0xffffffff, "COUNT in the software reset");
  uint32_t data = 0;
  tb.expect_resp(tb.read_resp(KRK_CAPTURE_ADDR(0, 0), &data), Resp::Slverr, "data read in the software reset");
  tb.tick(100);

  // Entry 0 read right behind the release
  const auto& history = tb.converter.history();
  uint64_t first_recorded = tb.converter.history_first_cycle();
  std::array<uint32_t, 3> expected{};
  if (start_cycle >= first_recorded && start_cycle - first_recorded < history.size()) {
    expected = raw_words(history[start_cycle - first_recorded][0]);
  } else {
    tb.fail("port cycle %llu of entry 0 was not recorded", static_cast<unsigned long long>(start_cycle));
  }
  tb.axil.set_stall(0.0);
  Release entry = release_with_read(tb, capture_reg(KRK_CAP_CTRL), source, KRK_CAPTURE_ADDR(0, 0));
  tb.check(entry.access.resp == Resp::Okay && entry.access.data == expected[0],
           "entry 0 read behind the release: %s 0x%08x, expected OKAY 0x%08x", resp_name(entry.access.resp),
           entry.access.data, expected[0]);

  // STATUS read right behind a second release
  tb.write(capture_reg(KRK_CAP_CTRL), source | KRK_CAP_CTRL_SOFT_RESET);
  tb.tick(20);
  tb.axil.set_stall(0.0);
  Release status = release_with_read(tb, capture_reg(KRK_CAP_CTRL), source, capture_reg(KRK_CAP_STATUS));
  tb.check(status.access.resp == Resp::Okay && status.access.data == 0,
           "STATUS read behind the release: %s 0x%x, expected OKAY 0", resp_name(status.access.resp),
           status.access.data);
  tb.axil.set_stall(0.3);
  for (unsigned w = 0; w < 3; ++w) {
    tb.expect_read(KRK_CAPTURE_ADDR(0, w), expected[w], 0xffffffff, "entry 0 after the software resets");
  }

  // A new capture runs to done after the resets
  tb.write(capture_reg(KRK_CAP_CTRL), source | KRK_CAP_CTRL_START);
  tb.wait_until([&] { return (tb.read(capture_reg(KRK_CAP_STATUS)) & KRK_CAP_STATUS_DONE) != 0; }, 6000,
                "the capture after the software resets");
  tb.expect_read(capture_reg(KRK_CAP_COUNT), KRK_CAP_ENTRIES, 0xffffffff, "COUNT after done");
  uint64_t again_time = tb.read(capture_reg(KRK_CAP_START_TIME_LO));
  again_time |= uint64_t{tb.read(capture_reg(KRK_CAP_START_TIME_HI))} << 32;
  uint64_t again_cycle = tb.cycle_of_ts(again_time);
  for (unsigned n : {0u, 1u, 777u, KRK_CAP_ENTRIES - 1}) {
    std::array<uint32_t, 3> words = raw_words(history[again_cycle + n - first_recorded][0]);
    for (unsigned w = 0; w < 3; ++w) {
      tb.expect_read(KRK_CAPTURE_ADDR(n, w), words[w], 0xffffffff, "entry " + std::to_string(n) + " of the new capture");
    }
  }

  wait_stopped(tb, 1, 20000);
  settle(tb, 100);
  tb.check(tb.qubits.state(0) == 0, "capture resets: qubit ends in state %u", tb.qubits.state(0));
  check_sequencer(tb, 0, "capture resets");
  check_result_count(tb, 0);
  check_errors(tb, "capture resets");
}

}  // namespace krk::tests
