/* Karakul-QRS register map */

#ifndef KRK_REGS_H
#define KRK_REGS_H

#include <stdint.h>

/* Sizes. Build software for a reduced chip with -DKRK_QUBITS=4. */
#ifndef KRK_QUBITS
#define KRK_QUBITS 16
#endif
#define KRK_N_FEEDLINES (KRK_QUBITS > 16 ? 3u : 2u)
#define KRK_N_CHANNELS (KRK_QUBITS * 1u)
#define KRK_N_SEQUENCERS (KRK_QUBITS * 1u)
#define KRK_N_PARITY 4u
#define KRK_IMEM_WORDS 4096u
#define KRK_WEIGHTS 1024u

/* Record, link and instruction format */
#define KRK_FORMAT_VERSION 2u
#define KRK_FORMAT_INDEX_BITS 5u
#define KRK_FORMAT_INDEX_MASK 0x1fu
#define KRK_FORMAT_UNITS 32u
#define KRK_FORMAT_MASK_BITS 32u

/* Windows */
#define KRK_WIN_GLOBAL 0x000000u
#define KRK_WIN_TIMEBASE 0x001000u
#define KRK_WIN_INGRESS 0x002000u
#define KRK_WIN_NCO 0x003000u
#define KRK_WIN_READOUT 0x004000u
#define KRK_WIN_ROUTER 0x005000u
#define KRK_WIN_LINK 0x006000u
#define KRK_WIN_DMA 0x007000u
#define KRK_WIN_CAPTURE 0x008000u
#define KRK_WIN_SEQUENCER 0x010000u
#define KRK_WIN_IMEM 0x100000u
#define KRK_WIN_WEIGHTS 0x200000u
#define KRK_WIN_CAPTURE_DATA 0x300000u

#define KRK_INGRESS_STRIDE 0x100u
#define KRK_NCO_STRIDE 0x20u
#define KRK_READOUT_STRIDE 0x80u
#define KRK_SEQUENCER_STRIDE 0x1000u
#define KRK_IMEM_STRIDE 0x8000u
#define KRK_WEIGHTS_STRIDE 0x1000u

/* Global */
#define KRK_ID 0x000u
#define KRK_ID_VALUE 0x4b524b31u
#define KRK_VERSION 0x004u
#define KRK_VERSION_FORMAT_LSB 24u
#define KRK_VERSION_FORMAT_MASK (0xffu << 24)
#define KRK_VERSION_SEQUENCERS_LSB 16u
#define KRK_VERSION_SEQUENCERS_MASK (0xffu << 16)
#define KRK_VERSION_CHANNELS_LSB 8u
#define KRK_VERSION_CHANNELS_MASK (0xffu << 8)
#define KRK_VERSION_FEEDLINES_LSB 0u
#define KRK_VERSION_FEEDLINES_MASK 0xffu
#define KRK_VERSION_VALUE_DRIVE                                                                   \
  ((KRK_FORMAT_VERSION << KRK_VERSION_FORMAT_LSB) | (KRK_N_SEQUENCERS << KRK_VERSION_SEQUENCERS_LSB) | \
   (KRK_N_CHANNELS << KRK_VERSION_CHANNELS_LSB))
#define KRK_VERSION_VALUE_FULL (KRK_VERSION_VALUE_DRIVE | (KRK_N_FEEDLINES << KRK_VERSION_FEEDLINES_LSB))
#define KRK_BUILD 0x008u
#define KRK_BUILD_FULL 0x1u
#define KRK_SCRATCH 0x00cu
#define KRK_IRQ_STATUS 0x010u
#define KRK_IRQ_ENABLE 0x014u
#define KRK_START_TIME_LO 0x020u
#define KRK_START_TIME_HI 0x024u
#define KRK_START_MASK 0x028u
#define KRK_SEQ_DONE_STATUS 0x030u
#define KRK_SEQ_HALT_STATUS 0x034u
#define KRK_ERROR_COUNT 0x040u
#define KRK_ERROR_DROP_COUNT 0x044u
#define KRK_LAST_ERROR0 0x050u
#define KRK_LAST_ERROR1 0x054u
#define KRK_LAST_ERROR2 0x058u
#define KRK_LAST_ERROR3 0x05cu

