/* Handloom-TDC registers */

#ifndef HL_TDC_REGS_H
#define HL_TDC_REGS_H

#include <stdint.h>

/* Global registers */
#define HL_TDC_BUILD_ID                    0x00000u
#define HL_TDC_SCRATCH                     0x00004u
#define HL_TDC_APPLY                       0x00008u
#define HL_TDC_SOFT_RESET                  0x0000Cu
#define HL_TDC_STATUS                      0x00010u
#define HL_TDC_IRQ_STATUS                  0x00014u
#define HL_TDC_IRQ_ENABLE                  0x00018u
#define HL_TDC_COARSE_LO                   0x00020u
#define HL_TDC_COARSE_HI                   0x00024u
#define HL_TDC_LOAD_LO                     0x00028u
#define HL_TDC_LOAD_HI                     0x0002Cu
#define HL_TDC_LOAD                        0x00030u
#define HL_TDC_EPOCH                       0x00034u
#define HL_TDC_CAL_SELECT                  0x00038u
#define HL_TDC_ERROR                       0x0003Cu
#define HL_TDC_DMA_CTRL                    0x00040u
#define HL_TDC_DMA_STATUS                  0x00044u
#define HL_TDC_RING_BASE_LO                0x00048u
#define HL_TDC_RING_BASE_HI                0x0004Cu
#define HL_TDC_RING_SIZE                   0x00050u
#define HL_TDC_RING_HEAD                   0x00054u
#define HL_TDC_RING_TAIL                   0x00058u
#define HL_TDC_IRQ_THRESHOLD               0x0005Cu
#define HL_TDC_IRQ_TIMER                   0x00060u
#define HL_TDC_FLUSH_TIMEOUT               0x00064u
#define HL_TDC_DMA_ERROR_LO                0x00068u
#define HL_TDC_DMA_ERROR_HI                0x0006Cu
#define HL_TDC_STREAM_CTRL                 0x00070u
#define HL_TDC_TABLE_SELECT                0x00080u
#define HL_TDC_TABLE_DATA                  0x00084u
#define HL_TDC_WINDOW_DATA                 0x00088u
#define HL_TDC_TABLE_SWAP                  0x0008Cu
#define HL_TDC_TABLE_STATUS                0x00090u

/* Channel registers, at HL_TDC_CH(channel, offset) */
#define HL_TDC_CH_BASE                     0x00100u
#define HL_TDC_CH_STRIDE                   0x00040u
#define HL_TDC_CH(channel, offset)  (HL_TDC_CH_BASE + HL_TDC_CH_STRIDE * (uint32_t)(channel) + (uint32_t)(offset))

#define HL_TDC_CH_CTRL                     0x00u
#define HL_TDC_CH_OFFSET                   0x04u
#define HL_TDC_CH_DEAD_TIME                0x08u
#define HL_TDC_CH_DIVIDER                  0x0Cu
#define HL_TDC_CH_STATUS                   0x10u
#define HL_TDC_CH_QUEUE_LEVEL              0x14u
#define HL_TDC_CH_ACCEPTED_LO              0x18u
#define HL_TDC_CH_ACCEPTED_HI              0x1Cu
#define HL_TDC_CH_FILTERED_LO              0x20u
#define HL_TDC_CH_FILTERED_HI              0x24u
#define HL_TDC_CH_LOST_LO                  0x28u
#define HL_TDC_CH_LOST_HI                  0x2Cu
#define HL_TDC_CH_MISS_LO                  0x30u
#define HL_TDC_CH_MISS_HI                  0x34u
#define HL_TDC_CH_MISSING_LO               0x38u
#define HL_TDC_CH_MISSING_HI               0x3Cu

/* Heralded filter registers, at HL_TDC_HF(filter, offset) */
#define HL_TDC_HF_BASE                     0x00C00u
#define HL_TDC_HF_STRIDE                   0x00020u
#define HL_TDC_HF_FILTERS                  4u
#define HL_TDC_HF(filter, offset)  (HL_TDC_HF_BASE + HL_TDC_HF_STRIDE * (uint32_t)(filter) + (uint32_t)(offset))

#define HL_TDC_HF_CTRL                     0x00u
#define HL_TDC_HF_HERALD_MASK              0x04u
#define HL_TDC_HF_FILTERED_MASK            0x08u
#define HL_TDC_HF_WIDTH                    0x0Cu
#define HL_TDC_HF_HERALDS_LO               0x10u
#define HL_TDC_HF_HERALDS_HI               0x14u
#define HL_TDC_HF_DROPPED_LO               0x18u
#define HL_TDC_HF_DROPPED_HI               0x1Cu

