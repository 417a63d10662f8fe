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
#define HL_TDC_TABLE_SELECT_RESET          0x00000000u
#define HL_TDC_CH_CTRL_RESET               0x0000000Cu
#define HL_TDC_CH_OFFSET_RESET             0x00000000u
#define HL_TDC_CH_DEAD_TIME_RESET          0x00000000u
#define HL_TDC_CH_DIVIDER_RESET            0x00000000u

/* BUILD_ID */
#define HL_TDC_BUILD_MAGIC                 0x48u
#define HL_TDC_BUILD_VERSION               0x01u
#define HL_TDC_BUILD_MAGIC_SHIFT           24
#define HL_TDC_BUILD_MAGIC_MASK            0xFF000000u
#define HL_TDC_BUILD_VERSION_SHIFT         16
#define HL_TDC_BUILD_VERSION_MASK          0x00FF0000u
#define HL_TDC_BUILD_CHANNELS_SHIFT        11
#define HL_TDC_BUILD_CHANNELS_MASK         0x0000F800u
#define HL_TDC_BUILD_HAS_HST               (1u << 10)
#define HL_TDC_BUILD_HAS_WND               (1u << 9)
#define HL_TDC_BUILD_HST_BANKS_SHIFT       6
#define HL_TDC_BUILD_HST_BANKS_MASK        0x000001C0u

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
#define HL_TDC_IRQ_CAUSE_ALL               0x00003FFFu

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
#define HL_TDC_REC_EPOCH_MASK              0xFFFFFFFFull
#define HL_TDC_REC_LOST_CHANNEL_SHIFT      56
#define HL_TDC_REC_LOST_CHANNEL_MASK       (0xFull << 56)
#define HL_TDC_REC_LOST_COUNT_MASK         ((1ull << 48) - 1u)
#define HL_TDC_TIME_FRACTION_BITS          12
#define HL_TDC_RECORD_BYTES                8u

/* Calibration registers */
/* @calibration-registers@ */

/* Measurement registers */
/* @measurement-registers@ */

/* Histogram and coincidence registers */
/* @histogram-registers@ */

/* Wander registers */
/* @wander-registers@ */

#endif
