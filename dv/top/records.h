// Result and error records

#pragma once

#include <cstdint>
#include <string>

namespace krk {

enum class Resp : uint8_t { Okay = 0, Slverr = 2, Decerr = 3 };
const char* resp_name(Resp resp);

// Result flag bits, as in records, on the bus and in the WAIT word above bit 1
enum : uint32_t {
  FLAG_ERASURE = 1u << 0,
  FLAG_TAINT = 1u << 1,
  FLAG_INVALID = 1u << 2,
  FLAG_SYNC = 1u << 3,
  FLAG_LATE = 1u << 4,
  FLAG_REFUSED = 1u << 5,
  FLAG_CLIP = 1u << 6,
  FLAG_REMOTE = 1u << 7,
  FLAG_TIMEOUT = 1u << 8,
  FLAG_LINK_GAP = 1u << 9,
};

enum : unsigned {
  RECORD_NONE = 0,
  RECORD_RESULT = 1,
  RECORD_REMOTE = 2,
  RECORD_ERROR = 4,
  RECORD_OVERFLOW = 5,
};

// Error sources, the 9-bit {unit, instance} with the instance in the low five
// bits, so that a unit's source plus an index names the instance
enum : unsigned {
  SOURCE_UNIT_SHIFT = 5,
  SOURCE_INSTANCE_MASK = 0x1f,
  SOURCE_SEQUENCER = 0x0 << SOURCE_UNIT_SHIFT,
  SOURCE_TRIGGER_QUEUE = 0x1 << SOURCE_UNIT_SHIFT,
  SOURCE_ACQUIRE_QUEUE = 0x2 << SOURCE_UNIT_SHIFT,
  SOURCE_INGRESS = 0x3 << SOURCE_UNIT_SHIFT,
  SOURCE_TIMEBASE = 0x4 << SOURCE_UNIT_SHIFT,
  SOURCE_BARRIER = 0x5 << SOURCE_UNIT_SHIFT,
  SOURCE_LINK_RX = 0x6 << SOURCE_UNIT_SHIFT,
  SOURCE_LINK_RX_CHANNEL = SOURCE_LINK_RX + 1,
  SOURCE_LINK_TX = 0x7 << SOURCE_UNIT_SHIFT,
  SOURCE_INTEGRATOR = 0x9 << SOURCE_UNIT_SHIFT,
};

enum : unsigned {
  CAUSE_ILLEGAL = 0x01,
  CAUSE_PARITY = 0x02,
  CAUSE_PC_RANGE = 0x03,
  CAUSE_TIMELINE = 0x04,
  CAUSE_NOT_OWNER = 0x05,
  CAUSE_ACQUIRE_ILLEGAL = 0x06,
  CAUSE_LATE = 0x10,
  CAUSE_CHAIN_END = 0x11,
  CAUSE_FROZEN = 0x20,
  CAUSE_SYNC_ALARM = 0x30,
  CAUSE_SYNC_MISSING = 0x31,
  CAUSE_BARRIER_BROKEN = 0x40,
  CAUSE_BARRIER_TIMEOUT = 0x41,
  CAUSE_LINK_CRC = 0x50,
  CAUSE_LINK_FRAMING = 0x51,
  CAUSE_LINK_GAP = 0x52,
  CAUSE_LINK_TX_DROP = 0x53,
  CAUSE_LINK_VERSION = 0x54,
  CAUSE_LINK_CHANNEL = 0x55,
  CAUSE_REFUSED = 0x60,
  CAUSE_RETIRED = 0x61,
};

// Width of an error record's detail
constexpr unsigned kErrorDetailBits = 43;
constexpr uint64_t kErrorDetailMask = (uint64_t{1} << kErrorDetailBits) - 1;

struct ResultRecord {
  unsigned type = 0;
  unsigned channel = 0;
  unsigned serial = 0;
  unsigned state = 0;
  uint32_t flags = 0;
  unsigned epoch = 0;
  int32_t i = 0;
  int32_t q = 0;
  uint64_t open_time = 0;
  unsigned tag() const { return (channel << 4) | serial; }  // {channel 5, serial 4}
  std::string str() const;
};

struct ErrorRecord {
  unsigned type = 0;
  unsigned source = 0;  // {unit, instance}
  unsigned cause = 0;
  uint64_t detail = 0;
  uint64_t timestamp = 0;
  unsigned unit() const { return source >> SOURCE_UNIT_SHIFT; }
  unsigned instance() const { return source & SOURCE_INSTANCE_MASK; }
  std::string str() const;
};

// Words are the record's 32-bit words, word 0 holding bits 31:0
ResultRecord decode_result(const uint32_t words[4]);
ErrorRecord decode_error(const uint32_t words[4]);
std::string flags_str(uint32_t flags);

}  // namespace krk