/* Analysis units, reserved and answered with SLVERR until built */
#define HL_TDC_CAL_BASE                    0x00800u
#define HL_TDC_MSR_BASE                    0x01000u
#define HL_TDC_MSR_STRIDE                  0x00100u
#define HL_TDC_HST_BASE                    0x02000u
#define HL_TDC_WND_BASE                    0x03000u
#define HL_TDC_BIN_BASE                    0x40000u
#define HL_TDC_BIN_BANK_STRIDE             0x10000u

/* Reset values */
#define HL_TDC_SCRATCH_RESET               0x00000000u
#define HL_TDC_IRQ_ENABLE_RESET            0x00000000u
#define HL_TDC_LOAD_LO_RESET               0x00000000u
#define HL_TDC_LOAD_HI_RESET               0x00000000u
#define HL_TDC_CAL_SELECT_RESET            0x00000000u
#define HL_TDC_DMA_CTRL_RESET              0x00000000u
#define HL_TDC_RING_BASE_LO_RESET          0x00000000u
#define HL_TDC_RING_BASE_HI_RESET          0x00000000u
#define HL_TDC_RING_SIZE_RESET             13u
#define HL_TDC_RING_TAIL_RESET             0x00000000u
#define HL_TDC_IRQ_THRESHOLD_RESET         0x00000000u
#define HL_TDC_IRQ_TIMER_RESET             0x00000000u
#define HL_TDC_FLUSH_TIMEOUT_RESET         0x00000000u
#define HL_TDC_STREAM_CTRL_RESET           0x00000000u
#define HL_TDC_TABLE_SELECT_RESET          0x00000000u
#define HL_TDC_CH_CTRL_RESET               0x0000000Cu
#define HL_TDC_CH_OFFSET_RESET             0x00000000u
#define HL_TDC_CH_DEAD_TIME_RESET          0x00000000u
#define HL_TDC_CH_DIVIDER_RESET            0x00000000u
#define HL_TDC_HF_CTRL_RESET               0x00000000u
#define HL_TDC_HF_HERALD_MASK_RESET        0x00000000u
#define HL_TDC_HF_FILTERED_MASK_RESET      0x00000000u
#define HL_TDC_HF_WIDTH_RESET              0x00000000u

/* BUILD_ID */
#define HL_TDC_BUILD_MAGIC                 0x48u
#define HL_TDC_BUILD_VERSION               0x11u    /* release 1.1 */
#define HL_TDC_BUILD_VERSION_MAJOR         1u
#define HL_TDC_BUILD_VERSION_MINOR         1u
#define HL_TDC_BUILD_MAGIC_SHIFT           24
#define HL_TDC_BUILD_MAGIC_MASK            0xFF000000u
#define HL_TDC_BUILD_VERSION_SHIFT         16
#define HL_TDC_BUILD_VERSION_MASK          0x00FF0000u
#define HL_TDC_BUILD_MAJOR_SHIFT           20
#define HL_TDC_BUILD_MAJOR_MASK            0x00F00000u
#define HL_TDC_BUILD_MINOR_SHIFT           16
#define HL_TDC_BUILD_MINOR_MASK            0x000F0000u
#define HL_TDC_BUILD_CHANNELS_SHIFT        11
#define HL_TDC_BUILD_CHANNELS_MASK         0x0000F800u
#define HL_TDC_BUILD_HAS_HST               (1u << 10)
#define HL_TDC_BUILD_HAS_WND               (1u << 9)
#define HL_TDC_BUILD_HST_BANKS_SHIFT       6
#define HL_TDC_BUILD_HST_BANKS_MASK        0x000001C0u
#define HL_TDC_BUILD_HFL_FILTERS_SHIFT     0
#define HL_TDC_BUILD_HFL_FILTERS_MASK      0x00000007u

/* APPLY, LOAD and DMA_CTRL commands */
#define HL_TDC_APPLY_TOKEN                 (1u << 0)
#define HL_TDC_LOAD_COUNTER                (1u << 0)
#define HL_TDC_DMA_CTRL_ENABLE             (1u << 0)
#define HL_TDC_DMA_CTRL_FLUSH              (1u << 1)

/* SOFT_RESET */
#define HL_TDC_SOFT_RESET_CHANNELS         (1u << 0)
#define HL_TDC_SOFT_RESET_DMA              (1u << 1)
#define HL_TDC_SOFT_RESET_TABLES           (1u << 2)
#define HL_TDC_SOFT_RESET_CALIBRATION      (1u << 3)
#define HL_TDC_SOFT_RESET_ANALYSIS         (1u << 4)

/* STATUS */
#define HL_TDC_STATUS_TABLE_BUSY           (1u << 0)
#define HL_TDC_STATUS_CHANNEL_RESET        (1u << 1)
#define HL_TDC_STATUS_DMA_RESET            (1u << 2)
#define HL_TDC_STATUS_ALL_IDLE             (1u << 3)