/* Interrupt causes */
#define KRK_IRQ_NOTIFY (1u << 0)
#define KRK_IRQ_SEQ_DONE (1u << 1)
#define KRK_IRQ_SEQ_HALT (1u << 2)
#define KRK_IRQ_SYNC_ALARM (1u << 3)
#define KRK_IRQ_LATE (1u << 4)
#define KRK_IRQ_INGRESS (1u << 5)
#define KRK_IRQ_BARRIER (1u << 6)
#define KRK_IRQ_DMA_ERROR (1u << 7)
#define KRK_IRQ_LINK (1u << 8)
#define KRK_IRQ_RECORD_DROP (1u << 9)
#define KRK_IRQ_ALL 0x3ffu

/* Timebase */
#define KRK_TB_TIME_LO 0x000u
#define KRK_TB_TIME_HI 0x004u
#define KRK_TB_LOAD_VALUE_LO 0x008u
#define KRK_TB_LOAD_VALUE_HI 0x00cu
#define KRK_TB_CTRL 0x010u
#define KRK_TB_CTRL_LOAD_NOW (1u << 0)
#define KRK_TB_CTRL_SYNC_ARM (1u << 1)
#define KRK_TB_CTRL_REALIGN (1u << 2)
#define KRK_TB_SYNC_WIDTH 0x014u
#define KRK_TB_SYNC_WIDTH_MASK 0xffu
#define KRK_TB_SYNC_WIDTH_RESET 4u
#define KRK_TB_SYNC_PERIOD 0x018u
#define KRK_TB_STATUS 0x01cu
#define KRK_TB_STATUS_ALIGNED (1u << 0)
#define KRK_TB_STATUS_ALARM (1u << 1)
#define KRK_TB_STATUS_ARMED (1u << 2)
#define KRK_TB_EPOCH 0x020u
#define KRK_TB_EPOCH_MASK 0x3u
#define KRK_TB_GLITCH_COUNT 0x024u
#define KRK_TB_ALARM_COUNT 0x028u
#define KRK_TB_MISSING_COUNT 0x02cu
#define KRK_TB_SYNC_COUNT 0x030u
#define KRK_TB_EXPECTED_LO 0x034u
#define KRK_TB_EXPECTED_HI 0x038u

/* Ingress, per feedline at KRK_WIN_INGRESS + f * KRK_INGRESS_STRIDE */
#define KRK_IN_DC_CTRL 0x000u
#define KRK_IN_DC_CTRL_RUN (1u << 0)
#define KRK_IN_DC_CTRL_SHIFT_LSB 8u
#define KRK_IN_DC_CTRL_SHIFT_MASK (0x1fu << 8)
#define KRK_IN_DC_CTRL_SHIFT_RESET 10u
#define KRK_IN_DC_VALUE 0x004u
#define KRK_IN_DC_VALUE_MASK 0x0fffffffu
#define KRK_IN_DC_VALUE_FRACTION 16u
#define KRK_IN_FROZEN_RUN 0x008u
#define KRK_IN_FROZEN_RUN_MASK 0xffffu
#define KRK_IN_OVERRANGE_COUNT 0x010u
#define KRK_IN_FULLSCALE_COUNT 0x014u
#define KRK_IN_FROZEN_COUNT 0x018u
#define KRK_IN_INVALID_COUNT 0x01cu
#define KRK_IN_FROZEN_LANES 0x020u
#define KRK_IN_FROZEN_LANES_MASK 0x3fu

/* NCO, per channel at KRK_WIN_NCO + c * KRK_NCO_STRIDE */
#define KRK_NCO_FREQ 0x000u
#define KRK_NCO_PHASE 0x004u
#define KRK_NCO_CTRL 0x008u
#define KRK_NCO_CTRL_FEEDLINE_LSB 0u
#define KRK_NCO_CTRL_FEEDLINE_MASK 0x3u

