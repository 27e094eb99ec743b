// Result and error records

#include "records.h"

#include <cstdio>

#include "ports.h"

namespace krk {

namespace {

uint64_t field(const uint32_t words[4], unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned index = lsb + bit;
    if ((words[index / 32] >> (index % 32)) & 1u) value |= uint64_t{1} << bit;
  }
  return value;
}

}  // namespace

const char* resp_name(Resp resp) {
  switch (resp) {
    case Resp::Okay: return "OKAY";
    case Resp::Slverr: return "SLVERR";
    case Resp::Decerr: return "DECERR";
  }
  return "EXOKAY";
}

std::string flags_str(uint32_t flags) {
  static const char* names[] = {"erasure", "taint", "invalid", "sync", "late",
                                "refused", "clip", "remote", "timeout", "link_gap"};
  std::string text;
  for (unsigned bit = 0; bit < 10; ++bit) {
    if ((flags >> bit) & 1) text += (text.empty() ? "" : ",") + std::string(names[bit]);
  }
  return text.empty() ? "-" : text;
}

ResultRecord decode_result(const uint32_t words[4]) {
  ResultRecord record;
  record.type = static_cast<unsigned>(field(words, 124, 3));
  record.channel = static_cast<unsigned>(field(words, 119, 5));
  record.serial = static_cast<unsigned>(field(words, 115, 4));
  record.state = static_cast<unsigned>(field(words, 113, 2));
  record.flags = static_cast<uint32_t>(field(words, 103, 10));
  record.epoch = static_cast<unsigned>(field(words, 101, 2));
  record.i = static_cast<int32_t>(sign_extend(field(words, 64, 24), 24));
  record.q = static_cast<int32_t>(sign_extend(field(words, 40, 24), 24));
  record.open_time = field(words, 0, 40);
  return record;
}

ErrorRecord decode_error(const uint32_t words[4]) {
  ErrorRecord record;
  record.type = static_cast<unsigned>(field(words, 124, 3));
  record.source = static_cast<unsigned>(field(words, 115, 9));
  record.cause = static_cast<unsigned>(field(words, 107, 8));
  record.detail = field(words, 64, kErrorDetailBits);
  record.timestamp = field(words, 0, 64);
  return record;
}

std::string ResultRecord::str() const {
  char buffer[200];
  std::snprintf(buffer, sizeof buffer, "type %u tag %u.%u state %u flags %s epoch %u IQ (%d, %d) open %llu", type,
                channel, serial, state, flags_str(flags).c_str(), epoch, i, q,
                static_cast<unsigned long long>(open_time));
  return buffer;
}

std::string ErrorRecord::str() const {
  char buffer[200];
  std::snprintf(buffer, sizeof buffer, "type %u source %u.%u cause 0x%02x detail 0x%011llx time %llu", type,
                unit(), instance(), cause, static_cast<unsigned long long>(detail),
                static_cast<unsigned long long>(timestamp));
  return buffer;
}

}  // namespace krk
