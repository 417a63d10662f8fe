/* Register header values for the testbench */

#include <string.h>

#include "../../../sw/hl_tdc_regs.h"

enum access {
  ACCESS_RW,
  ACCESS_RO,
  ACCESS_RO_LIVE,
  ACCESS_WO,
  ACCESS_W1C
};

struct reg_entry {
  const char *name;
  unsigned address;
  int access;
  unsigned reset;
  unsigned mask;
};

struct constant {
  const char *name;
  unsigned long long value;
};

#define RW(name, mask) {#name, HL_TDC_##name, ACCESS_RW, HL_TDC_##name##_RESET, (mask)}
#define RO(name) {#name, HL_TDC_##name, ACCESS_RO, 0u, 0u}
#define LIVE(name) {#name, HL_TDC_##name, ACCESS_RO_LIVE, 0u, 0u}
#define WO(name) {#name, HL_TDC_##name, ACCESS_WO, 0u, 0u}
#define W1C(name, mask) {#name, HL_TDC_##name, ACCESS_W1C, 0u, (mask)}

static const struct reg_entry global_registers[] = {
  RO(BUILD_ID),
  RW(SCRATCH, 0xFFFFFFFFu),
  WO(APPLY),
  WO(SOFT_RESET),
  RO(STATUS),
  W1C(IRQ_STATUS, HL_TDC_IRQ_CAUSE_ALL),
  RW(IRQ_ENABLE, HL_TDC_IRQ_CAUSE_ALL),
  LIVE(COARSE_LO),
  LIVE(COARSE_HI),
  RW(LOAD_LO, 0xFFFFFFFFu),
  RW(LOAD_HI, HL_TDC_LOAD_HI_MASK),
  WO(LOAD),
  RO(EPOCH),
  RW(CAL_SELECT, 0xFFFFFFFFu),
  W1C(ERROR, HL_TDC_ERROR_ALL),
  RW(DMA_CTRL, HL_TDC_DMA_CTRL_ENABLE),
  RO(DMA_STATUS),
  RW(RING_BASE_LO, HL_TDC_RING_BASE_LO_MASK),
  RW(RING_BASE_HI, 0xFFFFFFFFu),
  RW(RING_SIZE, HL_TDC_RING_SIZE_MASK),
  RO(RING_HEAD),
  RW(RING_TAIL, 0xFFFFFFFFu),
  RW(IRQ_THRESHOLD, 0xFFFFFFFFu),
  RW(IRQ_TIMER, 0xFFFFFFFFu),
  RW(FLUSH_TIMEOUT, 0xFFFFFFFFu),
  RO(DMA_ERROR_LO),
  RO(DMA_ERROR_HI),
  RW(STREAM_CTRL, HL_TDC_STREAM_CTRL_MASK),
  RW(TABLE_SELECT, HL_TDC_TABLE_SELECT_MASK),
  WO(TABLE_DATA),
  WO(WINDOW_DATA),
  WO(TABLE_SWAP),
  RO(TABLE_STATUS),
};

static const struct reg_entry channel_registers[] = {
  RW(CH_CTRL, HL_TDC_CH_CTRL_MASK),
  RW(CH_OFFSET, HL_TDC_CH_OFFSET_MASK),
  RW(CH_DEAD_TIME, HL_TDC_CH_DEAD_TIME_MASK),
  RW(CH_DIVIDER, HL_TDC_CH_DIVIDER_MASK),
  RO(CH_STATUS),
  RO(CH_QUEUE_LEVEL),
  LIVE(CH_ACCEPTED_LO),
  LIVE(CH_ACCEPTED_HI),
  LIVE(CH_FILTERED_LO),
  LIVE(CH_FILTERED_HI),
  LIVE(CH_LOST_LO),
  LIVE(CH_LOST_HI),
  LIVE(CH_MISS_LO),
  LIVE(CH_MISS_HI),
  LIVE(CH_MISSING_LO),
  LIVE(CH_MISSING_HI),
};

#define CONSTANT(name) {#name, (unsigned long long)(HL_TDC_##name)}