/* Integrator and discriminator, per channel at KRK_WIN_READOUT + c * KRK_READOUT_STRIDE */
#define KRK_RO_SHIFT 0x000u
#define KRK_RO_SHIFT_MASK 0x3fu
#define KRK_RO_M00 0x004u
#define KRK_RO_M01 0x008u
#define KRK_RO_M10 0x00cu
#define KRK_RO_M11 0x010u
#define KRK_RO_M_MASK 0xffffu
#define KRK_RO_M_ONE 0x4000u
#define KRK_RO_THRESHOLD0 0x014u
#define KRK_RO_THRESHOLD1 0x018u
#define KRK_RO_MARGIN 0x01cu
#define KRK_RO_MARGIN_MASK 0x7fffffffu
#define KRK_RO_COMMIT 0x020u
#define KRK_RO_COMMIT_ACTIVATE (1u << 0)
#define KRK_RO_STATUS 0x024u
#define KRK_RO_STATUS_BUSY_A (1u << 0)
#define KRK_RO_STATUS_BUSY_B (1u << 1)
#define KRK_RO_STATUS_HELD_LSB 4u
#define KRK_RO_STATUS_HELD_MASK (0xfu << 4)
#define KRK_RO_REFUSED_COUNT 0x028u
#define KRK_RO_RESULT_COUNT 0x02cu

/* Router */
#define KRK_RT_PARITY_OWNER(u) (0x000u + 4u * (u))
#define KRK_RT_PARITY_OWNER_ENABLE (1u << 8)
#define KRK_RT_PARITY_OWNER_SEQUENCER_MASK 0x1fu
#define KRK_RT_REMOTE_RECORD_ENABLE 0x020u
#define KRK_RT_LAST_RESULT(c, w) (0x100u + 16u * (c) + 4u * (w))

/* Feedback link */
#define KRK_LK_TX_CTRL 0x000u
#define KRK_LK_TX_CTRL_ENABLE (1u << 0)
#define KRK_LK_TX_CTRL_SOFT_RESET (1u << 1)
#define KRK_LK_TX_EXPORT_MASK 0x004u
#define KRK_LK_TX_PACKET_COUNT 0x008u
#define KRK_LK_TX_SEQUENCE 0x00cu
#define KRK_LK_TX_SEQUENCE_MASK 0xffffu
#define KRK_LK_TX_DROP_COUNT 0x010u
#define KRK_LK_RX_CTRL 0x020u
#define KRK_LK_RX_CTRL_ENABLE (1u << 0)
#define KRK_LK_RX_CTRL_SOFT_RESET (1u << 1)
#define KRK_LK_RX_PACKET_COUNT 0x024u
#define KRK_LK_RX_CRC_ERROR_COUNT 0x028u
#define KRK_LK_RX_FRAMING_ERROR_COUNT 0x02cu
#define KRK_LK_RX_GAP_COUNT 0x030u
#define KRK_LK_RX_SEQUENCE 0x034u
#define KRK_LK_RX_SEQUENCE_EXPECTED (1u << 16)
#define KRK_LK_RX_SEQUENCE_NUMBER_MASK 0xffffu
#define KRK_LK_RX_VERSION_ERROR_COUNT 0x038u
#define KRK_LK_RX_CHANNEL_DROP_COUNT 0x03cu

/* Link packet words: header, result words of two entries and trailer */
#define KRK_LINK_SEQUENCE_LSB 48u
#define KRK_LINK_SEQUENCE_MASK 0xffffu
#define KRK_LINK_COUNT_LSB 40u
#define KRK_LINK_COUNT_MASK 0xffu
#define KRK_LINK_COUNT_MAX 16u
#define KRK_LINK_DROPS_LSB 32u
#define KRK_LINK_DROPS_MASK 0xffu
#define KRK_LINK_VERSION_LSB 24u
#define KRK_LINK_VERSION_MASK 0xffu
#define KRK_LINK_CRC_MASK 0xffffu
#define KRK_LINK_CRC_POLYNOMIAL 0x1021u
#define KRK_LINK_CRC_INITIAL 0xffffu

/* Link result entry */
#define KRK_LINK_ENTRY_CHANNEL_LSB 27u
#define KRK_LINK_ENTRY_CHANNEL_MASK (0x1fu << 27)
#define KRK_LINK_ENTRY_SERIAL_LSB 23u
#define KRK_LINK_ENTRY_SERIAL_MASK (0xfu << 23)
#define KRK_LINK_ENTRY_STATE_LSB 21u
#define KRK_LINK_ENTRY_STATE_MASK (0x3u << 21)
#define KRK_LINK_ENTRY_FLAGS_LSB 15u
#define KRK_LINK_ENTRY_FLAGS_MASK (0x3fu << 15)
#define KRK_LINK_ENTRY_TIME_BITS 15u
#define KRK_LINK_ENTRY_TIME_MASK 0x7fffu