/* Interrupt causes in IRQ_STATUS and IRQ_ENABLE */
#define HL_TDC_IRQ_CAUSE_THRESHOLD         (1u << 0)
#define HL_TDC_IRQ_CAUSE_TIMER             (1u << 1)
#define HL_TDC_IRQ_CAUSE_DMA_ERROR         (1u << 2)
#define HL_TDC_IRQ_CAUSE_LOSS              (1u << 3)
#define HL_TDC_IRQ_CAUSE_APPLY_ERROR       (1u << 4)
#define HL_TDC_IRQ_CAUSE_LOAD_ERROR        (1u << 5)
#define HL_TDC_IRQ_CAUSE_WINDOW_MISS       (1u << 6)
#define HL_TDC_IRQ_CAUSE_ROLLOVER          (1u << 7)
#define HL_TDC_IRQ_CAUSE_RESET_DONE        (1u << 8)
#define HL_TDC_IRQ_CAUSE_CAL_DONE          (1u << 9)
#define HL_TDC_IRQ_CAUSE_CAL_TIMEOUT       (1u << 10)
#define HL_TDC_IRQ_CAUSE_MEASURE           (1u << 11)
#define HL_TDC_IRQ_CAUSE_HISTOGRAM         (1u << 12)
#define HL_TDC_IRQ_CAUSE_WANDER            (1u << 13)
#define HL_TDC_IRQ_CAUSE_CAL_ERROR         (1u << 14)
#define HL_TDC_IRQ_CAUSE_ALL               0x00007FFFu

/* ERROR */
#define HL_TDC_ERROR_OFFSET                (1u << 0)
#define HL_TDC_ERROR_LOAD                  (1u << 1)
#define HL_TDC_ERROR_ALL                   0x00000003u

/* Coarse counter and load value */
#define HL_TDC_COARSE_HI_MASK              0x00003FFFu
#define HL_TDC_LOAD_HI_MASK                0x00003FFFu

/* DMA_STATUS */
#define HL_TDC_DMA_STATUS_RUNNING          (1u << 0)
#define HL_TDC_DMA_STATUS_STOPPED          (1u << 1)
#define HL_TDC_DMA_STATUS_RESPONSE_SHIFT   2
#define HL_TDC_DMA_STATUS_RESPONSE_MASK    0x0000000Cu
#define HL_TDC_DMA_STATUS_IDLE             (1u << 4)
#define HL_TDC_RESPONSE_SLVERR             2u
#define HL_TDC_RESPONSE_DECERR             3u

/* Ring */
#define HL_TDC_RING_BASE_LO_MASK           0xFFFFE000u
#define HL_TDC_RING_SIZE_MASK              0x0000001Fu
#define HL_TDC_RING_SIZE_MIN               13u
#define HL_TDC_RING_SIZE_MAX               31u

/* STREAM_CTRL, shadowed */
#define HL_TDC_STREAM_CTRL_COMPRESS        (1u << 0)
#define HL_TDC_STREAM_CTRL_MASK            0x00000001u

/* TABLE_SELECT, TABLE_DATA and WINDOW_DATA */
#define HL_TDC_TABLE_SELECT_CHANNEL_SHIFT  0
#define HL_TDC_TABLE_SELECT_CHANNEL_MASK   0x0000000Fu
#define HL_TDC_TABLE_SELECT_LINE_SHIFT     4
#define HL_TDC_TABLE_SELECT_LINE_MASK      0x00000030u
#define HL_TDC_TABLE_SELECT_CODE_SHIFT     8
#define HL_TDC_TABLE_SELECT_CODE_MASK      0x0000FF00u
#define HL_TDC_TABLE_SELECT_MASK           0x0000FF3Fu
#define HL_TDC_TABLE_DATA_MASK             0x00001FFFu
#define HL_TDC_WINDOW_DATA_W_SHIFT         0
#define HL_TDC_WINDOW_DATA_W_MASK          0x000000FFu
#define HL_TDC_WINDOW_DATA_G_SHIFT         8
#define HL_TDC_WINDOW_DATA_G_MASK          0x00001F00u
#define HL_TDC_TABLE_CODES                 192u
#define HL_TDC_WINDOW_MAX                  192u

