// Robustness soak across the link

#include <algorithm>
#include <array>

#include "../ring.h"
#include "two_chip.h"

namespace krk::tests {
namespace {

// A period that is no near multiple of the round, so that expected edges
// move across the rounds and some land clear of every window
constexpr uint32_t kSyncPeriod = 1600;
constexpr unsigned kSyncWidth = 4;
constexpr unsigned kFrozenRun = 32;
constexpr unsigned kRoundGap = 200;
constexpr uint32_t kRoundCycles = kRoundGap + kWindowOffset + kWindowLength;
constexpr unsigned kStagger = 4;
constexpr unsigned kLocalTimeout = 80;
constexpr unsigned kRemoteTimeout = 100;
constexpr unsigned kDecisionOffset = 160;
constexpr double kLinkFaultRate = 1e-3;
constexpr uint32_t kNoTrap = 0xffffffffu;
constexpr uint32_t kFlagBits = 0x3ffu << 2;

// Eight channels share a feedline and read out within a few cycles of each
// other, so each tone stays at an eighth of full scale
constexpr double kAmplitude = 200.0;

// Decision marks, one per round on every sequencer. kWaveFlip stands for
// an X on a qubit whose flips the other chip owns.
constexpr unsigned kWaveFlagged = 0x2c0;
constexpr unsigned kWaveKeep = 0x2c1;
constexpr unsigned kWaveFlip = 0x2c2;

struct SoakTwoConfig {
  unsigned rounds = 60;
  unsigned broken_per_chip = 2;
  uint64_t min_packets = 0;
  FeedlineFaultRates feedline;
  double glitch_rate = 5e-4;
};

// Registers of the round loop
enum : unsigned {
  kWord = 1,
  kFlagsSeen = 2,
  kFlagged = 3,
  kClean = 4,
  kFlips = 5,
  kRoundsLeft = 6,
  kTrapRound = 7,
  kRound = 8,
  kTemp = 9,
  kTimeouts = 10,
  kGaps = 11,
};

// Sequencers 0 to 7 finish their windows four cycles apart and the rest in
// pairs, so that the link carries packets of one and of two results
unsigned stagger(unsigned sequencer) { return kStagger * (sequencer < 8 ? sequencer : 8 + (sequencer - 8) / 2); }

// The full chip flips the even qubits and the drive-only chip the odd ones
bool owns_flips(const Harness& chip, unsigned qubit) { return chip.full() == ((qubit & 1) == 0); }

// One round: measure (full chip) or take the remote result of the same
// window (drive-only chip), then decide. A word with any flag other than
// remote gets a flagged mark, a clean state 1 a flip and any other clean
// state a keep mark. The trap is reached only in the round that kTrapRound
// names.
as::Program round_program(const Harness& chip, unsigned sequencer, unsigned rounds) {
  bool remote = !chip.full();
  uint32_t flag_mask = remote ? kFlagBits & ~(FLAG_REMOTE << 2) : kFlagBits;
  as::Program p;
  p << as::li(kRoundsLeft, rounds) << as::li(kRound, 0) << as::li(kFlagsSeen, 0) << as::li(kFlagged, 0)
    << as::li(kClean, 0) << as::li(kFlips, 0) << as::li(kTimeouts, 0) << as::li(kGaps, 0);
  if (stagger(sequencer) > 0) p << as::advance(stagger(sequencer));

  // Readout or remote request
  p.label("loop") << as::advance(kRoundGap);
  if (remote) {
    p << as::arm(0, as::REMOTE, sequencer, sequencer, kWindowOffset);
  } else {
    p << as::play(kWaveReadout, 0x4000) << as::acquire(sequencer, kWindowLength, 0, kWindowOffset, true, 0);
  }
  p.emit(as::branch(as::EQ, kRound, kTrapRound, 0), "trap");
  p << as::advance(kWindowOffset + kWindowLength) << as::wait(0, kWord, 3, remote ? kRemoteTimeout : kLocalTimeout)
    << as::alui(as::ADD, kRound, kRound, 1);

  // Count timeouts and gaps from the word
  p << as::alui(as::AND, kTemp, kWord, FLAG_TIMEOUT << 2) << as::alui(as::SHR, kTemp, kTemp, 10)
    << as::alu(as::ADD, kTimeouts, kTimeouts, kTemp);
  p << as::alui(as::AND, kTemp, kWord, FLAG_LINK_GAP << 2) << as::alui(as::SHR, kTemp, kTemp, 11)
    << as::alu(as::ADD, kGaps, kGaps, kTemp);

  // Decide
  p.emit(as::branch(as::MASK_NE, kWord, 0, 0, flag_mask, 0), "flagged");
  p << as::alui(as::ADD, kClean, kClean, 1);
  p.emit(as::branch_mask(false, kWord, 3, 1, 0), "keep");
  p << as::alui(as::ADD, kFlips, kFlips, 1)
    << as::play(owns_flips(chip, sequencer) ? kWaveX : kWaveFlip, 0x7fff, 0, kDecisionOffset);
  p.emit(as::jump(0), "next");
  p.label("keep") << as::play(kWaveKeep, 0x100, 0, kDecisionOffset);
  p.emit(as::jump(0), "next");
  p.label("flagged") << as::alu(as::OR, kFlagsSeen, kFlagsSeen, kWord) << as::alui(as::ADD, kFlagged, kFlagged, 1)
                     << as::play(kWaveFlagged, 0x100, 0, kDecisionOffset);
  p.label("next");
  p.emit(as::dbnz(kRoundsLeft, 0), "loop");
  p << as::halt();
  p.label("trap") << as::nop();
  return p;
}

// Loads the round program on every sequencer of a chip and breaks a few
// of them in a drawn round; returns the mask of the broken ones
uint32_t load_programs(Harness& chip, const SoakTwoConfig& config) {
  std::vector<unsigned> order(kSequencers);
  for (unsigned s = 0; s < kSequencers; ++s) order[s] = s;
  std::shuffle(order.begin(), order.end(), chip.rng());
  uint32_t broken_mask = 0;
  for (unsigned n = 0; n < config.broken_per_chip; ++n) broken_mask |= 1u << order[n];

  for (unsigned s = 0; s < kSequencers; ++s) {
    as::Program program = round_program(chip, s, config.rounds);
    chip.load_program(s, program.words());
    uint32_t trap_round = kNoTrap;
    if ((broken_mask >> s) & 1) {
      trap_round = 1 + static_cast<uint32_t>(chip.rng()() % (config.rounds - 1));
      unsigned trap = static_cast<unsigned>(program.size() - 1);
      if (s & 1) {
        chip.write(krk_seq_reg(s, KRK_SQ_PARITY_INJECT), 1);
        chip.write_instruction(s, trap, as::nop());
        chip.write(krk_seq_reg(s, KRK_SQ_PARITY_INJECT), 0);
      } else {
        chip.write_instruction(s, trap, as::opcode(0x3f));
      }
      chip.progress("sequencer %u breaks in round %u with %s", s, trap_round,
                    (s & 1) ? "a parity error" : "an illegal opcode");
    }
    chip.write(krk_seq_reg(s, KRK_SQ_REG(kTrapRound)), trap_round);

    // Late decisions fire flagged, so that every round leaves one mark
    set_late_fire(chip, s, true);
  }
  return broken_mask;
}

// A local result with the flags its bad input owes it
struct Round {
  model::Result result;
  uint32_t owed = 0;
};

// A result entry as it crossed the link channel
struct Crossing {
  uint32_t open_low = 0;
  LinkFault::Kind fault = LinkFault::None;
  unsigned packet = 0;
};

bool is_decision(const Trigger& trigger) {
  return trigger.wave == kWaveFlagged || trigger.wave == kWaveKeep || trigger.wave == kWaveFlip ||
         trigger.wave == kWaveX;
}

// Decision marks of one port, in firing order
std::vector<Trigger> decisions(const Harness& chip, unsigned port) {
  std::vector<Trigger> out;
  for (const Trigger& trigger : chip.wavegen.triggers()) {
    if (trigger.port == port && is_decision(trigger)) out.push_back(trigger);
  }
  return out;
}

// The crossing of a local result, matched on the low bits of its opening
// time, or null when no packet carried it
const Crossing* find_crossing(const std::vector<Crossing>& crossings, size_t* next, const model::Result& result) {
  for (size_t n = *next; n < crossings.size(); ++n) {
    uint32_t distance = (crossings[n].open_low - static_cast<uint32_t>(result.open_time)) & model::kLinkTimeMask;
    if (distance <= result.open_time_slack || model::kLinkTimeMask + 1 - distance <= result.open_time_slack) {
      *next = n + 1;
      return &crossings[n];
    }
  }
  return nullptr;
}

void run_soak_two(Harness& full, const SoakTwoConfig& config) {
  Harness& drive = full.peer();
  LinkChannel& channel = full.bench().channel();
  uint64_t budget = uint64_t{config.rounds} * kRoundCycles * 2 + 20000;
  full.set_watchdog(budget + 200000);

  // Readout on every channel, frozen-lane detection on both feedlines
  for (unsigned c = 0; c < kChannels; ++c) {
    setup_readout(full, c, kAmplitude);
    full.qubits.set_state(c, full.rng()() & 1);
  }
  for (unsigned f = 0; f < kFeedlines; ++f) full.write(krk_ingress_reg(f, KRK_IN_FROZEN_RUN), kFrozenRun);

  // Programs and broken instruction streams on both chips
  std::array<uint32_t, 2> broken{};
  std::array<Harness*, 2> chips = {&full, &drive};
  for (unsigned k = 0; k < 2; ++k) broken[k] = load_programs(*chips[k], config);

  // Sync with an expected period and realignment on both chips
  for (Harness* chip : chips) {
    chip->write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, kSyncPeriod);
    chip->write(KRK_WIN_TIMEBASE + KRK_TB_CTRL, KRK_TB_CTRL_REALIGN);
  }
  align_both(full, kAlignValue, kSyncWidth);
  enable_link(full, kChannelMask);