/* Result DMA and notification */
#define KRK_DMA_CTRL 0x000u
#define KRK_DMA_CTRL_ENABLE (1u << 0)
#define KRK_DMA_CTRL_SOFT_RESET (1u << 1)
#define KRK_DMA_STATUS 0x004u
#define KRK_DMA_STATUS_ERROR (1u << 0)
#define KRK_DMA_STATUS_BUSY (1u << 1)
#define KRK_DMA_STATUS_ARMED (1u << 2)
#define KRK_DMA_RING_BASE_LO 0x008u
#define KRK_DMA_RING_BASE_HI 0x00cu
#define KRK_DMA_RING_BASE_LO_MASK 0xfffff000u
#define KRK_DMA_RING_SIZE 0x010u
#define KRK_DMA_RING_SIZE_MIN 16u
#define KRK_DMA_RING_SIZE_MAX (1u << 20)
#define KRK_DMA_HEAD 0x014u
#define KRK_DMA_TAIL 0x018u
#define KRK_DMA_DROP_COUNT 0x01cu
#define KRK_DMA_COALESCE_COUNT 0x020u
#define KRK_DMA_COALESCE_TIMER 0x024u
#define KRK_DMA_NOTIFY_ARM 0x028u
#define KRK_DMA_NOTIFY_ARM_ENABLE (1u << 0)
#define KRK_DMA_PENDING 0x02cu
#define KRK_DMA_RECORD_DROP_COUNT 0x030u

/* Capture */
#define KRK_CAP_CTRL 0x000u
#define KRK_CAP_CTRL_START (1u << 0)
#define KRK_CAP_CTRL_ON_WINDOW (1u << 1)
#define KRK_CAP_CTRL_SOURCE_CHANNEL (1u << 2)
#define KRK_CAP_CTRL_SOFT_RESET (1u << 3)
#define KRK_CAP_CTRL_SELECT_LSB 8u
#define KRK_CAP_CTRL_SELECT_MASK (0x1fu << 8)
#define KRK_CAP_CTRL_TRIGGER_LSB 16u
#define KRK_CAP_CTRL_TRIGGER_MASK (0x1fu << 16)
#define KRK_CAP_STATUS 0x004u
#define KRK_CAP_STATUS_BUSY (1u << 0)
#define KRK_CAP_STATUS_DONE (1u << 1)
#define KRK_CAP_STATUS_ARMED (1u << 2)
#define KRK_CAP_START_TIME_LO 0x008u
#define KRK_CAP_START_TIME_HI 0x00cu
#define KRK_CAP_COUNT 0x010u
#define KRK_CAP_COUNT_MASK 0xfffu
#define KRK_CAP_ENTRIES 2048u

/* Capture entry bits, counted across words 0 to 2 of an entry */
#define KRK_CAP_RAW_SAMPLE_BITS 12u
#define KRK_CAP_RAW_SAMPLE_LSB(k) (12u * (k))
#define KRK_CAP_RAW_OVERRANGE_LSB(k) (72u + (k))
#define KRK_CAP_MIX_BITS 22u
#define KRK_CAP_MIX_I_LSB 0u
#define KRK_CAP_MIX_Q_LSB 22u
#define KRK_CAP_MIX_TAINT_LSB 44u
#define KRK_CAP_MIX_VALID_LSB 45u

