/* Karakul-QRS register map */

#ifndef KRK_REGS_H
#define KRK_REGS_H

#include <stdint.h>

/* Sizes */
#define KRK_N_FEEDLINES 2u
#define KRK_N_CHANNELS 16u
#define KRK_N_SEQUENCERS 16u
#define KRK_N_PARITY 4u
#define KRK_IMEM_WORDS 4096u
#define KRK_WEIGHTS 1024u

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
#define KRK_TB_SYNC_PERIOD 0x018u
#define KRK_TB_STATUS 0x01cu
#define KRK_TB_STATUS_ALIGNED (1u << 0)
#define KRK_TB_STATUS_ALARM (1u << 1)
#define KRK_TB_STATUS_ARMED (1u << 2)
#define KRK_TB_EPOCH 0x020u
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
#define KRK_IN_DC_VALUE 0x004u
#define KRK_IN_FROZEN_RUN 0x008u
#define KRK_IN_OVERRANGE_COUNT 0x010u
#define KRK_IN_FULLSCALE_COUNT 0x014u
#define KRK_IN_FROZEN_COUNT 0x018u
#define KRK_IN_INVALID_COUNT 0x01cu
#define KRK_IN_FROZEN_LANES 0x020u

/* NCO, per channel at KRK_WIN_NCO + c * KRK_NCO_STRIDE */
#define KRK_NCO_FREQ 0x000u
#define KRK_NCO_PHASE 0x004u
#define KRK_NCO_CTRL 0x008u
#define KRK_NCO_CTRL_FEEDLINE (1u << 0)

/* Integrator and discriminator, per channel at KRK_WIN_READOUT + c * KRK_READOUT_STRIDE */
#define KRK_RO_SHIFT 0x000u
#define KRK_RO_M00 0x004u
#define KRK_RO_M01 0x008u
#define KRK_RO_M10 0x00cu
#define KRK_RO_M11 0x010u
#define KRK_RO_THRESHOLD0 0x014u
#define KRK_RO_THRESHOLD1 0x018u
#define KRK_RO_MARGIN 0x01cu
#define KRK_RO_COMMIT 0x020u
#define KRK_RO_STATUS 0x024u
#define KRK_RO_REFUSED_COUNT 0x028u
#define KRK_RO_RESULT_COUNT 0x02cu

/* Router */
#define KRK_RT_PARITY_OWNER(u) (0x000u + 4u * (u))
#define KRK_RT_PARITY_OWNER_ENABLE (1u << 4)
#define KRK_RT_REMOTE_RECORD_ENABLE 0x020u
#define KRK_RT_LAST_RESULT(c, w) (0x100u + 16u * (c) + 4u * (w))

/* Feedback link */
#define KRK_LK_TX_CTRL 0x000u
#define KRK_LK_TX_CTRL_ENABLE (1u << 0)
#define KRK_LK_TX_CTRL_SOFT_RESET (1u << 1)
#define KRK_LK_TX_EXPORT_MASK 0x004u
#define KRK_LK_TX_PACKET_COUNT 0x008u
#define KRK_LK_TX_SEQUENCE 0x00cu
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
#define KRK_DMA_RING_SIZE 0x010u
#define KRK_DMA_HEAD 0x014u
#define KRK_DMA_TAIL 0x018u
#define KRK_DMA_DROP_COUNT 0x01cu
#define KRK_DMA_COALESCE_COUNT 0x020u
#define KRK_DMA_COALESCE_TIMER 0x024u
#define KRK_DMA_NOTIFY_ARM 0x028u
#define KRK_DMA_PENDING 0x02cu
#define KRK_DMA_RECORD_DROP_COUNT 0x030u

/* Capture */
#define KRK_CAP_CTRL 0x000u
#define KRK_CAP_CTRL_START (1u << 0)
#define KRK_CAP_CTRL_ON_WINDOW (1u << 1)
#define KRK_CAP_CTRL_SOURCE_CHANNEL (1u << 2)
#define KRK_CAP_CTRL_SOFT_RESET (1u << 3)
#define KRK_CAP_CTRL_SELECT_LSB 8u
#define KRK_CAP_CTRL_TRIGGER_LSB 12u
#define KRK_CAP_STATUS 0x004u
#define KRK_CAP_STATUS_BUSY (1u << 0)
#define KRK_CAP_STATUS_DONE (1u << 1)
#define KRK_CAP_STATUS_ARMED (1u << 2)
#define KRK_CAP_START_TIME_LO 0x008u
#define KRK_CAP_START_TIME_HI 0x00cu
#define KRK_CAP_COUNT 0x010u
#define KRK_CAP_ENTRIES 2048u

/* Sequencer, per sequencer at KRK_WIN_SEQUENCER + s * KRK_SEQUENCER_STRIDE */
#define KRK_SQ_CTRL 0x000u
#define KRK_SQ_CTRL_START (1u << 0)
#define KRK_SQ_CTRL_STOP (1u << 1)
#define KRK_SQ_CTRL_SOFT_RESET (1u << 2)
#define KRK_SQ_CTRL_LATE_FIRE (1u << 3)
#define KRK_SQ_STATUS 0x004u
#define KRK_SQ_STATUS_STATE_MASK 0x7u
#define KRK_SQ_STATUS_CAUSE_LSB 8u
#define KRK_SQ_PC 0x008u
#define KRK_SQ_START_PC 0x00cu
#define KRK_SQ_CURSOR_LO 0x010u
#define KRK_SQ_CURSOR_HI 0x014u
#define KRK_SQ_CURSOR_PHASE 0x018u
#define KRK_SQ_PARITY_INJECT 0x01cu
#define KRK_SQ_FRAME(f) (0x020u + 4u * (f))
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
#define KRK_SQ_QUEUE_CANCEL_TRIGGER (1u << 8)
#define KRK_SQ_QUEUE_CANCEL_ACQUIRE (1u << 9)
#define KRK_SQ_QUEUE_FLUSH 0x0a4u
#define KRK_SQ_QUEUE_FLUSH_TRIGGER (1u << 0)
#define KRK_SQ_QUEUE_FLUSH_ACQUIRE (1u << 1)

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

static inline uint32_t krk_ingress_reg(uint32_t f, uint32_t off) { return KRK_WIN_INGRESS + f * KRK_INGRESS_STRIDE + off; }
static inline uint32_t krk_nco_reg(uint32_t c, uint32_t off) { return KRK_WIN_NCO + c * KRK_NCO_STRIDE + off; }
static inline uint32_t krk_readout_reg(uint32_t c, uint32_t off) { return KRK_WIN_READOUT + c * KRK_READOUT_STRIDE + off; }
static inline uint32_t krk_seq_reg(uint32_t s, uint32_t off) { return KRK_WIN_SEQUENCER + s * KRK_SEQUENCER_STRIDE + off; }

#endif