/* CH_CTRL */
#define HL_TDC_CH_CTRL_ENABLE              (1u << 0)
#define HL_TDC_CH_CTRL_STREAM              (1u << 1)
#define HL_TDC_CH_CTRL_RISING              (1u << 2)
#define HL_TDC_CH_CTRL_FALLING             (1u << 3)
#define HL_TDC_CH_CTRL_GATE_ENABLE         (1u << 4)
#define HL_TDC_CH_CTRL_GATE_LEVEL          (1u << 5)
#define HL_TDC_CH_CTRL_GATE_SHIFT          8
#define HL_TDC_CH_CTRL_GATE_MASK           0x00000F00u
#define HL_TDC_CH_CTRL_MASK                0x00000F3Fu

/* CH_OFFSET, CH_DEAD_TIME and CH_DIVIDER */
#define HL_TDC_CH_OFFSET_MASK              0x0000FFFFu
#define HL_TDC_CH_DEAD_TIME_MASK           0x0000FFFFu
#define HL_TDC_CH_DIVIDER_MASK             0x0000FFFFu

/* CH_STATUS and CH_QUEUE_LEVEL */
#define HL_TDC_CH_STATUS_IDLE              (1u << 0)
#define HL_TDC_CH_STATUS_VERSION           (1u << 1)
#define HL_TDC_CH_STATUS_READY             (1u << 2)
#define HL_TDC_CH_STATUS_EMPTY             (1u << 3)
#define HL_TDC_CH_STATUS_LOSS              (1u << 4)
#define HL_TDC_CH_QUEUE_LEVEL_MASK         0x000007FFu
#define HL_TDC_CH_COUNTER_HI_MASK          0x0000FFFFu

/* HF_CTRL and HF_WIDTH, shadowed, and the filter counters */
#define HL_TDC_HF_CTRL_ENABLE              (1u << 0)
#define HL_TDC_HF_CTRL_WINDOW              (1u << 1)
#define HL_TDC_HF_CTRL_FIRST               (1u << 2)
#define HL_TDC_HF_CTRL_MASK                0x00000007u
#define HL_TDC_HF_WIDTH_MASK               0xFFFFFFFFu
#define HL_TDC_HF_COUNTER_HI_MASK          0x0000FFFFu

/* Stream records, 64 bits each */
#define HL_TDC_REC_SPECIAL                 (1ull << 63)
#define HL_TDC_REC_FALLING                 (1ull << 62)
#define HL_TDC_REC_CHANNEL_SHIFT           58
#define HL_TDC_REC_CHANNEL_MASK            (0xFull << 58)
#define HL_TDC_REC_TIME_MASK               ((1ull << 58) - 1u)
#define HL_TDC_REC_KIND_SHIFT              60
#define HL_TDC_REC_KIND_MASK               (0x7ull << 60)
#define HL_TDC_REC_KIND_ROLLOVER           1u
#define HL_TDC_REC_KIND_OVERFLOW           2u
#define HL_TDC_REC_KIND_TRIPLE             3u
#define HL_TDC_REC_KIND_PAIR               4u
#define HL_TDC_REC_KIND_SINGLE             5u
#define HL_TDC_REC_EPOCH_MASK              0xFFFFFFFFull
#define HL_TDC_REC_LOST_CHANNEL_SHIFT      56
#define HL_TDC_REC_LOST_CHANNEL_MASK       (0xFull << 56)
#define HL_TDC_REC_LOST_COUNT_MASK         ((1ull << 48) - 1u)
#define HL_TDC_TIME_FRACTION_BITS          12
#define HL_TDC_RECORD_BYTES                8u

/* Coded records: entry i of a triple at bit 20 * i, of a pair or single at 30 * i */
#define HL_TDC_REC_TRIPLE_ENTRIES          3u
#define HL_TDC_REC_TRIPLE_ENTRY_BITS       20u
#define HL_TDC_REC_TRIPLE_ENTRY_MASK       ((1ull << 20) - 1u)
#define HL_TDC_REC_TRIPLE_ENTRY(record, index)  (((record) >> (20u * (index))) & HL_TDC_REC_TRIPLE_ENTRY_MASK)
#define HL_TDC_REC_TRIPLE_DELTA_MASK       ((1ull << 14) - 1u)
#define HL_TDC_REC_TRIPLE_CHANNEL_SHIFT    14
#define HL_TDC_REC_TRIPLE_CHANNEL_MASK     (0x1Full << 14)
#define HL_TDC_REC_TRIPLE_FALLING          (1ull << 19)
#define HL_TDC_REC_PAIR_ENTRIES            2u
#define HL_TDC_REC_SINGLE_ENTRIES          1u
#define HL_TDC_REC_PAIR_ENTRY_BITS         30u
#define HL_TDC_REC_PAIR_ENTRY_MASK         ((1ull << 30) - 1u)
#define HL_TDC_REC_PAIR_ENTRY(record, index)  (((record) >> (30u * (index))) & HL_TDC_REC_PAIR_ENTRY_MASK)
#define HL_TDC_REC_PAIR_DELTA_MASK         ((1ull << 24) - 1u)
#define HL_TDC_REC_PAIR_CHANNEL_SHIFT      24
#define HL_TDC_REC_PAIR_CHANNEL_MASK       (0x1Full << 24)
#define HL_TDC_REC_PAIR_FALLING            (1ull << 29)
#define HL_TDC_CODED_SHORT_LIMIT           (1ull << 14)
#define HL_TDC_CODED_LONG_LIMIT            (1ull << 24)
#define HL_TDC_ANCHOR_BLOCK_RECORDS        32u