/* Sequencer, per sequencer at KRK_WIN_SEQUENCER + s * KRK_SEQUENCER_STRIDE */
#define KRK_SQ_CTRL 0x000u
#define KRK_SQ_CTRL_START (1u << 0)
#define KRK_SQ_CTRL_STOP (1u << 1)
#define KRK_SQ_CTRL_SOFT_RESET (1u << 2)
#define KRK_SQ_CTRL_LATE_FIRE (1u << 3)
#define KRK_SQ_STATUS 0x004u
#define KRK_SQ_STATUS_STATE_MASK 0x7u
#define KRK_SQ_STATUS_CAUSE_LSB 8u
#define KRK_SQ_STATUS_CAUSE_MASK (0xffu << 8)
#define KRK_SQ_PC 0x008u
#define KRK_SQ_PC_MASK 0xfffu
#define KRK_SQ_START_PC 0x00cu
#define KRK_SQ_CURSOR_LO 0x010u
#define KRK_SQ_CURSOR_HI 0x014u
#define KRK_SQ_CURSOR_PHASE 0x018u
#define KRK_SQ_CURSOR_PHASE_MASK 0x7u
#define KRK_SQ_PARITY_INJECT 0x01cu
#define KRK_SQ_PARITY_INJECT_ENABLE (1u << 0)
#define KRK_SQ_FRAME(f) (0x020u + 4u * (f))
#define KRK_SQ_FRAME_MASK 0xffffu
#define KRK_SQ_REG(r) (0x040u + 4u * (r))
#define KRK_SQ_TQ_STATUS 0x080u
#define KRK_SQ_TQ_NEXT_DEADLINE 0x084u
#define KRK_SQ_TQ_LATE_COUNT 0x088u
#define KRK_SQ_TQ_CANCEL_MISS 0x08cu
#define KRK_SQ_AQ_STATUS 0x090u
#define KRK_SQ_AQ_NEXT_DEADLINE 0x094u
#define KRK_SQ_AQ_LATE_COUNT 0x098u
#define KRK_SQ_AQ_CANCEL_MISS 0x09cu
#define KRK_SQ_QUEUE_CANCEL 0x0a0u
#define KRK_SQ_QUEUE_CANCEL_ID_MASK 0xffu
#define KRK_SQ_QUEUE_CANCEL_TRIGGER (1u << 8)
#define KRK_SQ_QUEUE_CANCEL_ACQUIRE (1u << 9)
#define KRK_SQ_QUEUE_FLUSH 0x0a4u
#define KRK_SQ_QUEUE_FLUSH_TRIGGER (1u << 0)
#define KRK_SQ_QUEUE_FLUSH_ACQUIRE (1u << 1)

/* Fields of KRK_SQ_TQ_STATUS and KRK_SQ_AQ_STATUS */
#define KRK_SQ_QUEUE_STATUS_COUNT_MASK 0x1fu
#define KRK_SQ_QUEUE_STATUS_HEAD_VALID (1u << 8)
#define KRK_SQ_QUEUE_STATUS_HEAD_PHASE_LSB 16u
#define KRK_SQ_QUEUE_STATUS_HEAD_PHASE_MASK (0x7u << 16)

/* Sequencer states */
#define KRK_SEQ_IDLE 0u
#define KRK_SEQ_RUNNING 1u
#define KRK_SEQ_WAITING 2u
#define KRK_SEQ_BARRIER 3u
#define KRK_SEQ_DONE 4u
#define KRK_SEQ_HALTED 5u
#define KRK_SEQ_RESET 6u

/* Memory windows */
#define KRK_IMEM_ADDR(s, n) (KRK_WIN_IMEM + (s) * KRK_IMEM_STRIDE + 8u * (n))
#define KRK_WEIGHT_ADDR(c, n) (KRK_WIN_WEIGHTS + (c) * KRK_WEIGHTS_STRIDE + 4u * (n))
#define KRK_CAPTURE_ADDR(n, w) (KRK_WIN_CAPTURE_DATA + 16u * (n) + 4u * (w))
#define KRK_IMEM_HIGH_HALF 4u
#define KRK_WEIGHT_REAL_MASK 0xffffu
#define KRK_WEIGHT_IMAG_LSB 16u
#define KRK_WEIGHT_IMAG_MASK (0xffffu << 16)

/* Result flags, bits 112:103 of a result record and 11:2 of the WAIT word */
#define KRK_FLAG_ERASURE (1u << 0)
#define KRK_FLAG_TAINT (1u << 1)
#define KRK_FLAG_INVALID (1u << 2)
#define KRK_FLAG_SYNC (1u << 3)
#define KRK_FLAG_LATE (1u << 4)
#define KRK_FLAG_REFUSED (1u << 5)
#define KRK_FLAG_CLIP (1u << 6)
#define KRK_FLAG_REMOTE (1u << 7)
#define KRK_FLAG_TIMEOUT (1u << 8)
#define KRK_FLAG_LINK_GAP (1u << 9)
#define KRK_FLAGS_MASK 0x3ffu