static const struct constant constants[] = {
  CONSTANT(CH_BASE),
  CONSTANT(CH_STRIDE),
  CONSTANT(CAL_BASE),
  CONSTANT(MSR_BASE),
  CONSTANT(MSR_STRIDE),
  CONSTANT(HST_BASE),
  CONSTANT(WND_BASE),
  CONSTANT(BIN_BASE),
  CONSTANT(BIN_BANK_STRIDE),
  CONSTANT(BUILD_MAGIC),
  CONSTANT(BUILD_VERSION),
  CONSTANT(BUILD_MAGIC_SHIFT),
  CONSTANT(BUILD_MAGIC_MASK),
  CONSTANT(BUILD_VERSION_SHIFT),
  CONSTANT(BUILD_VERSION_MASK),
  CONSTANT(BUILD_VERSION_MAJOR),
  CONSTANT(BUILD_VERSION_MINOR),
  CONSTANT(BUILD_MAJOR_SHIFT),
  CONSTANT(BUILD_MAJOR_MASK),
  CONSTANT(BUILD_MINOR_SHIFT),
  CONSTANT(BUILD_MINOR_MASK),
  CONSTANT(BUILD_CHANNELS_SHIFT),
  CONSTANT(BUILD_CHANNELS_MASK),
  CONSTANT(BUILD_HAS_HST),
  CONSTANT(BUILD_HAS_WND),
  CONSTANT(BUILD_HST_BANKS_SHIFT),
  CONSTANT(BUILD_HST_BANKS_MASK),
  CONSTANT(APPLY_TOKEN),
  CONSTANT(LOAD_COUNTER),
  CONSTANT(DMA_CTRL_ENABLE),
  CONSTANT(DMA_CTRL_FLUSH),
  CONSTANT(SOFT_RESET_CHANNELS),
  CONSTANT(SOFT_RESET_DMA),
  CONSTANT(SOFT_RESET_TABLES),
  CONSTANT(SOFT_RESET_CALIBRATION),
  CONSTANT(SOFT_RESET_ANALYSIS),
  CONSTANT(STATUS_TABLE_BUSY),
  CONSTANT(STATUS_CHANNEL_RESET),
  CONSTANT(STATUS_DMA_RESET),
  CONSTANT(STATUS_ALL_IDLE),
  CONSTANT(IRQ_CAUSE_THRESHOLD),
  CONSTANT(IRQ_CAUSE_TIMER),
  CONSTANT(IRQ_CAUSE_DMA_ERROR),
  CONSTANT(IRQ_CAUSE_LOSS),
  CONSTANT(IRQ_CAUSE_APPLY_ERROR),
  CONSTANT(IRQ_CAUSE_LOAD_ERROR),
  CONSTANT(IRQ_CAUSE_WINDOW_MISS),
  CONSTANT(IRQ_CAUSE_ROLLOVER),
  CONSTANT(IRQ_CAUSE_RESET_DONE),
  CONSTANT(IRQ_CAUSE_CAL_DONE),
  CONSTANT(IRQ_CAUSE_CAL_TIMEOUT),
  CONSTANT(IRQ_CAUSE_MEASURE),
  CONSTANT(IRQ_CAUSE_HISTOGRAM),
  CONSTANT(IRQ_CAUSE_WANDER),
  CONSTANT(IRQ_CAUSE_ALL),
  CONSTANT(ERROR_OFFSET),
  CONSTANT(ERROR_LOAD),
  CONSTANT(COARSE_HI_MASK),
  CONSTANT(DMA_STATUS_RUNNING),
  CONSTANT(DMA_STATUS_STOPPED),
  CONSTANT(DMA_STATUS_RESPONSE_SHIFT),
  CONSTANT(DMA_STATUS_RESPONSE_MASK),
  CONSTANT(DMA_STATUS_IDLE),
  CONSTANT(RING_BASE_LO_MASK),
  CONSTANT(TABLE_SELECT_CHANNEL_SHIFT),
  CONSTANT(TABLE_SELECT_CHANNEL_MASK),
  CONSTANT(TABLE_SELECT_LINE_SHIFT),
  CONSTANT(TABLE_SELECT_LINE_MASK),
  CONSTANT(TABLE_SELECT_CODE_SHIFT),
  CONSTANT(TABLE_SELECT_CODE_MASK),
  CONSTANT(TABLE_DATA_MASK),
  CONSTANT(WINDOW_DATA_W_SHIFT),
  CONSTANT(WINDOW_DATA_W_MASK),
  CONSTANT(WINDOW_DATA_G_SHIFT),
  CONSTANT(WINDOW_DATA_G_MASK),
  CONSTANT(TABLE_CODES),
  CONSTANT(WINDOW_MAX),
  CONSTANT(CH_CTRL_ENABLE),
  CONSTANT(CH_CTRL_STREAM),
  CONSTANT(CH_CTRL_RISING),
  CONSTANT(CH_CTRL_FALLING),
  CONSTANT(CH_CTRL_GATE_ENABLE),
  CONSTANT(CH_CTRL_GATE_LEVEL),
  CONSTANT(CH_CTRL_GATE_SHIFT),
  CONSTANT(CH_CTRL_GATE_MASK),
  CONSTANT(CH_STATUS_IDLE),
  CONSTANT(CH_STATUS_VERSION),
  CONSTANT(CH_STATUS_READY),
  CONSTANT(CH_STATUS_EMPTY),
  CONSTANT(CH_STATUS_LOSS),
  CONSTANT(CH_QUEUE_LEVEL_MASK),
  CONSTANT(CH_COUNTER_HI_MASK),
  CONSTANT(STREAM_CTRL),
  CONSTANT(STREAM_CTRL_RESET),
  CONSTANT(STREAM_CTRL_COMPRESS),
  CONSTANT(STREAM_CTRL_MASK),
  CONSTANT(REC_KIND_SHIFT),
  CONSTANT(REC_KIND_ROLLOVER),
  CONSTANT(REC_KIND_OVERFLOW),
  CONSTANT(REC_KIND_TRIPLE),
  CONSTANT(REC_KIND_PAIR),
  CONSTANT(REC_KIND_SINGLE),
  CONSTANT(REC_TRIPLE_ENTRIES),
  CONSTANT(REC_TRIPLE_ENTRY_BITS),
  CONSTANT(REC_TRIPLE_ENTRY_MASK),
  CONSTANT(REC_TRIPLE_DELTA_MASK),
  CONSTANT(REC_TRIPLE_CHANNEL_SHIFT),
  CONSTANT(REC_TRIPLE_CHANNEL_MASK),
  CONSTANT(REC_TRIPLE_FALLING),
  CONSTANT(REC_PAIR_ENTRIES),
  CONSTANT(REC_SINGLE_ENTRIES),
  CONSTANT(REC_PAIR_ENTRY_BITS),
  CONSTANT(REC_PAIR_ENTRY_MASK),
  CONSTANT(REC_PAIR_DELTA_MASK),
  CONSTANT(REC_PAIR_CHANNEL_SHIFT),
  CONSTANT(REC_PAIR_CHANNEL_MASK),
  CONSTANT(REC_PAIR_FALLING),
  CONSTANT(CODED_SHORT_LIMIT),
  CONSTANT(CODED_LONG_LIMIT),
  CONSTANT(ANCHOR_BLOCK_RECORDS),
};