/* Calibration registers */
#define HL_TDC_CAL_CTRL                    0x00800u
#define HL_TDC_CAL_CONFIG                  0x00804u
#define HL_TDC_CAL_SETTLE                  0x00808u
#define HL_TDC_CAL_TIME_LIMIT              0x0080Cu
#define HL_TDC_CAL_OFFSET_CONFIG           0x00810u
#define HL_TDC_CAL_STATUS                  0x00814u
#define HL_TDC_CAL_LINE_COUNT(line)        (0x00818u + 4u * (uint32_t)(line))
#define HL_TDC_CAL_RUN_COUNT               0x00828u
#define HL_TDC_CAL_DONE_MASK               0x0082Cu
#define HL_TDC_CAL_TIMEOUT_MASK            0x00830u
#define HL_TDC_CAL_OFFSET_MASK             0x00834u
#define HL_TDC_CAL_CLOSE_COUNT             0x00838u
#define HL_TDC_CAL_CLOSE_MASK              0x0083Cu
#define HL_TDC_CAL_PROPOSED(channel)       (0x00840u + 4u * (uint32_t)(channel))

#define HL_TDC_CAL_CTRL_START              (1u << 0)
#define HL_TDC_CAL_CTRL_ABORT              (1u << 1)
#define HL_TDC_CAL_CTRL_OFFSET_START       (1u << 2)
#define HL_TDC_CAL_CTRL_LOAD_OFFSETS       (1u << 3)
#define HL_TDC_CAL_CONFIG_CHANNEL_MASK     0x0000000Fu
#define HL_TDC_CAL_CONFIG_FALLING          (1u << 4)
#define HL_TDC_CAL_CONFIG_SOURCE           (1u << 5)
#define HL_TDC_CAL_CONFIG_BACKGROUND       (1u << 6)
#define HL_TDC_CAL_CONFIG_K_SHIFT          8
#define HL_TDC_CAL_CONFIG_K_MASK           (0x1Fu << 8)
#define HL_TDC_CAL_CONFIG_GUARD_SHIFT      16
#define HL_TDC_CAL_CONFIG_GUARD_MASK       (0x1Fu << 16)
#define HL_TDC_CAL_CONFIG_RESET            0x00080E00u
#define HL_TDC_CAL_SETTLE_RESET            16u
#define HL_TDC_CAL_OFFSET_REFERENCE_MASK   0x0000000Fu
#define HL_TDC_CAL_OFFSET_M_SHIFT          8
#define HL_TDC_CAL_OFFSET_M_MASK           (0x1Fu << 8)
#define HL_TDC_CAL_OFFSET_AUTO_LOAD        (1u << 16)
#define HL_TDC_CAL_OFFSET_CONFIG_RESET     0x00000A00u
#define HL_TDC_CAL_STATUS_BUSY             (1u << 0)
#define HL_TDC_CAL_STATUS_WRITING          (1u << 1)
#define HL_TDC_CAL_STATUS_OFFSET           (1u << 2)
#define HL_TDC_CAL_STATUS_TIMEOUT          (1u << 3)
#define HL_TDC_CAL_STATUS_CLEARING         (1u << 4)
#define HL_TDC_CAL_STATUS_CLOSE            (1u << 5)
#define HL_TDC_CAL_STATUS_STOPPED          (1u << 6)
#define HL_TDC_CAL_STATUS_LINES_SHIFT      8
#define HL_TDC_CAL_STATUS_LINES_MASK       (0xFu << 8)
#define HL_TDC_CAL_STATUS_CHANNEL_SHIFT    16
#define HL_TDC_CAL_STATUS_CHANNEL_MASK     (0xFu << 16)
#define HL_TDC_CAL_LINE_COUNT_MASK         0x01FFFFFFu
#define HL_TDC_CAL_PROPOSED_MASK           0x0000FFFFu
#define HL_TDC_CAL_CLOSE_DISTANCE          16384u

/* Measurement registers */
#define HL_TDC_MSR_CONTEXTS                8u
#define HL_TDC_MSR(context, offset)  (HL_TDC_MSR_BASE + HL_TDC_MSR_STRIDE * (uint32_t)(context) + (uint32_t)(offset))