/* WAIT destination word */
#define KRK_WAIT_STATE_MASK 0x3u
#define KRK_WAIT_FLAGS_LSB 2u
#define KRK_WAIT_FLAGS_MASK (0x3ffu << 2)

/* Records, 16 bytes on the ring, word w at byte 4 * w, word 0 holding bits 31:0 */
#define KRK_RECORD_BYTES 16u
#define KRK_RECORD_WORDS 4u

#define KRK_REC_NONE 0u
#define KRK_REC_RESULT 1u
#define KRK_REC_REMOTE 2u
#define KRK_REC_ERROR 4u
#define KRK_REC_OVERFLOW 5u

/* Fields of every record, in word 3 */
#define KRK_REC_HEAD_WORD 3u
#define KRK_REC_PHASE (1u << 31)
#define KRK_REC_TYPE_LSB 28u
#define KRK_REC_TYPE_MASK (0x7u << 28)

/* Result record, local or remote */
#define KRK_RES_TAG_WORD 3u
#define KRK_RES_TAG_LSB 19u
#define KRK_RES_TAG_MASK (0x1ffu << 19)
#define KRK_RES_CHANNEL_LSB 23u
#define KRK_RES_CHANNEL_MASK (0x1fu << 23)
#define KRK_RES_SERIAL_LSB 19u
#define KRK_RES_SERIAL_MASK (0xfu << 19)
#define KRK_RES_STATE_WORD 3u
#define KRK_RES_STATE_LSB 17u
#define KRK_RES_STATE_MASK (0x3u << 17)
#define KRK_RES_FLAGS_WORD 3u
#define KRK_RES_FLAGS_LSB 7u
#define KRK_RES_FLAGS_MASK (0x3ffu << 7)
#define KRK_RES_EPOCH_WORD 3u
#define KRK_RES_EPOCH_LSB 5u
#define KRK_RES_EPOCH_MASK (0x3u << 5)
#define KRK_RES_IQ_BITS 24u
#define KRK_RES_I_WORD 2u
#define KRK_RES_I_LSB 0u
#define KRK_RES_I_MASK 0xffffffu
#define KRK_RES_Q_WORD 1u
#define KRK_RES_Q_LSB 8u
#define KRK_RES_Q_MASK (0xffffffu << 8)
#define KRK_RES_OPEN_TIME_BITS 40u
#define KRK_RES_OPEN_TIME_LO_WORD 0u
#define KRK_RES_OPEN_TIME_HI_WORD 1u
#define KRK_RES_OPEN_TIME_HI_MASK 0xffu

/* Error record */
#define KRK_ERR_SOURCE_WORD 3u
#define KRK_ERR_SOURCE_LSB 19u
#define KRK_ERR_SOURCE_MASK (0x1ffu << 19)
#define KRK_ERR_UNIT_LSB 24u
#define KRK_ERR_UNIT_MASK (0xfu << 24)
#define KRK_ERR_INSTANCE_LSB 19u
#define KRK_ERR_INSTANCE_MASK (0x1fu << 19)
#define KRK_ERR_CAUSE_WORD 3u
#define KRK_ERR_CAUSE_LSB 11u
#define KRK_ERR_CAUSE_MASK (0xffu << 11)
#define KRK_ERR_DETAIL_BITS 43u
#define KRK_ERR_DETAIL_LO_WORD 2u
#define KRK_ERR_DETAIL_HI_WORD 3u
#define KRK_ERR_DETAIL_HI_MASK 0x7ffu
#define KRK_ERR_TIME_LO_WORD 0u
#define KRK_ERR_TIME_HI_WORD 1u

/* Overflow record */
#define KRK_OVF_RING_DROPS_WORD 0u
#define KRK_OVF_PATH_DROPS_WORD 1u

/* Error source units. The 9-bit source in bits 123:115 is {unit, instance}. */
#define KRK_SRC_SEQUENCER 0x0u
#define KRK_SRC_TRIGGER_QUEUE 0x1u
#define KRK_SRC_ACQUIRE_QUEUE 0x2u
#define KRK_SRC_INGRESS 0x3u
#define KRK_SRC_TIMEBASE 0x4u
#define KRK_SRC_BARRIER 0x5u
#define KRK_SRC_LINK_RX 0x6u
#define KRK_SRC_LINK_TX 0x7u
#define KRK_SRC_INTEGRATOR 0x9u
#define KRK_SRC_UNIT_SHIFT 5u
#define KRK_SRC_INSTANCE_MASK 0x1fu
#define KRK_SRC_LINK_RX_CHANNEL_INSTANCE 1u
#define KRK_SOURCE(unit, instance) (((unit) << KRK_SRC_UNIT_SHIFT) | ((instance) & KRK_SRC_INSTANCE_MASK))

