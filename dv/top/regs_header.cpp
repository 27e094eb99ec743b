// Register header against the testbench

#include <cstdint>
#include <cstdio>

#include "asm.h"
#include "krk_regs.h"
#include "model/impl.h"
#include "model/link.h"
#include "records.h"

namespace {

using namespace krk;
using namespace krk::model;

// Sizes and format
static_assert(KRK_N_FEEDLINES == kFeedlines);
static_assert(KRK_N_CHANNELS == kChannels);
static_assert(KRK_N_SEQUENCERS == kSequencers);
static_assert(KRK_FORMAT_VERSION == kFormatVersion);
static_assert(KRK_FORMAT_INDEX_BITS == kFormatIndexBits);
static_assert(KRK_FORMAT_INDEX_MASK == kFormatIndexMask);
static_assert(KRK_FORMAT_UNITS == kFormatUnits);
static_assert(KRK_FORMAT_MASK_BITS == kFormatMaskBits);
static_assert(KRK_RT_PARITY_OWNER_SEQUENCER_MASK == kFormatIndexMask);
static_assert(KRK_LINK_COUNT_MAX == kLinkMaxResults);
static_assert(KRK_N_PARITY == kParityUnits);
static_assert(KRK_IMEM_WORDS == kImemWords);

// Result flags
static_assert(KRK_FLAG_ERASURE == FLAG_ERASURE);
static_assert(KRK_FLAG_TAINT == FLAG_TAINT);
static_assert(KRK_FLAG_INVALID == FLAG_INVALID);
static_assert(KRK_FLAG_SYNC == FLAG_SYNC);
static_assert(KRK_FLAG_LATE == FLAG_LATE);
static_assert(KRK_FLAG_REFUSED == FLAG_REFUSED);
static_assert(KRK_FLAG_CLIP == FLAG_CLIP);
static_assert(KRK_FLAG_REMOTE == FLAG_REMOTE);
static_assert(KRK_FLAG_TIMEOUT == FLAG_TIMEOUT);
static_assert(KRK_FLAG_LINK_GAP == FLAG_LINK_GAP);

// Record types
static_assert(KRK_REC_NONE == RECORD_NONE);
static_assert(KRK_REC_RESULT == RECORD_RESULT);
static_assert(KRK_REC_REMOTE == RECORD_REMOTE);
static_assert(KRK_REC_ERROR == RECORD_ERROR);
static_assert(KRK_REC_OVERFLOW == RECORD_OVERFLOW);

// Error sources
static_assert(KRK_SRC_UNIT_SHIFT == SOURCE_UNIT_SHIFT);
static_assert(KRK_SRC_INSTANCE_MASK == SOURCE_INSTANCE_MASK);
static_assert(KRK_SOURCE(KRK_SRC_SEQUENCER, 0) == SOURCE_SEQUENCER);
static_assert(KRK_SOURCE(KRK_SRC_TRIGGER_QUEUE, 0) == SOURCE_TRIGGER_QUEUE);
static_assert(KRK_SOURCE(KRK_SRC_ACQUIRE_QUEUE, 0) == SOURCE_ACQUIRE_QUEUE);
static_assert(KRK_SOURCE(KRK_SRC_INGRESS, 0) == SOURCE_INGRESS);
static_assert(KRK_SOURCE(KRK_SRC_TIMEBASE, 0) == SOURCE_TIMEBASE);
static_assert(KRK_SOURCE(KRK_SRC_BARRIER, 0) == SOURCE_BARRIER);
static_assert(KRK_SOURCE(KRK_SRC_LINK_RX, 0) == SOURCE_LINK_RX);
static_assert(KRK_SOURCE(KRK_SRC_LINK_RX, KRK_SRC_LINK_RX_CHANNEL_INSTANCE) == SOURCE_LINK_RX_CHANNEL);
static_assert(KRK_SOURCE(KRK_SRC_LINK_TX, 0) == SOURCE_LINK_TX);
static_assert(KRK_SOURCE(KRK_SRC_INTEGRATOR, 0) == SOURCE_INTEGRATOR);
static_assert(KRK_ERR_DETAIL_BITS == kErrorDetailBits);

// Error causes
static_assert(KRK_CAUSE_ILLEGAL_INSTRUCTION == CAUSE_ILLEGAL);
static_assert(KRK_CAUSE_IMEM_PARITY == CAUSE_PARITY);
static_assert(KRK_CAUSE_PC_RANGE == CAUSE_PC_RANGE);
static_assert(KRK_CAUSE_TIMELINE == CAUSE_TIMELINE);
static_assert(KRK_CAUSE_NOT_OWNER == CAUSE_NOT_OWNER);
static_assert(KRK_CAUSE_ACQUIRE_ILLEGAL == CAUSE_ACQUIRE_ILLEGAL);
static_assert(KRK_CAUSE_LATE_EVENT == CAUSE_LATE);
static_assert(KRK_CAUSE_CHAIN_END == CAUSE_CHAIN_END);
static_assert(KRK_CAUSE_FROZEN_LANE == CAUSE_FROZEN);
static_assert(KRK_CAUSE_SYNC_ALARM == CAUSE_SYNC_ALARM);
static_assert(KRK_CAUSE_SYNC_MISSING == CAUSE_SYNC_MISSING);
static_assert(KRK_CAUSE_BARRIER_BROKEN == CAUSE_BARRIER_BROKEN);
static_assert(KRK_CAUSE_BARRIER_TIMEOUT == CAUSE_BARRIER_TIMEOUT);
static_assert(KRK_CAUSE_LINK_CRC == CAUSE_LINK_CRC);
static_assert(KRK_CAUSE_LINK_FRAMING == CAUSE_LINK_FRAMING);
static_assert(KRK_CAUSE_LINK_GAP == CAUSE_LINK_GAP);
static_assert(KRK_CAUSE_LINK_TX_DROP == CAUSE_LINK_TX_DROP);
static_assert(KRK_CAUSE_LINK_VERSION == CAUSE_LINK_VERSION);
static_assert(KRK_CAUSE_LINK_CHANNEL == CAUSE_LINK_CHANNEL);
static_assert(KRK_CAUSE_ACQUIRE_REFUSED == CAUSE_REFUSED);
static_assert(KRK_CAUSE_ACQUIRE_RETIRED == CAUSE_RETIRED);

// Opcodes
static_assert(KRK_OP_NOP == assembler::OP_NOP);
static_assert(KRK_OP_HALT == assembler::OP_HALT);
static_assert(KRK_OP_JUMP == assembler::OP_JUMP);
static_assert(KRK_OP_BRANCH == assembler::OP_BRANCH);
static_assert(KRK_OP_DBNZ == assembler::OP_DBNZ);
static_assert(KRK_OP_ALU == assembler::OP_ALU);
static_assert(KRK_OP_ALUI == assembler::OP_ALUI);
static_assert(KRK_OP_ADVANCE == assembler::OP_ADVANCE);
static_assert(KRK_OP_ADVANCE_R == assembler::OP_ADVANCE_R);
static_assert(KRK_OP_CURSOR_SYNC == assembler::OP_CURSOR_SYNC);
static_assert(KRK_OP_PLAY == assembler::OP_PLAY);
static_assert(KRK_OP_ACQUIRE == assembler::OP_ACQUIRE);
static_assert(KRK_OP_CANCEL == assembler::OP_CANCEL);
static_assert(KRK_OP_FRAME_ADD == assembler::OP_FRAME_ADD);
static_assert(KRK_OP_FRAME_ADD_R == assembler::OP_FRAME_ADD_R);
static_assert(KRK_OP_ARM == assembler::OP_ARM);
static_assert(KRK_OP_ARM_PARITY == assembler::OP_ARM_PARITY);
static_assert(KRK_OP_WAIT == assembler::OP_WAIT);
static_assert(KRK_OP_BARRIER == assembler::OP_BARRIER);
static_assert(assembler::opcode(KRK_OP_BARRIER) == uint64_t{KRK_OP_BARRIER} << KRK_OPCODE_LSB);

// Instruction fields of the indices and mask registers
static_assert(assembler::field(kFormatIndexMask, 53, 49) == KRK_ARM_INDEX_MASK);
static_assert(assembler::field(0xf, 48, 45) == KRK_ARM_SERIAL_MASK);
static_assert(assembler::field(0xf, 53, 50) == KRK_ARM_PARITY_RS_MASK);
static_assert(assembler::field(0xf, 49, 46) == KRK_ARM_PARITY_RT_MASK);
static_assert(assembler::field(0xf, 53, 50) == KRK_BARRIER_RS_MASK);

// Sequencer states and interrupt causes
static_assert(KRK_SEQ_IDLE == SEQ_IDLE);
static_assert(KRK_SEQ_RUNNING == SEQ_RUNNING);
static_assert(KRK_SEQ_WAITING == SEQ_WAITING);
static_assert(KRK_SEQ_BARRIER == SEQ_BARRIER);
static_assert(KRK_SEQ_DONE == SEQ_DONE);
static_assert(KRK_SEQ_HALTED == SEQ_HALTED);
static_assert(KRK_SEQ_RESET == SEQ_RESET);
static_assert(KRK_IRQ_LINK == 1u << kIrqLink);

// Place value in a record field given by word and in-place mask
void put(uint32_t words[4], unsigned word, uint32_t mask, uint32_t value) {
  unsigned lsb = __builtin_ctz(mask);
  words[word] = (words[word] & ~mask) | ((value << lsb) & mask);
}

int failures = 0;

void check(const char* name, uint64_t got, uint64_t expected) {
  if (got == expected) return;
  std::printf("FAIL %s: 0x%llx, expected 0x%llx\n", name,
              static_cast<unsigned long long>(got), static_cast<unsigned long long>(expected));
  ++failures;
}

// Encode a result record with the header and decode it with the testbench
void check_result() {
  uint32_t words[4] = {};
  put(words, KRK_REC_HEAD_WORD, KRK_REC_TYPE_MASK, KRK_REC_REMOTE);
  put(words, KRK_RES_TAG_WORD, KRK_RES_CHANNEL_MASK, 0x1a);
  put(words, KRK_RES_TAG_WORD, KRK_RES_SERIAL_MASK, 0x5);
  put(words, KRK_RES_STATE_WORD, KRK_RES_STATE_MASK, 2);
  put(words, KRK_RES_FLAGS_WORD, KRK_RES_FLAGS_MASK, KRK_FLAG_ERASURE | KRK_FLAG_REMOTE | KRK_FLAG_LINK_GAP);
  put(words, KRK_RES_EPOCH_WORD, KRK_RES_EPOCH_MASK, 3);
  put(words, KRK_RES_I_WORD, KRK_RES_I_MASK, 0x800001);
  put(words, KRK_RES_Q_WORD, KRK_RES_Q_MASK, 0x7ffffe);
  words[KRK_RES_OPEN_TIME_LO_WORD] = 0x89abcdef;
  put(words, KRK_RES_OPEN_TIME_HI_WORD, KRK_RES_OPEN_TIME_HI_MASK, 0xc5);

  ResultRecord record = decode_result(words);
  check("record type", record.type, KRK_REC_REMOTE);
  check("record type accessor", krk_record_type(words), KRK_REC_REMOTE);
  check("result channel", record.channel, 0x1a);
  check("result serial", record.serial, 0x5);
  check("result tag", (words[KRK_RES_TAG_WORD] & KRK_RES_TAG_MASK) >> KRK_RES_TAG_LSB, record.tag());
  check("result state", record.state, 2);
  check("result flags", record.flags, KRK_FLAG_ERASURE | KRK_FLAG_REMOTE | KRK_FLAG_LINK_GAP);
  check("result epoch", record.epoch, 3);
  check("result I", static_cast<uint32_t>(record.i), static_cast<uint32_t>(-0x7fffff));
  check("result Q", static_cast<uint32_t>(record.q), 0x7ffffe);
  check("result I accessor", static_cast<uint32_t>(krk_result_i(words)), static_cast<uint32_t>(record.i));
  check("result Q accessor", static_cast<uint32_t>(krk_result_q(words)), static_cast<uint32_t>(record.q));
  check("result open time", record.open_time, 0xc589abcdefull);
  check("result open time accessor", krk_result_open_time(words), record.open_time);
  check("ring phase clear", words[KRK_REC_HEAD_WORD] & KRK_REC_PHASE, 0);
}

// Encode an error record with the header and decode it with the testbench
void check_error() {
  uint32_t words[4] = {};
  words[KRK_REC_HEAD_WORD] = KRK_REC_PHASE;
  put(words, KRK_REC_HEAD_WORD, KRK_REC_TYPE_MASK, KRK_REC_ERROR);
  put(words, KRK_ERR_SOURCE_WORD, KRK_ERR_UNIT_MASK, KRK_SRC_ACQUIRE_QUEUE);
  put(words, KRK_ERR_SOURCE_WORD, KRK_ERR_INSTANCE_MASK, 0x17);
  put(words, KRK_ERR_CAUSE_WORD, KRK_ERR_CAUSE_MASK, KRK_CAUSE_CHAIN_END);
  words[KRK_ERR_DETAIL_LO_WORD] = 0x13579bdf;
  put(words, KRK_ERR_DETAIL_HI_WORD, KRK_ERR_DETAIL_HI_MASK, 0x75c);
  words[KRK_ERR_TIME_LO_WORD] = 0x01234567;
  words[KRK_ERR_TIME_HI_WORD] = 0xfedcba98;

  ErrorRecord record = decode_error(words);
  check("error type", record.type, KRK_REC_ERROR);
  check("error source", record.source, SOURCE_ACQUIRE_QUEUE + 0x17);
  check("error source accessor", krk_error_source(words), KRK_SOURCE(KRK_SRC_ACQUIRE_QUEUE, 0x17));
  check("error unit", record.unit(), KRK_SRC_ACQUIRE_QUEUE);
  check("error unit accessor", krk_error_unit(words), KRK_SRC_ACQUIRE_QUEUE);
  check("error instance", record.instance(), 0x17);
  check("error instance accessor", krk_error_instance(words), 0x17);
  check("error cause", record.cause, KRK_CAUSE_CHAIN_END);
  check("error detail", record.detail, 0x75c13579bdfull);
  check("error detail accessor", krk_error_detail(words), record.detail);
  check("error detail width", KRK_DET_TIME_MASK, (1ull << KRK_ERR_DETAIL_BITS) - 1);
  check("error time", record.timestamp, 0xfedcba9801234567ull);
  check("error time accessor", krk_error_time(words), record.timestamp);
  check("ring phase set", words[KRK_REC_HEAD_WORD] >> 31, 1);
}

// Fields of a full-width word must not reach into the field beside them
void check_neighbours() {
  uint32_t words[4] = {};
  words[KRK_REC_HEAD_WORD] = ~KRK_RES_TAG_MASK;
  check("result tag alone", decode_result(words).tag(), 0);
  words[KRK_REC_HEAD_WORD] = KRK_RES_TAG_MASK;
  check("result tag full", decode_result(words).tag(), 0x1ff);
  check("result state beside the tag", decode_result(words).state, 0);
  words[KRK_REC_HEAD_WORD] = KRK_ERR_CAUSE_MASK | KRK_ERR_DETAIL_HI_MASK;
  words[KRK_ERR_DETAIL_LO_WORD] = 0xffffffffu;
  ErrorRecord record = decode_error(words);
  check("error source beside the cause", record.source, 0);
  check("error cause full", record.cause, 0xff);
  check("error detail full", record.detail, KRK_DET_TIME_MASK);
}

// Encode a VERSION value and a link entry with the header and decode them
// with the testbench
void check_version_and_link() {
  check("VERSION of the full chip", KRK_VERSION_VALUE_FULL,
        (kFormatVersion << 24) | (kSequencers << 16) | (kChannels << 8) | kFeedlines);
  check("VERSION of the drive-only chip", KRK_VERSION_VALUE_DRIVE,
        (kFormatVersion << 24) | (kSequencers << 16) | (kChannels << 8));
  if (kQubits == 16) check("VERSION at sixteen qubits", KRK_VERSION_VALUE_FULL, 0x02101002u);
  if (kQubits == 24) check("VERSION at 24 qubits", KRK_VERSION_VALUE_FULL, 0x02181803u);

  uint32_t entry = (0x1du << KRK_LINK_ENTRY_CHANNEL_LSB) | (0xbu << KRK_LINK_ENTRY_SERIAL_LSB) |
                   (2u << KRK_LINK_ENTRY_STATE_LSB) | (0x21u << KRK_LINK_ENTRY_FLAGS_LSB) | 0x6543u;
  LinkEntry decoded = LinkEntry::decode(entry);
  check("link entry channel", decoded.channel, 0x1d);
  check("link entry serial", decoded.serial, 0xb);
  check("link entry state", decoded.state, 2);
  check("link entry flags", decoded.flags, 0x21);
  check("link entry time", decoded.open_low, 0x6543u & KRK_LINK_ENTRY_TIME_MASK);
  check("link entry encode", decoded.encode(), entry);

  std::vector<uint64_t> words = link_packet(0x1234, {decoded}, 7);
  check("link header sequence", (words[0] >> KRK_LINK_SEQUENCE_LSB) & KRK_LINK_SEQUENCE_MASK, 0x1234);
  check("link header count", (words[0] >> KRK_LINK_COUNT_LSB) & KRK_LINK_COUNT_MASK, 1);
  check("link header drops", (words[0] >> KRK_LINK_DROPS_LSB) & KRK_LINK_DROPS_MASK, 7);
  check("link header version", (words[0] >> KRK_LINK_VERSION_LSB) & KRK_LINK_VERSION_MASK, KRK_FORMAT_VERSION);
  check("link header low bits", words[0] & 0xffffff, 0);
  check("link entry placed high", words[1] >> 32, entry);
  check("link trailer", words[2], link_crc({words[0], words[1]}));
}

}  // namespace

int main() {
  std::printf("check the record fields of krk_regs.h against the testbench decoder\n");
  check_result();
  check_error();
  check_neighbours();
  check_version_and_link();
  if (failures != 0) {
    std::printf("FAIL %d record fields differ\n", failures);
    return 1;
  }
  std::printf("PASS register header\n");
  return 0;
}