  // Link faults at the requirement's rate, and one of each kind pinned
  // early so that a short run meets them
  channel.set_drop_probability(kLinkFaultRate);
  channel.set_flip_probability(kLinkFaultRate);
  channel.drop_packet(97);
  channel.flip_bit(211, 0, 52);
  channel.flip_bit(338, 1, 44);

  // Converter faults over the whole run
  uint64_t first = full.cycle() + 400;
  FeedlineFaultCounts drawn;
  std::vector<FeedlineFault> faults = draw_feedline_faults(full, config.feedline, first, first + budget, &drawn);
  full.progress("converter faults: %u saturation bursts, %u frozen lanes, %u invalid gaps, %u overrange runs",
                drawn.saturation, drawn.frozen, drawn.gap, drawn.overrange);

  // Result and error records on both rings, remote results included
  RingReader full_ring(full);
  RingReader drive_ring(drive);
  RingSetup ring_setup;
  ring_setup.size = 1024;
  full_ring.setup(ring_setup);
  drive_ring.setup(ring_setup);
  drive.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, kChannelMask);
  size_t releases = drive.model.remote_releases().size();
  auto expect_remote = [&] {
    const std::vector<model::RemoteRelease>& released = drive.model.remote_releases();
    for (; releases < released.size(); ++releases) {
      drive_ring.expect_remote(remote_record(released[releases]));
    }
  };

