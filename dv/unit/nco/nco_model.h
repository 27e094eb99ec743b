// NCO cosine, sine and mixer model

#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

namespace nco_model {

constexpr int kSincosWidth = 24;
constexpr int kAmplitude = 32767;
constexpr double kFullScale = 256.0 * kAmplitude;
constexpr double kErrorLimit = 1.07;

// Phase split: quadrant, segment, residual and dropped bits
constexpr int kSegmentBits = 11;
constexpr int kResidualBits = 16;
constexpr int kDroppedBits = 32 - 2 - kSegmentBits - kResidualBits;
constexpr int kSegments = 1 << kSegmentBits;

// Entries are 2048 times the sine at amplitude 32767, three bits below the
// output LSB
constexpr int kTableFractionBits = 11;
constexpr int kOutputShift = 3;
constexpr int kSlopeDrop = 10;
constexpr int kGuardBits = 8;

// The angle is the offset times pi/8, in 2^-26 radian
constexpr int64_t kHalfPi = 102944;
constexpr int kHalfPiShift = 18;
constexpr int kCorrectionShift = 26 - kSlopeDrop - kGuardBits;

constexpr int kMixShift = 10;
constexpr int64_t kMixHalf = int64_t{1} << (kMixShift - 1);

struct Value {
  int32_t sin;
  int32_t cos;
};

// Build the quarter-wave table with the generator's formula and operation order
inline std::vector<int64_t> build_table() {
  const double step = M_PI / 2 / kSegments;
  const double half = step / 2;
  const double mean_scale = std::sin(half) / half;
  std::vector<int64_t> table(kSegments);
  for (int index = 0; index < kSegments; ++index) {
    double value = kAmplitude * std::sin((index + 0.5) * step) * mean_scale *
                   static_cast<double>(1 << kTableFractionBits);
    table[index] = static_cast<int64_t>(std::nearbyint(value));
  }
  return table;
}

inline const std::vector<int64_t>& table() {
  static const std::vector<int64_t> entries = build_table();
  return entries;
}

inline int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

// First-quadrant sine and cosine of a phase, before the final rounding, in
// units of 2^-11 LSB
struct Fine {
  int64_t sine;
  int64_t cosine;
};

inline Fine first_quadrant(uint32_t phase) {
  const std::vector<int64_t>& entries = table();

  // Split the phase, with half a residual step added to the offset
  int index = static_cast<int>((phase >> (32 - 2 - kSegmentBits)) & (kSegments - 1));
  int64_t residual = (phase >> kDroppedBits) & ((1u << kResidualBits) - 1);
  int64_t offset = 2 * residual + 1 - (int64_t{1} << kResidualBits);
  int64_t angle = floor_shift(offset * kHalfPi + (int64_t{1} << (kHalfPiShift - 1)), kHalfPiShift);

  // Look up both entries and correct by the angle times the other's slope
  int64_t sine_entry = entries[index];
  int64_t cosine_entry = entries[kSegments - 1 - index];
  int64_t sine_correction = angle * (cosine_entry >> kSlopeDrop) + (1 << (kCorrectionShift - 1));
  int64_t cosine_correction = angle * (sine_entry >> kSlopeDrop) + (1 << (kCorrectionShift - 1));
  // Stop on a correction wider than the 32 bits that the design keeps
  if (sine_correction != static_cast<int32_t>(sine_correction) ||
      cosine_correction != static_cast<int32_t>(cosine_correction)) {
    std::printf("FAIL model: correction of phase 0x%08x exceeds 32 bits\n", phase);
    std::exit(1);
  }

  // Add the corrections to the entries, eight guard bits below their fraction
  Fine fine;
  fine.sine = (sine_entry << kGuardBits) + floor_shift(sine_correction, kCorrectionShift);
  fine.cosine = (cosine_entry << kGuardBits) - floor_shift(cosine_correction, kCorrectionShift);
  return fine;
}

inline Value sincos(uint32_t phase) {
  // Round to the output
  Fine fine = first_quadrant(phase);
  int shift = kOutputShift + kGuardBits;
  int64_t sine = floor_shift(fine.sine + (1 << (shift - 1)), shift);
  int64_t cosine = floor_shift(fine.cosine + (1 << (shift - 1)), shift);

  // Map to the quadrant
  int quadrant = static_cast<int>(phase >> 30);
  int64_t sin_first = (quadrant & 1) ? cosine : sine;
  int64_t cos_first = (quadrant & 1) ? sine : cosine;
  Value value;
  value.sin = static_cast<int32_t>((quadrant & 2) ? -sin_first : sin_first);
  value.cos = static_cast<int32_t>(((quadrant ^ (quadrant >> 1)) & 1) ? -cos_first : cos_first);
  return value;
}

inline double exact_sin(uint32_t phase) {
  return kFullScale * std::sin(2.0 * M_PI * static_cast<double>(phase) / 4294967296.0);
}

inline double exact_cos(uint32_t phase) {
  return kFullScale * std::cos(2.0 * M_PI * static_cast<double>(phase) / 4294967296.0);
}

// Round one sum of the mixer to nearest, ties upward
inline int64_t mix_round(int64_t sum) { return floor_shift(sum + kMixHalf, kMixShift); }

// Tell whether a sum falls exactly halfway between two outputs
inline bool mix_tie(int64_t sum) { return (sum & ((int64_t{1} << kMixShift) - 1)) == kMixHalf; }

}  // namespace nco_model