#define HL_TDC_CTX_CONTROL                 0x00u
#define HL_TDC_CTX_MODE                    0x04u
#define HL_TDC_CTX_START_SOURCE            0x08u
#define HL_TDC_CTX_STOP_SOURCE             0x0Cu
#define HL_TDC_CTX_READY_SOURCE            0x10u
#define HL_TDC_CTX_COUNT_LIMIT             0x14u
#define HL_TDC_CTX_PERIODS                 0x18u
#define HL_TDC_CTX_WINDOW_LO               0x1Cu
#define HL_TDC_CTX_WINDOW_HI               0x20u
#define HL_TDC_CTX_OFFSET_LO               0x24u
#define HL_TDC_CTX_OFFSET_HI               0x28u
#define HL_TDC_CTX_STATUS                  0x30u
#define HL_TDC_CTX_LIVE_COUNT              0x34u
#define HL_TDC_CTX_LOST                    0x38u
#define HL_TDC_CTX_OVERRANGE               0x3Cu
#define HL_TDC_SNAP_STATUS                 0x40u
#define HL_TDC_SNAP_COUNT                  0x44u
#define HL_TDC_SNAP_SUM_0                  0x48u
#define HL_TDC_SNAP_SUM_1                  0x4Cu
#define HL_TDC_SNAP_SUM_2                  0x50u
#define HL_TDC_SNAP_SQUARES_0              0x54u
#define HL_TDC_SNAP_SQUARES_1              0x58u
#define HL_TDC_SNAP_SQUARES_2              0x5Cu
#define HL_TDC_SNAP_SQUARES_3              0x60u
#define HL_TDC_SNAP_MIN_LO                 0x64u
#define HL_TDC_SNAP_MIN_HI                 0x68u
#define HL_TDC_SNAP_MAX_LO                 0x6Cu
#define HL_TDC_SNAP_MAX_HI                 0x70u
#define HL_TDC_SNAP_START_LO               0x74u
#define HL_TDC_SNAP_START_HI               0x78u
#define HL_TDC_SNAP_END_LO                 0x7Cu
#define HL_TDC_SNAP_END_HI                 0x80u
#define HL_TDC_SNAP_LOST                   0x84u
#define HL_TDC_SNAP_OVERRANGE              0x88u

/* CTX_CONTROL */
#define HL_TDC_CTX_CONTROL_START           (1u << 0)
#define HL_TDC_CTX_CONTROL_STOP            (1u << 1)

/* CTX_MODE */
#define HL_TDC_CTX_MODE_MASK               0x00000007u
#define HL_TDC_CTX_MODE_INTERVAL           0u
#define HL_TDC_CTX_MODE_ARMED_INTERVAL     1u
#define HL_TDC_CTX_MODE_PULSE_WIDTH        2u
#define HL_TDC_CTX_MODE_PERIOD             3u
#define HL_TDC_CTX_MODE_FREQUENCY          4u
#define HL_TDC_CTX_MODE_TOTALIZE_LEVEL     5u
#define HL_TDC_CTX_MODE_TOTALIZE_WINDOW    6u

/* CTX_START_SOURCE, CTX_STOP_SOURCE and CTX_READY_SOURCE */
#define HL_TDC_CTX_SOURCE_CHANNEL_SHIFT    0
#define HL_TDC_CTX_SOURCE_CHANNEL_MASK     0x0000000Fu
#define HL_TDC_CTX_SOURCE_FALLING          (1u << 8)
#define HL_TDC_CTX_SOURCE_MASK             0x0000010Fu

/* Limits and wide settings */
#define HL_TDC_CTX_COUNT_LIMIT_MASK        0x01FFFFFFu
#define HL_TDC_CTX_COUNT_LIMIT_MAX         (1u << 24)
#define HL_TDC_CTX_PERIODS_MASK            0x00FFFFFFu
#define HL_TDC_CTX_WIDE_HI_MASK            0x0000FFFFu

/* CTX_STATUS and SNAP_STATUS */
#define HL_TDC_CTX_STATUS_RUNNING          (1u << 0)
#define HL_TDC_CTX_STATUS_DONE             (1u << 1)
#define HL_TDC_CTX_STATUS_LIMIT            (1u << 2)
#define HL_TDC_CTX_STATUS_HOST             (1u << 3)
#define HL_TDC_CTX_STATUS_LOST             (1u << 4)
#define HL_TDC_CTX_STATUS_OVERRANGE        (1u << 5)
#define HL_TDC_SNAP_STATUS_SEQUENCE_SHIFT  16
#define HL_TDC_SNAP_STATUS_SEQUENCE_MASK   0xFFFF0000u
#define HL_TDC_SNAP_COUNT_MASK             0x01FFFFFFu
#define HL_TDC_SNAP_SQUARES_3_MASK         0x00FFFFFFu
#define HL_TDC_SNAP_TIME_HI_MASK           0x03FFFFFFu