/* Error causes */
#define KRK_CAUSE_ILLEGAL_INSTRUCTION 0x01u
#define KRK_CAUSE_IMEM_PARITY 0x02u
#define KRK_CAUSE_PC_RANGE 0x03u
#define KRK_CAUSE_TIMELINE 0x04u
#define KRK_CAUSE_NOT_OWNER 0x05u
#define KRK_CAUSE_ACQUIRE_ILLEGAL 0x06u
#define KRK_CAUSE_LATE_EVENT 0x10u
#define KRK_CAUSE_CHAIN_END 0x11u
#define KRK_CAUSE_FROZEN_LANE 0x20u
#define KRK_CAUSE_SYNC_ALARM 0x30u
#define KRK_CAUSE_SYNC_MISSING 0x31u
#define KRK_CAUSE_BARRIER_BROKEN 0x40u
#define KRK_CAUSE_BARRIER_TIMEOUT 0x41u
#define KRK_CAUSE_LINK_CRC 0x50u
#define KRK_CAUSE_LINK_FRAMING 0x51u
#define KRK_CAUSE_LINK_GAP 0x52u
#define KRK_CAUSE_LINK_TX_DROP 0x53u
#define KRK_CAUSE_LINK_VERSION 0x54u
#define KRK_CAUSE_LINK_CHANNEL 0x55u
#define KRK_CAUSE_ACQUIRE_REFUSED 0x60u
#define KRK_CAUSE_ACQUIRE_RETIRED 0x61u

/* Opcodes, bits 63:58 of an instruction and the opcode detail of a halt */
#define KRK_OPCODE_LSB 58u
#define KRK_OP_NOP 0x00u
#define KRK_OP_HALT 0x01u
#define KRK_OP_JUMP 0x02u
#define KRK_OP_BRANCH 0x03u
#define KRK_OP_DBNZ 0x04u
#define KRK_OP_ALU 0x08u
#define KRK_OP_ALUI 0x09u
#define KRK_OP_ADVANCE 0x10u
#define KRK_OP_ADVANCE_R 0x11u
#define KRK_OP_CURSOR_SYNC 0x12u
#define KRK_OP_PLAY 0x18u
#define KRK_OP_ACQUIRE 0x19u
#define KRK_OP_CANCEL 0x1au
#define KRK_OP_FRAME_ADD 0x20u
#define KRK_OP_FRAME_ADD_R 0x21u
#define KRK_OP_ARM 0x28u
#define KRK_OP_ARM_PARITY 0x29u
#define KRK_OP_WAIT 0x2au
#define KRK_OP_BARRIER 0x30u

/* Instruction fields of the 5-bit indices and the mask registers */
#define KRK_ARM_INDEX_LSB 49u
#define KRK_ARM_INDEX_MASK (0x1full << 49)
#define KRK_ARM_SERIAL_LSB 45u
#define KRK_ARM_SERIAL_MASK (0xfull << 45)
#define KRK_ARM_PARITY_RS_LSB 50u
#define KRK_ARM_PARITY_RS_MASK (0xfull << 50)
#define KRK_ARM_PARITY_RT_LSB 46u
#define KRK_ARM_PARITY_RT_MASK (0xfull << 46)
#define KRK_BARRIER_RS_LSB 50u
#define KRK_BARRIER_RS_MASK (0xfull << 50)

