// Sequencer assembler

#pragma once

#include <cstdint>
#include <map>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "sizes.h"

namespace krk::assembler {

enum Opcode : unsigned {
  OP_NOP = 0x00,
  OP_HALT = 0x01,
  OP_JUMP = 0x02,
  OP_BRANCH = 0x03,
  OP_DBNZ = 0x04,
  OP_ALU = 0x08,
  OP_ALUI = 0x09,
  OP_ADVANCE = 0x10,
  OP_ADVANCE_R = 0x11,
  OP_CURSOR_SYNC = 0x12,
  OP_PLAY = 0x18,
  OP_ACQUIRE = 0x19,
  OP_CANCEL = 0x1a,
  OP_FRAME_ADD = 0x20,
  OP_FRAME_ADD_R = 0x21,
  OP_ARM = 0x28,
  OP_ARM_PARITY = 0x29,
  OP_WAIT = 0x2a,
  OP_BARRIER = 0x30,
};

enum AluFunc : unsigned { ADD = 0, SUB = 1, AND = 2, OR = 3, XOR = 4, SHL = 5, SHR = 6, SRA = 7 };
enum Cond : unsigned { EQ = 0, NE = 1, LT = 2, GE = 3, LTU = 4, GEU = 5, MASK_EQ = 6, MASK_NE = 7 };
enum SourceKind : unsigned { LOCAL = 0, REMOTE = 1, PARITY = 2 };

// Places value in bits msb:lsb
constexpr uint64_t field(uint64_t value, unsigned msb, unsigned lsb) {
  unsigned width = msb - lsb + 1;
  uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return (value & mask) << lsb;
}

constexpr uint64_t opcode(unsigned op) { return field(op, 63, 58); }

inline uint64_t nop() { return opcode(OP_NOP); }
inline uint64_t halt() { return opcode(OP_HALT); }
inline uint64_t jump(unsigned target) { return opcode(OP_JUMP) | field(target, 11, 0); }

inline uint64_t branch(unsigned cond, unsigned rs, unsigned rt, unsigned target, unsigned mask = 0,
                       unsigned value = 0) {
  return opcode(OP_BRANCH) | field(cond, 57, 54) | field(rs, 53, 50) | field(rt, 49, 46) | field(mask, 45, 30) |
         field(value, 29, 14) | field(target, 11, 0);
}

// BRANCH MASK_EQ or MASK_NE on rs
inline uint64_t branch_mask(bool equal, unsigned rs, unsigned mask, unsigned value, unsigned target) {
  return branch(equal ? MASK_EQ : MASK_NE, rs, 0, target, mask, value);
}

inline uint64_t dbnz(unsigned rs, unsigned target) {
  return opcode(OP_DBNZ) | field(rs, 53, 50) | field(target, 11, 0);
}

inline uint64_t alu(unsigned func, unsigned rd, unsigned rs, unsigned rt) {
  return opcode(OP_ALU) | field(func, 57, 54) | field(rd, 53, 50) | field(rs, 49, 46) | field(rt, 45, 42);
}

inline uint64_t alui(unsigned func, unsigned rd, unsigned rs, uint32_t imm) {
  return opcode(OP_ALUI) | field(func, 57, 54) | field(rd, 53, 50) | field(rs, 49, 46) | field(imm, 31, 0);
}

// Load an immediate: ALUI ADD rd, r0, imm
inline uint64_t li(unsigned rd, uint32_t imm) { return alui(ADD, rd, 0, imm); }

inline uint64_t advance(uint32_t cycles, unsigned phase = 0) {
  return opcode(OP_ADVANCE) | field(phase, 34, 32) | field(cycles, 31, 0);
}

inline uint64_t advance_r(unsigned rs) { return opcode(OP_ADVANCE_R) | field(rs, 53, 50); }
inline uint64_t cursor_sync(uint32_t margin) { return opcode(OP_CURSOR_SYNC) | field(margin, 31, 0); }

struct Play {
  unsigned wave = 0;
  unsigned amplitude = 0;
  unsigned frame = 0;
  unsigned id = 0;
  unsigned period_reg = 0;
  bool pred_enable = false;
  bool pred_negate = false;
  unsigned pred_reg = 0;
  unsigned pred_state = 0;
  unsigned offset = 0;
};

inline uint64_t play(const Play& p) {
  return opcode(OP_PLAY) | field(p.wave, 57, 48) | field(p.amplitude, 47, 32) | field(p.frame, 31, 30) |
         field(p.id, 29, 22) | field(p.period_reg, 21, 18) | field(p.pred_enable, 17, 17) |
         field(p.pred_negate, 16, 16) | field(p.pred_reg, 15, 12) | field(p.pred_state, 11, 10) |
         field(p.offset, 9, 0);
}

inline uint64_t play(unsigned wave, unsigned amplitude, unsigned frame = 0, unsigned offset = 0, unsigned id = 0) {
  Play p;
  p.wave = wave;
  p.amplitude = amplitude;
  p.frame = frame;
  p.offset = offset;
  p.id = id;
  return play(p);
}

// PLAY pushed only when r[reg][1:0] equals state (or differs, with negate)
inline uint64_t play_if(unsigned reg, unsigned state, unsigned wave, unsigned amplitude, unsigned offset = 0,
                        unsigned frame = 0, bool negate = false) {
  Play p;
  p.wave = wave;
  p.amplitude = amplitude;
  p.frame = frame;
  p.offset = offset;
  p.pred_enable = true;
  p.pred_negate = negate;
  p.pred_reg = reg;
  p.pred_state = state;
  return play(p);
}

struct Acquire {
  unsigned serial = 0;
  unsigned length = kWindowMin;
  unsigned base = 0;  // in weights, a multiple of four
  unsigned id = 0;
  unsigned period_reg = 0;
  bool arm_enable = false;
  unsigned arm_slot = 0;
  unsigned offset = 0;
};

inline uint64_t acquire(const Acquire& a) {
  return opcode(OP_ACQUIRE) | field(a.serial, 57, 54) | field(a.length, 53, 43) | field(a.base / 4, 42, 35) |
         field(a.id, 34, 27) | field(a.period_reg, 26, 23) | field(a.arm_enable, 22, 22) | field(a.arm_slot, 21, 20) |
         field(a.offset, 19, 8);
}

inline uint64_t acquire(unsigned serial, unsigned length, unsigned base, unsigned offset, bool arm = false,
                        unsigned slot = 0, unsigned id = 0) {
  Acquire a;
  a.serial = serial;
  a.length = length;
  a.base = base;
  a.offset = offset;
  a.arm_enable = arm;
  a.arm_slot = slot;
  a.id = id;
  return acquire(a);
}

inline uint64_t cancel(unsigned id, bool acquire_queue, bool trigger_queue) {
  return opcode(OP_CANCEL) | field(id, 57, 50) | field(acquire_queue, 49, 49) | field(trigger_queue, 48, 48);
}

inline uint64_t frame_add(unsigned frame, unsigned imm) {
  return opcode(OP_FRAME_ADD) | field(frame, 57, 56) | field(imm, 15, 0);
}

inline uint64_t frame_add_r(unsigned frame, unsigned rs) {
  return opcode(OP_FRAME_ADD_R) | field(frame, 57, 56) | field(rs, 53, 50);
}

inline uint64_t arm(unsigned slot, unsigned kind, unsigned index, unsigned serial, int32_t offset) {
  return opcode(OP_ARM) | field(slot, 57, 56) | field(kind, 55, 54) | field(index, 53, 49) | field(serial, 48, 45) |
         field(static_cast<uint32_t>(offset), 31, 0);
}

// Local channel mask in rs and remote channel mask in rt, read at issue
inline uint64_t arm_parity(unsigned unit, unsigned slot, unsigned rs, unsigned rt, int16_t offset) {
  return opcode(OP_ARM_PARITY) | field(unit, 57, 56) | field(slot, 55, 54) | field(rs, 53, 50) | field(rt, 49, 46) |
         field(static_cast<uint16_t>(offset), 15, 0);
}

inline uint64_t wait(unsigned slot, unsigned rd, unsigned default_state, uint32_t timeout) {
  return opcode(OP_WAIT) | field(slot, 57, 56) | field(rd, 55, 52) | field(default_state, 51, 50) |
         field(timeout, 31, 0);
}

// Member mask in rs, read at issue
inline uint64_t barrier(unsigned rs, unsigned rd, uint32_t timeout) {
  return opcode(OP_BARRIER) | field(rs, 53, 50) | field(rd, 41, 38) | field(timeout, 31, 0);
}

// Even parity of each instruction byte, as stored beside the word
inline uint8_t parity(uint64_t word) {
  uint8_t bits = 0;
  for (unsigned b = 0; b < 8; ++b) bits |= static_cast<uint8_t>(__builtin_parityll((word >> (8 * b)) & 0xff) << b);
  return bits;
}

// A program with labels for JUMP, BRANCH and DBNZ targets
class Program {
 public:
  explicit Program(unsigned origin = 0) : origin_(origin) {}

  unsigned here() const { return origin_ + static_cast<unsigned>(words_.size()); }
  Program& label(const std::string& name) {
    labels_[name] = here();
    return *this;
  }
  Program& emit(uint64_t word) {
    words_.push_back(word);
    return *this;
  }
  // Emits word with its target field taken from a label
  Program& emit(uint64_t word, const std::string& target) {
    fixups_.emplace_back(words_.size(), target);
    words_.push_back(word);
    return *this;
  }
  Program& operator<<(uint64_t word) { return emit(word); }

  std::vector<uint64_t> words() const {
    std::vector<uint64_t> out = words_;
    for (const auto& [index, name] : fixups_) {
      auto found = labels_.find(name);
      if (found == labels_.end()) throw std::runtime_error("undefined label " + name);
      out[index] = (out[index] & ~uint64_t{0xfff}) | (found->second & 0xfff);
    }
    return out;
  }
  unsigned origin() const { return origin_; }
  size_t size() const { return words_.size(); }

 private:
  unsigned origin_;
  std::vector<uint64_t> words_;
  std::vector<std::pair<size_t, std::string>> fixups_;
  std::map<std::string, unsigned> labels_;
};

}  // namespace krk::assembler