/* Histogram and coincidence registers */
#define HL_TDC_HB_BASE(bank)               (0x02000u + 0x100u * (uint32_t)(bank))
#define HL_TDC_HB_CTRL(bank)               (HL_TDC_HB_BASE(bank) + 0x00u)
#define HL_TDC_HB_STOP_MASK(bank)          (HL_TDC_HB_BASE(bank) + 0x04u)
#define HL_TDC_HB_OFFSET(bank)             (HL_TDC_HB_BASE(bank) + 0x08u)
#define HL_TDC_HB_COMMAND(bank)            (HL_TDC_HB_BASE(bank) + 0x0Cu)
#define HL_TDC_HB_STATUS(bank)             (HL_TDC_HB_BASE(bank) + 0x10u)
#define HL_TDC_HB_OPEN_LO(bank)            (HL_TDC_HB_BASE(bank) + 0x18u)
#define HL_TDC_HB_OPEN_HI(bank)            (HL_TDC_HB_BASE(bank) + 0x1Cu)
#define HL_TDC_HB_CLOSE_LO(bank)           (HL_TDC_HB_BASE(bank) + 0x20u)
#define HL_TDC_HB_CLOSE_HI(bank)           (HL_TDC_HB_BASE(bank) + 0x24u)
#define HL_TDC_HB_HITS_LO(bank)            (HL_TDC_HB_BASE(bank) + 0x28u)
#define HL_TDC_HB_HITS_HI(bank)            (HL_TDC_HB_BASE(bank) + 0x2Cu)
#define HL_TDC_HB_UNDERFLOW_LO(bank)       (HL_TDC_HB_BASE(bank) + 0x30u)
#define HL_TDC_HB_UNDERFLOW_HI(bank)       (HL_TDC_HB_BASE(bank) + 0x34u)
#define HL_TDC_HB_OVERFLOW_LO(bank)        (HL_TDC_HB_BASE(bank) + 0x38u)
#define HL_TDC_HB_OVERFLOW_HI(bank)        (HL_TDC_HB_BASE(bank) + 0x3Cu)
#define HL_TDC_HB_SATURATED_LO(bank)       (HL_TDC_HB_BASE(bank) + 0x40u)
#define HL_TDC_HB_SATURATED_HI(bank)       (HL_TDC_HB_BASE(bank) + 0x44u)
#define HL_TDC_HB_LOST_LO(bank)            (HL_TDC_HB_BASE(bank) + 0x48u)
#define HL_TDC_HB_LOST_HI(bank)            (HL_TDC_HB_BASE(bank) + 0x4Cu)
#define HL_TDC_HB_NO_START_LO(bank)        (HL_TDC_HB_BASE(bank) + 0x50u)
#define HL_TDC_HB_NO_START_HI(bank)        (HL_TDC_HB_BASE(bank) + 0x54u)
#define HL_TDC_HB_BIN(bank, bin)           (0x40000u + 0x10000u * (uint32_t)(bank) + 4u * (uint32_t)(bin))
#define HL_TDC_HB_BINS                     16384u

#define HL_TDC_HB_CTRL_RUN                 (1u << 0)
#define HL_TDC_HB_CTRL_START_FALLING       (1u << 1)
#define HL_TDC_HB_CTRL_STOP_RISING         (1u << 2)
#define HL_TDC_HB_CTRL_STOP_FALLING        (1u << 3)
#define HL_TDC_HB_CTRL_START_SHIFT         4
#define HL_TDC_HB_CTRL_START_MASK          (0xFu << 4)
#define HL_TDC_HB_CTRL_SHIFT_SHIFT         8
#define HL_TDC_HB_CTRL_SHIFT_MASK          (0x3Fu << 8)
#define HL_TDC_HB_CTRL_MASK                0x00003FFFu
#define HL_TDC_HB_COMMAND_CLEAR            (1u << 0)
#define HL_TDC_HB_STATUS_RUN               (1u << 0)
#define HL_TDC_HB_STATUS_BUSY              (1u << 1)
#define HL_TDC_HB_STATUS_CLEARING          (1u << 2)