  ResultAudit audit(full, faults);
  start_both(full, kSequencerMask, kSequencerMask, 300);

  // Run until every sequencer of both chips has stopped, exciting qubits now
  // and then so that the loops have work, with sync pulses coming
  SyncStorm storm(full, config.glitch_rate, kSyncWidth);
  std::array<std::vector<Round>, kChannels> rounds;
  uint64_t unflagged = 0;
  uint64_t hangs = 0;
  auto active = [](const Harness& chip, unsigned s) {
    unsigned state = chip.model.sequencer(s).state;
    return state == KRK_SEQ_RUNNING || state == KRK_SEQ_WAITING || state == KRK_SEQ_BARRIER;
  };
  auto running = [&] {
    for (Harness* chip : chips) {
      for (unsigned s = 0; s < kSequencers; ++s) {
        if (active(*chip, s)) return true;
      }
    }
    return false;
  };
  uint64_t deadline = full.cycle() + budget;
  uint64_t next_report = full.cycle() + 20000;
  while (running()) {
    if (full.cycle() >= deadline) {
      for (Harness* chip : chips) {
        for (unsigned s = 0; s < kSequencers; ++s) {
          if (!active(*chip, s)) continue;
          ++hangs;
          chip->fail("watchdog: sequencer %u still in state %u after the budget of %llu cycles", s,
                     chip->model.sequencer(s).state, static_cast<unsigned long long>(budget));
        }
      }
      break;
    }
    full_ring.run(SyncStorm::kStep / 2);
    drive_ring.run(SyncStorm::kStep / 2);
    expect_remote();
    storm.step();
    if (full.rng()() % 24 == 0) full.qubits.set_state(static_cast<unsigned>(full.rng()() % kChannels), 1);
    for (const AuditedResult& audited : audit.take()) {
      rounds[audited.result.channel].push_back(Round{audited.result, audited.owed});
    }
    if (full.cycle() >= next_report) {
      next_report += 20000;
      full.progress("%llu results, %u packets so far", static_cast<unsigned long long>(audit.results()),
                    channel.packets_seen());
    }
  }

