// Port field access

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <type_traits>
#include <vector>

#include "models.h"
#include "verilated.h"

namespace krk {

// Read width bits at lsb from a packed port of any Verilator width
template <typename T>
inline uint64_t get_bits(const T& port, unsigned lsb, unsigned width) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t value = static_cast<uint64_t>(port) >> lsb;
    return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
  } else {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; ++bit) {
      unsigned index = lsb + bit;
      if ((port[index / 32] >> (index % 32)) & 1u) value |= uint64_t{1} << bit;
    }
    return value;
  }
}

// Write width bits at lsb into a packed port of any Verilator width
template <typename T>
inline void set_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t mask = (width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1) << lsb;
    uint64_t word = static_cast<uint64_t>(port);
    word = (word & ~mask) | ((value << lsb) & mask);
    port = static_cast<T>(word);
  } else {
    for (unsigned bit = 0; bit < width; ++bit) {
      unsigned index = lsb + bit;
      uint32_t mask = 1u << (index % 32);
      if ((value >> bit) & 1u)
        port[index / 32] |= mask;
      else
        port[index / 32] &= ~mask;
    }
  }
}

inline int64_t sign_extend(uint64_t value, unsigned width) {
  if (width >= 64) return static_cast<int64_t>(value);
  uint64_t sign = uint64_t{1} << (width - 1);
  value &= (uint64_t{1} << width) - 1;
  return static_cast<int64_t>((value ^ sign) - sign);
}

// Pins of one chip for one cycle
struct PinInputs {
  bool reset = false;
  AxiLiteSignals axil;
  AxiSignals axi;
  LinkSignals link;
  bool sync = false;
  std::array<AdcCycle, kFeedlines> adc{};
};

struct PinOutputs {
  AxiLiteSignals axil;
  AxiSignals axi;
  LinkSignals link;
  std::vector<Trigger> triggers;
  bool irq = false;
};

// One Verilated top behind a port-level interface, so that the harness is
// compiled once for both builds
class DutPorts {
 public:
  virtual ~DutPorts() = default;
  virtual bool full() const = 0;
  virtual void set_clock(bool level) = 0;
  virtual void set_reset(bool asserted) = 0;
  virtual void drive(const PinInputs& pins) = 0;
  virtual void sample(PinOutputs& pins) = 0;
  virtual void eval() = 0;
  virtual void final() = 0;
};

// Defined next to each Verilated model, in dut_full.cpp and dut_drive.cpp
std::unique_ptr<DutPorts> make_full_ports(VerilatedContext* context, const char* name);
std::unique_ptr<DutPorts> make_drive_ports(VerilatedContext* context, const char* name);

}  // namespace krk