/* Entry i of a coded record through the header's extract macros, -1 for a bad kind */
long long hl_regs_coded_entry(int kind, long long record, int index) {
  unsigned long long word = (unsigned long long)record;
  if (kind == (int)HL_TDC_REC_KIND_TRIPLE) {
    return (long long)HL_TDC_REC_TRIPLE_ENTRY(word, (unsigned)index);
  }
  if (kind == (int)HL_TDC_REC_KIND_PAIR || kind == (int)HL_TDC_REC_KIND_SINGLE) {
    return (long long)HL_TDC_REC_PAIR_ENTRY(word, (unsigned)index);
  }
  return -1;
}

#define COUNT(array) ((int)(sizeof(array) / sizeof((array)[0])))

static const struct reg_entry *entry(int channel_block, int index) {
  if (channel_block) {
    return (index >= 0 && index < COUNT(channel_registers)) ? &channel_registers[index] : 0;
  }
  return (index >= 0 && index < COUNT(global_registers)) ? &global_registers[index] : 0;
}

int hl_regs_count(int channel_block) {
  return channel_block ? COUNT(channel_registers) : COUNT(global_registers);
}

const char *hl_regs_name(int channel_block, int index) {
  const struct reg_entry *found = entry(channel_block, index);
  return found ? found->name : "";
}

int hl_regs_offset(int channel_block, int index) {
  const struct reg_entry *found = entry(channel_block, index);
  return found ? (int)found->address : -1;
}

int hl_regs_access(int channel_block, int index) {
  const struct reg_entry *found = entry(channel_block, index);
  return found ? found->access : -1;
}

int hl_regs_reset(int channel_block, int index) {
  const struct reg_entry *found = entry(channel_block, index);
  return found ? (int)found->reset : 0;
}

int hl_regs_mask(int channel_block, int index) {
  const struct reg_entry *found = entry(channel_block, index);
  return found ? (int)found->mask : 0;
}

int hl_regs_channel_address(int channel, int offset) {
  return (int)HL_TDC_CH(channel, offset);
}

/* Unknown names return -1, which the testbench reports */
long long hl_regs_constant(const char *name) {
  int index;
  for (index = 0; index < COUNT(constants); index++) {
    if (strcmp(constants[index].name, name) == 0) {
      return (long long)constants[index].value;
    }
  }
  return -1;
}
