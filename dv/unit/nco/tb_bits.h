// Bit fields of wide Verilator ports

#pragma once

#include <cstdint>

// Read width bits (at most 64) starting at lsb from an array of 32-bit words
inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    value |= static_cast<uint64_t>((words[position / 32] >> (position % 32)) & 1u) << bit;
  }
  return value;
}

// Write width bits (at most 64) starting at lsb into an array of 32-bit words
inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1u) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

// Sign-extend the low width bits of value
inline int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}