/* Detail fields, as bits of the 43-bit detail that krk_error_detail returns */
#define KRK_DET_OPCODE_LSB 12u
#define KRK_DET_OPCODE_MASK (0x3full << 12)
#define KRK_DET_PC_MASK 0xfffull
#define KRK_DET_EVENT_ID_LSB 32u
#define KRK_DET_EVENT_ID_MASK (0xffull << 32)
#define KRK_DET_DEADLINE_MASK 0xffffffffull
#define KRK_DET_LANE_LSB 12u
#define KRK_DET_LANE_MASK (0x7ull << 12)
#define KRK_DET_CODE_MASK 0xfffull
#define KRK_DET_TIME_MASK 0x7ffffffffffull
#define KRK_DET_BARRIER_MEMBERS_MASK 0xffffffffull
#define KRK_DET_SEQUENCE_MASK 0xffffull
#define KRK_DET_WORD_COUNT_MASK 0xffffull
#define KRK_DET_GAP_DROPS_LSB 32u
#define KRK_DET_GAP_DROPS_MASK (0xffull << 32)
#define KRK_DET_GAP_EXPECTED_LSB 16u
#define KRK_DET_GAP_EXPECTED_MASK (0xffffull << 16)
#define KRK_DET_GAP_RECEIVED_MASK 0xffffull
#define KRK_DET_DROP_CHANNELS_MASK 0xffffffffull
#define KRK_DET_VERSION_LSB 16u
#define KRK_DET_VERSION_MASK (0xffull << 16)
#define KRK_DET_CHANNEL_DROPS_LSB 32u
#define KRK_DET_CHANNEL_DROPS_MASK (0x1full << 32)
#define KRK_DET_CHANNEL_LOWEST_LSB 24u
#define KRK_DET_CHANNEL_LOWEST_MASK (0x1full << 24)
#define KRK_DET_SERIAL_LSB 32u
#define KRK_DET_SERIAL_MASK (0xfull << 32)

static inline uint32_t krk_ingress_reg(uint32_t f, uint32_t off) { return KRK_WIN_INGRESS + f * KRK_INGRESS_STRIDE + off; }
static inline uint32_t krk_nco_reg(uint32_t c, uint32_t off) { return KRK_WIN_NCO + c * KRK_NCO_STRIDE + off; }
static inline uint32_t krk_readout_reg(uint32_t c, uint32_t off) { return KRK_WIN_READOUT + c * KRK_READOUT_STRIDE + off; }
static inline uint32_t krk_seq_reg(uint32_t s, uint32_t off) { return KRK_WIN_SEQUENCER + s * KRK_SEQUENCER_STRIDE + off; }

static inline uint32_t krk_record_type(const uint32_t words[4]) { return (words[KRK_REC_HEAD_WORD] & KRK_REC_TYPE_MASK) >> KRK_REC_TYPE_LSB; }
static inline uint64_t krk_result_open_time(const uint32_t words[4]) {
  return ((uint64_t)(words[KRK_RES_OPEN_TIME_HI_WORD] & KRK_RES_OPEN_TIME_HI_MASK) << 32) | words[KRK_RES_OPEN_TIME_LO_WORD];
}
/* Shift the field to the top and divide to sign-extend it, because a right
   shift of a negative value is implementation-defined in C */
static inline int32_t krk_result_i(const uint32_t words[4]) {
  return (int32_t)((words[KRK_RES_I_WORD] & KRK_RES_I_MASK) << 8) / 256;
}
static inline int32_t krk_result_q(const uint32_t words[4]) {
  return (int32_t)(words[KRK_RES_Q_WORD] & KRK_RES_Q_MASK) / 256;
}
static inline uint32_t krk_error_source(const uint32_t words[4]) {
  return (words[KRK_ERR_SOURCE_WORD] & KRK_ERR_SOURCE_MASK) >> KRK_ERR_SOURCE_LSB;
}
static inline uint32_t krk_error_unit(const uint32_t words[4]) {
  return (words[KRK_ERR_SOURCE_WORD] & KRK_ERR_UNIT_MASK) >> KRK_ERR_UNIT_LSB;
}
static inline uint32_t krk_error_instance(const uint32_t words[4]) {
  return (words[KRK_ERR_SOURCE_WORD] & KRK_ERR_INSTANCE_MASK) >> KRK_ERR_INSTANCE_LSB;
}
static inline uint64_t krk_error_detail(const uint32_t words[4]) {
  return ((uint64_t)(words[KRK_ERR_DETAIL_HI_WORD] & KRK_ERR_DETAIL_HI_MASK) << 32) | words[KRK_ERR_DETAIL_LO_WORD];
}
static inline uint64_t krk_error_time(const uint32_t words[4]) {
  return ((uint64_t)words[KRK_ERR_TIME_HI_WORD] << 32) | words[KRK_ERR_TIME_LO_WORD];
}

#endif
