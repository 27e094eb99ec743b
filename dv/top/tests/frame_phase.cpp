// Frame phases in triggers over long random programs

#include <set>

#include "common.h"

namespace krk::tests {
namespace {

struct Expected {
  uint64_t deadline;
  unsigned phase;
  unsigned wave;
  unsigned frame_phase;
};

// A random program of frame updates and plays; the expected trigger list is
// worked out here, apart from the reference model
as::Program random_program(std::mt19937_64& rng, unsigned plays, uint64_t start_ts, std::vector<Expected>& expected,
                           std::array<uint16_t, 4>& frames) {
  as::Program p;
  std::array<uint32_t, 16> regs{};
  uint64_t cursor = start_ts;
  unsigned phase = 0;
  std::set<uint64_t> used;
  frames.fill(0);

  p << as::advance(200);
  cursor += 200;
  for (unsigned n = 0; n < plays; ++n) {
    // A few frame updates, by immediate and by register
    unsigned updates = rng() % 4;
    for (unsigned u = 0; u < updates; ++u) {
      unsigned frame = rng() % 4;
      if (rng() % 2) {
        uint16_t imm = static_cast<uint16_t>(rng());
        p << as::frame_add(frame, imm);
        frames[frame] = static_cast<uint16_t>(frames[frame] + imm);
      } else {
        unsigned r = 1 + rng() % 15;
        uint32_t value = static_cast<uint32_t>(rng());
        p << as::li(r, value) << as::frame_add_r(frame, r);
        regs[r] = value;
        frames[frame] = static_cast<uint16_t>(frames[frame] + value);
      }
    }

    // Step the cursor by a cycle count and a phase
    unsigned cycles = 12 + rng() % 30;
    unsigned step = rng() % 6;
    p << as::advance(cycles, step);
    cursor += cycles;
    phase += step;
    if (phase >= 6) {
      phase -= 6;
      cursor += 1;
    }

    // Play on a free deadline cycle, possibly ahead of later plays
    unsigned offset = rng() % 48;
    while (used.count(cursor + offset)) ++offset;
    used.insert(cursor + offset);
    unsigned frame = rng() % 4;
    unsigned wave = rng() % 1024;
    p << as::play(wave, static_cast<unsigned>(rng() & 0xffff), frame, offset, n & 0xff);
    expected.push_back(Expected{cursor + offset, phase, wave, frames[frame]});
  }
  p << as::halt();
  return p;
}

}  // namespace

KRK_TEST(frame_phase, false) {
  tb.set_watchdog(150000);
  align(tb);

  // Four sequencers with their own random programs
  constexpr unsigned kSequencers = 4;
  constexpr unsigned kPlays = 160;
  std::array<std::vector<Expected>, kSequencers> expected;
  std::array<std::array<uint16_t, 4>, kSequencers> frames;
  for (unsigned s = 0; s < kSequencers; ++s) {
    as::Program program = random_program(tb.rng(), kPlays, 0, expected[s], frames[s]);
    tb.load_program(s, program.words());
    tb.progress("sequencer %u: %zu instructions, %u plays", s, program.size(), kPlays);
  }
  uint64_t start_ts = start(tb, (1u << kSequencers) - 1);
  for (auto& list : expected) {
    for (Expected& e : list) e.deadline += start_ts;
  }
  wait_stopped(tb, (1u << kSequencers) - 1, 40000);

  // The queues still hold what the sequencers ran ahead with
  settle(tb, 1500);

  // Every trigger against the independent list
  for (unsigned s = 0; s < kSequencers; ++s) {
    std::vector<Expected>& list = expected[s];
    std::sort(list.begin(), list.end(), [](const Expected& a, const Expected& b) { return a.deadline < b.deadline; });
    std::vector<Trigger> seen = tb.wavegen.on_port(s);
    tb.check(seen.size() == list.size(), "sequencer %u fired %zu triggers, expected %zu", s, seen.size(), list.size());
    unsigned wrong = 0;
    for (size_t n = 0; n < std::min(seen.size(), list.size()); ++n) {
      const Trigger& trigger = seen[n];
      const Expected& e = list[n];
      bool same = trigger.cycle == tb.cycle_of_ts(e.deadline) && trigger.fine_delay == e.phase &&
                  trigger.wave == e.wave && trigger.frame_phase == e.frame_phase && !trigger.late;
      if (!same && ++wrong <= 5) {
        tb.fail("sequencer %u trigger %zu: %s, expected cycle %llu phase %u wave 0x%03x frame 0x%04x", s, n,
                trigger.str().c_str(), static_cast<unsigned long long>(tb.cycle_of_ts(e.deadline)), e.phase, e.wave,
                e.frame_phase);
      }
    }
    for (unsigned f = 0; f < 4; ++f) {
      uint32_t value = tb.read(krk_seq_reg(s, KRK_SQ_FRAME(f))) & 0xffff;
      tb.check(value == frames[s][f], "sequencer %u: FRAME(%u) 0x%04x, expected 0x%04x", s, f, value, frames[s][f]);
    }
    check_sequencer(tb, s, "frame phase");
    tb.progress("sequencer %u: %zu triggers checked", s, seen.size());
  }
  check_errors(tb, "frame phase");
}

}  // namespace krk::tests
