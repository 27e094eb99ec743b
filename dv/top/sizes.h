// Chip sizes of the build

#pragma once

#include <cstdint>

// The build passes the same KRK_QUBITS to Verilator and to this compile
#ifndef KRK_QUBITS
#define KRK_QUBITS 16
#endif

namespace krk {

// Sizes
constexpr unsigned kQubits = KRK_QUBITS;
constexpr unsigned kFeedlines = kQubits > 16 ? 3 : 2;
constexpr unsigned kChannels = kQubits;
constexpr unsigned kSequencers = kQubits;
constexpr unsigned kTriggerPorts = kSequencers;
constexpr unsigned kLanes = 6;

// Format version 2: 5-bit channel and sequencer indices and 32-bit masks in
// records, link entries, instructions and registers, at every size
constexpr unsigned kFormatVersion = 2;
constexpr unsigned kFormatIndexBits = 5;
constexpr unsigned kFormatMaskBits = 32;
constexpr unsigned kFormatUnits = 1u << kFormatIndexBits;
constexpr uint32_t kFormatIndexMask = kFormatUnits - 1;
constexpr uint32_t kFormatMask = 0xffffffffu;

static_assert(kQubits == 16 || kQubits == 24 || kQubits == 4, "KRK_QUBITS must be 16, 24 or 4");
static_assert(kChannels <= kFormatUnits && kSequencers <= kFormatUnits, "the format names at most 32 units");

// Masks of every channel and every sequencer of the build
constexpr uint32_t kChannelMask = (uint32_t{1} << kChannels) - 1;
constexpr uint32_t kSequencerMask = (uint32_t{1} << kSequencers) - 1;

// Window limits, and the shortest period of a periodic acquire
constexpr unsigned kWindowMinFloor = 48;
constexpr unsigned kWindowMin = 3 * kChannels > kWindowMinFloor ? 3 * kChannels : kWindowMinFloor;
constexpr unsigned kAcquirePeriodMin = kWindowMin;
constexpr unsigned kWindowMax = 1024;

}  // namespace krk
