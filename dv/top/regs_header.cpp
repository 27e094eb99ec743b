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

// Sizes
static_assert(KRK_N_CHANNELS == kChannels);
static_assert(KRK_N_SEQUENCERS == kSequencers);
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
static_assert(KRK_SRC_SEQUENCER == SOURCE_SEQUENCER);
static_assert(KRK_SRC_TRIGGER_QUEUE == SOURCE_TRIGGER_QUEUE);
static_assert(KRK_SRC_ACQUIRE_QUEUE == SOURCE_ACQUIRE_QUEUE);
static_assert(KRK_SRC_INGRESS == SOURCE_INGRESS);
static_assert(KRK_SRC_TIMEBASE == SOURCE_TIMEBASE);
static_assert(KRK_SRC_BARRIER == SOURCE_BARRIER);
static_assert(KRK_SRC_LINK_RX == SOURCE_LINK_RX);
static_assert(KRK_SRC_LINK_TX == kSourceLinkTx);
static_assert(KRK_SRC_INTEGRATOR == SOURCE_INTEGRATOR);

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
static_assert(KRK_CAUSE_LINK_CRC == kCauseLinkCrc);
static_assert(KRK_CAUSE_LINK_FRAMING == kCauseLinkFraming);
static_assert(KRK_CAUSE_LINK_GAP == kCauseLinkGap);
static_assert(KRK_CAUSE_LINK_TX_DROP == kCauseLinkDrop);
static_assert(KRK_CAUSE_ACQUIRE_REFUSED == CAUSE_REFUSED);
static_assert(KRK_CAUSE_ACQUIRE_RETIRED == kCauseRetired);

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
  put(words, KRK_RES_TAG_WORD, KRK_RES_CHANNEL_MASK, 0xa);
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
  check("result channel", record.channel, 0xa);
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
  put(words, KRK_ERR_SOURCE_WORD, KRK_ERR_SOURCE_MASK, KRK_SRC_ACQUIRE_QUEUE | 7);
  put(words, KRK_ERR_CAUSE_WORD, KRK_ERR_CAUSE_MASK, KRK_CAUSE_CHAIN_END);
  words[KRK_ERR_DETAIL_LO_WORD] = 0x13579bdf;
  put(words, KRK_ERR_DETAIL_HI_WORD, KRK_ERR_DETAIL_HI_MASK, 0xa5c);
  words[KRK_ERR_TIME_LO_WORD] = 0x01234567;
  words[KRK_ERR_TIME_HI_WORD] = 0xfedcba98;

  ErrorRecord record = decode_error(words);
  check("error type", record.type, KRK_REC_ERROR);
  check("error source", record.source, KRK_SRC_ACQUIRE_QUEUE | 7);
  check("error source index", record.source & KRK_SRC_INDEX_MASK, 7);
  check("error source base", record.source & KRK_SRC_BASE_MASK, KRK_SRC_ACQUIRE_QUEUE);
  check("error cause", record.cause, KRK_CAUSE_CHAIN_END);
  check("error detail", record.detail, 0xa5c13579bdfull);
  check("error detail accessor", krk_error_detail(words), record.detail);
  check("error detail width", KRK_DET_TIME_MASK, (1ull << KRK_ERR_DETAIL_BITS) - 1);
  check("error time", record.timestamp, 0xfedcba9801234567ull);
  check("error time accessor", krk_error_time(words), record.timestamp);
  check("ring phase set", words[KRK_REC_HEAD_WORD] >> 31, 1);
}

}  // namespace

int main() {
  std::printf("check the record fields of krk_regs.h against the testbench decoder\n");
  check_result();
  check_error();
  if (failures != 0) {
    std::printf("FAIL %d record fields differ\n", failures);
    return 1;
  }
  std::printf("PASS register header\n");
  return 0;
}
