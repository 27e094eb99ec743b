// Link transmitter drops in a burst of results ahead of a window

#include <map>

#include "../ring.h"
#include "two_chip.h"

namespace krk::tests {
namespace {

constexpr unsigned kRefused = 6;
constexpr unsigned kBadLength = 1;
constexpr unsigned kRefusedSpacing = 4;
constexpr unsigned kCleanSerial = 9;
constexpr unsigned kRoundGap = 500;
constexpr unsigned kWaitTimeout = 150;
constexpr unsigned kDefaultState = 3;

// Second window, after the last refused deadline
constexpr unsigned kSecondSerial = kRefused + 1;
constexpr unsigned kSecondDelay = 29;
constexpr unsigned kLastSampleGap = 7;
constexpr unsigned kSecondLength = kWindowLength + kLastSampleGap - kSecondDelay;

// Channels that drop, each with the lag of its windows and the cycle within
// each four of its refused deadlines, so that no two refusals are taken in
// one cycle
struct DropChannel {
  unsigned channel;
  unsigned lag;
  unsigned slot;
};
constexpr DropChannel kDropChannels[] = {{0, 0, 0}, {5, 0, 1}, {10, 1, 3}};

// Full chip: a window on context A, six refused acquires held behind it and
// a window on context B whose last sample comes seven cycles after the
// first's. The second window is due when the first result leaves, so the
// refused results follow it one per cycle and the channel yields eight
// results in eight cycles. One clean window follows.
as::Program burst_program(const DropChannel& drop) {
  as::Program p;
  p << as::advance(100) << as::play(kWaveReadout, 0x4000) << as::acquire(0, kWindowLength, 0, kWindowOffset + drop.lag);
  for (unsigned k = 1; k <= kRefused; ++k) {
    p << as::acquire(k, kBadLength, 0, kWindowOffset + kRefusedSpacing * k + drop.slot);
  }
  p << as::acquire(kSecondSerial, kSecondLength, 0, kWindowOffset + drop.lag + kSecondDelay);
  p << as::advance(kRoundGap) << as::play(kWaveReadout, 0x4000)
    << as::acquire(kCleanSerial, kWindowLength, 0, kWindowOffset + drop.lag) << as::halt();
  return p;
}

// Drive-only chip: four remote serials of one channel from first, each
// waited for into r1 to r4, and for the first sequencer of a channel the
// clean window into r5
as::Program remote_program(unsigned channel, unsigned first, bool clean) {
  as::Program p;
  p << as::advance(100);
  for (unsigned slot = 0; slot < 4; ++slot) p << as::arm(slot, as::REMOTE, channel, first + slot, kWindowOffset);
  p << as::advance(kWindowOffset + kWindowLength);
  for (unsigned slot = 0; slot < 4; ++slot) p << as::wait(slot, slot + 1, kDefaultState, kWaitTimeout);
  if (clean) {
    p << as::advance(kRoundGap - kWindowOffset - kWindowLength)
      << as::arm(0, as::REMOTE, channel, kCleanSerial, kWindowOffset) << as::advance(kWindowOffset + kWindowLength)
      << as::wait(0, 5, kDefaultState, kWaitTimeout);
  }
  p << as::halt();
  return p;
}

// Error records of one source in a chip's ring, in ring order
std::vector<ErrorRecord> ring_records(Harness& chip, unsigned source) {
  std::vector<ErrorRecord> found;
  for (const Beat& beat : chip.dma_memory.records()) {
    if (((beat[3] >> 28) & 7) != RECORD_ERROR) continue;
    ErrorRecord record = decode_error(beat.data());
    if (record.source == source) found.push_back(record);
  }
  return found;
}

}  // namespace

KRK_TWO_CHIP_TEST(link_tx_drop) {
  Harness& full = tb;
  Harness& drive = tb.peer();
  tb.set_watchdog(200000);
  RingReader ring(full);
  RingReader drive_ring(drive);
  uint32_t full_mask = 0;
  uint32_t drive_mask = 0;
  std::map<unsigned, unsigned> states;
  for (const DropChannel& drop : kDropChannels) {
    setup_readout(full, drop.channel);
    states[drop.channel] = (full.rng()() >> 11) & 1;
    full.qubits.set_state(drop.channel, states[drop.channel]);
    full_mask |= 1u << drop.channel;
  }
  align_both(full);
  enable_link(full, full_mask);
  RingSetup setup;
  setup.size = 256;
  ring.setup(setup);
  drive_ring.setup(setup);
  full.model.take_errors();
  full.model.take_results();

  // Programs, two drive-only sequencers per dropping channel
  unsigned sequencer = 0;
  std::map<unsigned, unsigned> first_sequencer;
  for (const DropChannel& drop : kDropChannels) {
    full.load_program(drop.channel, burst_program(drop).words());
    full.write(krk_seq_reg(drop.channel, KRK_SQ_START_PC), 0);
    first_sequencer[drop.channel] = sequencer;
    for (unsigned half = 0; half < 2; ++half, ++sequencer) {
      drive.load_program(sequencer, remote_program(drop.channel, 4 * half, half == 0).words());
      drive.write(krk_seq_reg(sequencer, KRK_SQ_START_PC), 0);
      drive_mask |= 1u << sequencer;
    }
  }
  size_t first_packet = full.link.sent().size();
  start_both(full, full_mask, drive_mask);
  uint64_t limit = full.cycle() + 4000;
  while (full.cycle() < limit) {
    ring.run(25);
    drive_ring.run(25);
    bool stopped = true;
    for (unsigned s = 0; s < kSequencers; ++s) {
      unsigned state = ((full_mask >> s) & 1) ? full.model.sequencer(s).state : 0;
      unsigned remote = ((drive_mask >> s) & 1) ? drive.model.sequencer(s).state : 0;
      stopped &= state != KRK_SEQ_RUNNING && state != KRK_SEQ_WAITING;
      stopped &= remote != KRK_SEQ_RUNNING && remote != KRK_SEQ_WAITING;
    }
    if (stopped) break;
  }
  wait_both_stopped(full, full_mask, drive_mask, 4000);
  ring.drain(400, 20000);
  drive_ring.drain(400, 20000);

  // Check that the model knows each burst to the cycle, eight results of a
  // channel in eight consecutive cycles
  std::map<unsigned, std::vector<model::Result>> bursts;
  for (const model::Result& result : full.model.take_results()) {
    if (result.serial <= kSecondSerial) bursts[result.channel].push_back(result);
  }
  for (const DropChannel& drop : kDropChannels) {
    const std::vector<model::Result>& burst = bursts[drop.channel];
    bool consecutive = burst.size() == kSecondSerial + 1;
    for (size_t n = 0; consecutive && n < burst.size(); ++n) {
      consecutive = burst[n].cycle == burst[n].cycle_last && burst[n].cycle == burst[0].cycle + n;
    }
    full.check(consecutive, "channel %u: the model does not predict %u results in consecutive cycles", drop.channel,
               kSecondSerial + 1);
    if (!burst.empty()) {
      full.progress("channel %u: %zu results leave the discriminator from cycle %llu", drop.channel, burst.size(),
                    static_cast<unsigned long long>(burst[0].cycle));
    }
  }

  // What the transmitter sent: every sequence number once, in order, each
  // result of a channel at most once, and its drops in the headers
  const std::vector<SentPacket>& sent = full.link.sent();
  std::map<unsigned, std::map<unsigned, model::LinkEntry>> delivered;
  unsigned header_drops = 0;
  unsigned drop_headers = 0;
  for (size_t n = first_packet; n < sent.size(); ++n) {
    header_drops += sent[n].drops;
    drop_headers += sent[n].drops != 0;
    full.check(sent[n].sequence == static_cast<uint16_t>(sent[first_packet].sequence + (n - first_packet)),
               "packet %zu carries sequence number %u after %u", n, sent[n].sequence,
               n > first_packet ? sent[n - 1].sequence : 0u);
    for (uint32_t word : sent[n].entries) {
      model::LinkEntry entry = model::LinkEntry::decode(word);
      full.check(!delivered[entry.channel].count(entry.serial), "channel %u serial %u sent twice", entry.channel,
                 entry.serial);
      delivered[entry.channel][entry.serial] = entry;
    }
  }

  // Dropped results end their remote wait by timeout with link_gap, because
  // the next header reports the drop, and the others arrive
  unsigned dropped = 0;
  for (const DropChannel& drop : kDropChannels) {
    std::string missing;
    for (unsigned serial = 0; serial <= kSecondSerial; ++serial) {
      unsigned s = first_sequencer[drop.channel] + serial / 4;
      uint32_t word = read_reg(drive, s, serial % 4 + 1);
      auto found = delivered[drop.channel].find(serial);
      uint32_t expected = kDefaultState | ((FLAG_TIMEOUT | FLAG_LINK_GAP) << 2);
      if (found == delivered[drop.channel].end()) {
        ++dropped;
        missing += " " + std::to_string(serial);
      } else {
        expected = remote_word(found->second.state, model::entry_to_result_flags(found->second.flags));
      }
      full.check(word == expected, "channel %u serial %u: remote wait gave 0x%x, expected 0x%x", drop.channel,
                 serial, word, expected);
    }
    uint32_t clean = read_reg(drive, first_sequencer[drop.channel], 5);
    full.check(clean == remote_word(states[drop.channel]),
               "channel %u clean window: remote wait gave 0x%x, expected 0x%x", drop.channel, clean,
               remote_word(states[drop.channel]));
    full.progress("channel %u: serials%s dropped at the transmitter", drop.channel,
                  missing.empty() ? " none" : missing.c_str());
  }
  full.check(dropped > 0, "no result was dropped, so the burst did not fill a transmitter queue");

  // TX_DROP_COUNT, the drop records in the ring and the LINK cause
  uint32_t drop_count = full.read(link_reg(KRK_LK_TX_DROP_COUNT));
  full.check(drop_count == dropped, "TX_DROP_COUNT %u, %u results missing from the packets", drop_count, dropped);
  std::vector<model::ExpectedError> expected_records;
  for (const model::ExpectedError& record : full.model.take_errors()) {
    if (record.source == SOURCE_LINK_TX) expected_records.push_back(record);
  }
  std::vector<ErrorRecord> records = ring_records(full, SOURCE_LINK_TX);
  full.check(records.size() == expected_records.size(), "%zu drop records in the ring, the model expects %zu",
             records.size(), expected_records.size());
  unsigned recorded = 0;
  for (size_t n = 0; n < std::min(records.size(), expected_records.size()); ++n) {
    const ErrorRecord& record = records[n];
    uint32_t mask = static_cast<uint32_t>(record.detail & 0xffffffff);
    full.check(record.cause == CAUSE_LINK_TX_DROP && mask == expected_records[n].detail,
               "drop record %zu: %s, expected cause 0x%02x mask 0x%04llx", n, record.str().c_str(),
               CAUSE_LINK_TX_DROP, static_cast<unsigned long long>(expected_records[n].detail));
    full.check((mask & ~full_mask) == 0 && mask != 0, "drop record %zu names channels 0x%04x", n, mask);
    uint64_t raised = full.model.ts_at(expected_records[n].cycle);
    full.check(record.timestamp == raised, "drop record %zu carries timestamp %llu, raised in the cycle of %llu", n,
               static_cast<unsigned long long>(record.timestamp), static_cast<unsigned long long>(raised));
    recorded += __builtin_popcount(mask);
    full.progress("drop record %zu: cause 0x%02x, channels 0x%04x, timestamp %llu", n, record.cause, mask,
                  static_cast<unsigned long long>(record.timestamp));
  }
  full.check(recorded == drop_count, "drop records name %u results, TX_DROP_COUNT %u", recorded, drop_count);
  uint32_t irq = full.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  full.check(irq & KRK_IRQ_LINK, "LINK cause not raised by the drops (IRQ_STATUS 0x%03x)", irq);

  // The ring against the model. Eight results of three channels in eight
  // cycles overrun the local staging of the record path, which may drop
  // results as long as it counts them.
  model::RecordModel::Rules rules;
  rules.ring_may_fill = true;
  model::RecordModel::Counts counts = ring.check("transmitter drop", rules);
  uint32_t record_drops = full.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
  full.check(counts.local_missing == record_drops, "%llu local results missing from the ring, RECORD_DROP_COUNT %u",
             static_cast<unsigned long long>(counts.local_missing), record_drops);
  full.check(counts.error_missing == 0 && counts.unexpected == 0, "%llu error records missing, %llu unexpected records",
             static_cast<unsigned long long>(counts.error_missing), static_cast<unsigned long long>(counts.unexpected));
  full.expect_read(KRK_WIN_DMA + KRK_DMA_DROP_COUNT, 0, 0xffffffff, "DROP_COUNT");

  // Every drop in exactly one header, and each header with drops a gap at
  // the receiver with its record on the drive-only chip's ring
  uint32_t expected_headers = full.model.link_counters().drop_headers;
  full.check(header_drops == drop_count, "headers carry %u drops, TX_DROP_COUNT %u", header_drops, drop_count);
  full.check(drop_headers == expected_headers, "%u headers carry drops, the model expects %u", drop_headers,
             expected_headers);
  uint32_t gaps = drive.read(link_reg(KRK_LK_RX_GAP_COUNT));
  full.check(gaps == expected_headers, "RX_GAP_COUNT %u after transmitter drops, expected %u", gaps,
             expected_headers);
  std::vector<ErrorRecord> gap_records = ring_records(drive, SOURCE_LINK_RX);
  full.check(gap_records.size() == expected_headers, "%zu link records on the drive-only ring, expected %u gaps",
             gap_records.size(), expected_headers);
  for (const ErrorRecord& record : gap_records) {
    unsigned expected_sequence = (record.detail >> 16) & 0xffff;
    unsigned received = record.detail & 0xffff;
    full.check(record.cause == CAUSE_LINK_GAP && expected_sequence == received,
               "drive-only ring: %s, expected a gap record without a skipped sequence number", record.str().c_str());
  }
  uint32_t drive_irq = drive.read(KRK_WIN_GLOBAL + KRK_IRQ_STATUS);
  full.check(drive_irq & KRK_IRQ_LINK, "LINK cause not raised by the gaps (IRQ_STATUS 0x%03x)", drive_irq);
  model::RecordModel::Rules drive_rules;
  model::RecordModel::Counts drive_counts = drive_ring.check("drive-only ring", drive_rules);
  full.check(drive_counts.error_matched == expected_headers && drive_counts.error_missing == 0,
             "drive-only ring: %llu error records matched and %llu missing, expected %u",
             static_cast<unsigned long long>(drive_counts.error_matched),
             static_cast<unsigned long long>(drive_counts.error_missing), expected_headers);
  full.progress("%u headers reported %u drops, %u gaps counted at the receiver", drop_headers, header_drops, gaps);

  // The rest against the models
  check_transmitter(full, "transmitter drop");
  check_receiver(drive, "transmitter drop");
  for (unsigned s = 0; s < kSequencers; ++s) {
    if ((drive_mask >> s) & 1) check_drive_sequencer(drive, s, "transmitter drop");
  }
  for (const DropChannel& drop : kDropChannels) check_result_count(full, drop.channel);
  check_errors(full, "full chip");
  check_errors(drive, "drive-only chip");
  full.progress("%u results dropped in %zu records, %zu packets with consecutive sequence numbers", drop_count,
                records.size(), sent.size() - first_packet);
}

}  // namespace krk::tests