#define HL_TDC_CO_CTRL                     0x02800u
#define HL_TDC_CO_WINDOW                   0x02804u
#define HL_TDC_CO_COMMAND                  0x02808u
#define HL_TDC_CO_STATUS                   0x0280Cu
#define HL_TDC_CO_OPEN_LO                  0x02810u
#define HL_TDC_CO_OPEN_HI                  0x02814u
#define HL_TDC_CO_CLOSE_LO                 0x02818u
#define HL_TDC_CO_CLOSE_HI                 0x0281Cu
#define HL_TDC_CO_LOST_LO                  0x02820u
#define HL_TDC_CO_LOST_HI                  0x02824u
#define HL_TDC_CO_MASK(counter)            (0x02880u + 4u * (uint32_t)(counter))
#define HL_TDC_CO_COUNT_LO(counter)        (0x02900u + 8u * (uint32_t)(counter))
#define HL_TDC_CO_COUNT_HI(counter)        (0x02904u + 8u * (uint32_t)(counter))
#define HL_TDC_CO_COUNTERS                 16u

#define HL_TDC_CO_CTRL_RUN                 (1u << 0)
#define HL_TDC_CO_WINDOW_MASK              0x0000FFFFu
#define HL_TDC_CO_COMMAND_CLEAR            (1u << 0)
#define HL_TDC_CO_STATUS_RUN               (1u << 0)
#define HL_TDC_CO_STATUS_BUSY              (1u << 1)
#define HL_TDC_CO_MASK_CHANNELS_MASK       0x0000FFFFu
#define HL_TDC_CO_MASK_RISING              (1u << 16)
#define HL_TDC_CO_MASK_FALLING             (1u << 17)
#define HL_TDC_HST_COUNTER_HI_MASK         0x0000FFFFu
#define HL_TDC_HST_TIME_HI_MASK            0x03FFFFFFu
#define HL_TDC_HST_OPEN_LEAD               32768u

/* Wander registers */
#define HL_TDC_WND_CTRL                    0x03000u
#define HL_TDC_WND_TAU0                    0x03004u
#define HL_TDC_WND_PERIOD                  0x03008u
#define HL_TDC_WND_SNAPSHOT                0x0300Cu
#define HL_TDC_WND_STATUS                  0x03010u
#define HL_TDC_WND_START_LO                0x03014u
#define HL_TDC_WND_START_HI                0x03018u
#define HL_TDC_WND_SELECT                  0x0301Cu
#define HL_TDC_WND_SAMPLES_LO              0x03020u
#define HL_TDC_WND_SAMPLES_HI              0x03024u
#define HL_TDC_WND_MISSING_LO              0x03028u
#define HL_TDC_WND_MISSING_HI              0x0302Cu
#define HL_TDC_WND_TE_LO                   0x03030u
#define HL_TDC_WND_TE_HI                   0x03034u
#define HL_TDC_WND_TIE_SUM_LO              0x03038u
#define HL_TDC_WND_TIE_SUM_HI              0x0303Cu
#define HL_TDC_WND_TIE_SQUARES(word)       (0x03040u + 4u * (uint32_t)(word))
#define HL_TDC_WND_N                       0x03050u
#define HL_TDC_WND_MTIE_LO                 0x03054u
#define HL_TDC_WND_MTIE_HI                 0x03058u
#define HL_TDC_WND_TDEV_COUNT_LO           0x0305Cu
#define HL_TDC_WND_TDEV_COUNT_HI           0x03060u
#define HL_TDC_WND_TDEV_SUM(word)          (0x03064u + 4u * (uint32_t)(word))

#define HL_TDC_WND_CTRL_ENABLE             (1u << 0)
#define HL_TDC_WND_CTRL_TESTED_SHIFT       4
#define HL_TDC_WND_CTRL_TESTED_FALLING     (1u << 8)
#define HL_TDC_WND_CTRL_REFERENCE_SHIFT    12
#define HL_TDC_WND_CTRL_REFERENCE_FALLING  (1u << 16)
#define HL_TDC_WND_TAU0_COUNT_MASK         0x00FFFFFFu
#define HL_TDC_WND_TAU0_PRESET_SHIFT       24
#define HL_TDC_WND_TAU0_MIN                8192u
#define HL_TDC_WND_PRESET_COUNT            0u
#define HL_TDC_WND_PRESET_1MS              1u
#define HL_TDC_WND_PRESET_2MS              2u
#define HL_TDC_WND_PRESET_5MS              3u
#define HL_TDC_WND_PRESET_10MS             4u
#define HL_TDC_WND_PRESET_20MS             5u
#define HL_TDC_WND_PRESET_30TH             6u
#define HL_TDC_WND_SNAPSHOT_TAKE           (1u << 0)
#define HL_TDC_WND_STATUS_RUNNING          (1u << 0)
#define HL_TDC_WND_STATUS_SNAPSHOT_BUSY    (1u << 1)
#define HL_TDC_WND_STATUS_ENGINE_BUSY      (1u << 2)
#define HL_TDC_WND_N_COUNT                 10u

#endif