  // Both chips stop, and only the broken sequencers halt. The faults were
  // drawn past the end of the loop and the sync pulses stop with it, so
  // clear the converter faults and the expected period first. Otherwise a
  // lane that freezes, or a sync that goes missing, while the counters and
  // rings are read makes the design and the model differ by one.
  full.converter.clear_impairments();
  for (Harness* chip : chips) chip->write(KRK_WIN_TIMEBASE + KRK_TB_SYNC_PERIOD, 0);
  wait_both_stopped(full, kSequencerMask, kSequencerMask, 2000);
  settle(full, 400);
  expect_remote();
  full_ring.drain(600, 20000);
  drive_ring.drain(600, 20000);
  expect_remote();

  // Every record on both rings against the models, with records missing
  // only as far as the drop counters admit. A late trigger's error record is
  // stamped when the sequencer issues the PLAY, which can be long before the
  // deadline.
  std::array<RingReader*, 2> rings = {&full_ring, &drive_ring};
  std::array<model::RecordModel::Counts, 2> ring_counts;
  for (unsigned k = 0; k < 2; ++k) {
    Harness& chip = *chips[k];
    uint32_t error_drops = chip.read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT);
    uint32_t remote_drops = chip.read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT);
    model::RecordModel::Rules rules;
    rules.errors_may_drop = error_drops != 0;
    rules.remote_may_drop = remote_drops != 0;
    rules.timestamp_late_slack = 2000;
    ring_counts[k] = rings[k]->check(chip.name() + " ring", rules);
    rings[k]->check_registers(chip.name() + " ring");
    chip.check(ring_counts[k].remote_missing == remote_drops, "%llu remote results missing from the ring, "
               "RECORD_DROP_COUNT %u", static_cast<unsigned long long>(ring_counts[k].remote_missing), remote_drops);
  }
  for (unsigned k = 0; k < 2; ++k) {
    Harness& chip = *chips[k];
    uint32_t halted = chip.read(KRK_WIN_GLOBAL + KRK_SEQ_HALT_STATUS) & kFormatMask;
    chip.check(halted == broken[k], "SEQ_HALT_STATUS 0x%04x, expected the broken sequencers 0x%04x", halted,
               broken[k]);
    for (unsigned s = 0; s < kSequencers; ++s) {
      check_sequencer_known(chip, s, chip.name());
      if (!((broken[k] >> s) & 1)) continue;
      uint32_t status = chip.read(krk_seq_reg(s, KRK_SQ_STATUS));
      unsigned cause = (status >> KRK_SQ_STATUS_CAUSE_LSB) & 0xff;
      unsigned expected = (s & 1) ? CAUSE_PARITY : CAUSE_ILLEGAL;
      chip.check(cause == expected, "sequencer %u: halt cause 0x%02x, expected 0x%02x", s, cause, expected);
    }
    for (uint32_t offset : {KRK_TB_GLITCH_COUNT, KRK_TB_ALARM_COUNT, KRK_TB_MISSING_COUNT, KRK_TB_SYNC_COUNT}) {
      uint32_t value = chip.read(KRK_WIN_TIMEBASE + offset);
      chip.check(value == chip.model.timebase_counter(offset), "timebase register 0x%03x reads %u, expected %u",
                 offset, value, chip.model.timebase_counter(offset));
    }
  }
  for (unsigned c = 0; c < kChannels; ++c) {
    check_result_count(full, c);
    check_last_result(full, c, "soak");
  }
  for (unsigned f = 0; f < kFeedlines; ++f) {
    uint32_t frozen = full.read(krk_ingress_reg(f, KRK_IN_FROZEN_COUNT));
    uint32_t expected = full.model.ingress_counter(f, KRK_IN_FROZEN_COUNT);
    full.check(frozen == expected, "feedline %u: FROZEN_COUNT %u, expected %u", f, frozen, expected);
  }
  check_receiver(drive, "soak");
  check_transmitter(full, "soak");

  // The model leaves the ring notification to the ring reader
  for (Harness* chip : chips) {
    chip->write(KRK_WIN_GLOBAL + KRK_IRQ_STATUS, KRK_IRQ_NOTIFY);
    check_errors(*chip, chip->name());
    check_irq(*chip);
  }

  // Where each local result went on the link
  std::array<std::vector<Crossing>, kChannels> crossings;
  std::array<unsigned, 7> packet_faults{};
  for (const ChannelPacket& packet : channel.packets()) {
    ++packet_faults[packet.fault.kind];
    for (uint32_t word : packet.entries) {
      model::LinkEntry entry = model::LinkEntry::decode(word);
      crossings[entry.channel].push_back(Crossing{entry.open_low, packet.fault.kind, packet.index});
    }
  }

  // Every decision that rests on bad input took the flagged branch: on the
  // full chip when its window owes a flag, on the drive-only chip also when
  // the result never left, or crossed in a dropped or corrupted packet
  uint64_t decided = 0;
  uint64_t flagged_decisions = 0;
  uint64_t lost_results = 0;
  for (unsigned s = 0; s < kSequencers; ++s) {
    std::vector<Trigger> local = decisions(full, s);
    for (size_t n = 0; n < local.size(); ++n) {
      ++decided;
      flagged_decisions += local[n].wave == kWaveFlagged;
      uint32_t owed = n < rounds[s].size() ? rounds[s][n].owed : FLAG_TIMEOUT;
      if (owed != 0 && local[n].wave != kWaveFlagged) {
        ++unflagged;
        full.fail("sequencer %u, round %zu: %s decided on a word that owes %s", s, n, local[n].str().c_str(),
                  flags_str(owed).c_str());
      }
    }
    std::vector<Trigger> remote = decisions(drive, s);
    size_t next = 0;
    for (size_t n = 0; n < remote.size(); ++n) {
      ++decided;
      flagged_decisions += remote[n].wave == kWaveFlagged;
      std::string why;
      if (n >= rounds[s].size()) {
        why = "no local result";
      } else {
        const Round& round = rounds[s][n];
        const Crossing* crossing = find_crossing(crossings[s], &next, round.result);
        if (round.owed != 0) {
          why = "a local result owing " + flags_str(round.owed);
        } else if (crossing == nullptr) {
          why = "a result that no packet carried";
        } else if (crossing->fault == LinkFault::Drop || crossing->fault == LinkFault::FlipBit) {
          bool dropped = crossing->fault == LinkFault::Drop;
          why = "packet " + std::to_string(crossing->packet) + (dropped ? " dropped" : " corrupted");
        }
        if (crossing == nullptr || crossing->fault != LinkFault::None) ++lost_results;
      }
      if (!why.empty() && remote[n].wave != kWaveFlagged) {
        ++unflagged;
        drive.fail("sequencer %u, round %zu: %s decided on %s", s, n, remote[n].str().c_str(), why.c_str());
      }
    }
  }

  // Totals
  std::array<uint64_t, 2> timeouts{};
  uint64_t gaps = 0;
  uint64_t clean = 0;
  for (unsigned k = 0; k < 2; ++k) {
    for (unsigned s = 0; s < kSequencers; ++s) {
      model::SequencerView view = chips[k]->model.sequencer(s);
      timeouts[k] += view.regs[kTimeouts];
      gaps += view.regs[kGaps];
      clean += view.regs[kClean];
    }
  }
  uint64_t packets = channel.packets_seen();
  const std::array<uint64_t, 8>& kinds = audit.kinds();
  unflagged += audit.unflagged();
  storm.report();
  full.progress("injections: %u saturation bursts, %u frozen lanes, %u invalid gaps, %u overrange runs, %u moved "
                "syncs, %u sync glitches, %u dropped and %u corrupted packets, %u and %u broken sequencers",
                drawn.saturation, drawn.frozen, drawn.gap, drawn.overrange, storm.moved(), storm.glitches(),
                packet_faults[LinkFault::Drop], packet_faults[LinkFault::FlipBit],
                __builtin_popcount(broken[0]), __builtin_popcount(broken[1]));
  full.progress("flags: erasure %llu, taint %llu, invalid %llu, sync %llu, late %llu, refused %llu, clip %llu, "
                "timeout %llu local and %llu remote, link_gap %llu",
                static_cast<unsigned long long>(kinds[0]), static_cast<unsigned long long>(kinds[1]),
                static_cast<unsigned long long>(kinds[2]), static_cast<unsigned long long>(kinds[3]),
                static_cast<unsigned long long>(kinds[4]), static_cast<unsigned long long>(kinds[5]),
                static_cast<unsigned long long>(kinds[6]), static_cast<unsigned long long>(timeouts[0]),
                static_cast<unsigned long long>(timeouts[1]), static_cast<unsigned long long>(gaps));
  full.progress("link: %llu packets sent, %u lost, %u corrupted, %llu results lost on the way",
                static_cast<unsigned long long>(packets), packet_faults[LinkFault::Drop],
                packet_faults[LinkFault::FlipBit], static_cast<unsigned long long>(lost_results));
  full.progress("rings: %llu local results and %llu error records on the full chip, %llu remote results and %llu "
                "error records on the drive-only chip",
                static_cast<unsigned long long>(ring_counts[0].local_matched),
                static_cast<unsigned long long>(ring_counts[0].error_matched),
                static_cast<unsigned long long>(ring_counts[1].remote_matched),
                static_cast<unsigned long long>(ring_counts[1].error_matched));
  full.progress("%llu results, %llu decisions, %llu flagged, %llu clean words",
                static_cast<unsigned long long>(audit.results()),
                static_cast<unsigned long long>(decided), static_cast<unsigned long long>(flagged_decisions),
                static_cast<unsigned long long>(clean));
  full.progress("hangs %llu, unflagged results %llu", static_cast<unsigned long long>(hangs),
                static_cast<unsigned long long>(unflagged));
  full.check(hangs == 0 && unflagged == 0, "%llu hangs and %llu unflagged results, expected none",
             static_cast<unsigned long long>(hangs), static_cast<unsigned long long>(unflagged));
  full.check(packets >= config.min_packets, "%llu packets sent, the run needs at least %llu",
             static_cast<unsigned long long>(packets), static_cast<unsigned long long>(config.min_packets));
  full.check(flagged_decisions > 0 && clean > 0, "%llu flagged and %llu clean decisions, expected both",
             static_cast<unsigned long long>(flagged_decisions), static_cast<unsigned long long>(clean));
}

}  // namespace

KRK_TWO_CHIP_TEST(soak_two) {
  SoakTwoConfig config;
  run_soak_two(tb, config);
}

KRK_TWO_CHIP_TEST(soak_two_long) {
  SoakTwoConfig config;
  config.rounds = 2500;
  config.broken_per_chip = 3;
  config.min_packets = 20000;
  run_soak_two(tb, config);
}

}  // namespace krk::tests
