// Wander unit definitions
`ifndef HL_WND_DEFS_VH
`define HL_WND_DEFS_VH

// Widths
`define HL_WND_TAU0_WIDTH        24
`define HL_WND_PERIOD_WIDTH      32
`define HL_WND_RAW_WIDTH         37
`define HL_WND_TE_WIDTH          48
`define HL_WND_PREFIX_WIDTH      64
`define HL_WND_COUNT_WIDTH       40
`define HL_WND_COUNT_LOW_WIDTH   12
`define HL_WND_TIE_SUM_WIDTH     64
`define HL_WND_TIE_SQUARES_WIDTH 128
`define HL_WND_MTIE_WIDTH        48
`define HL_WND_TDEV_WIDTH        160
`define HL_WND_DIGIT_WIDTH       16
`define HL_WND_INDEX_WIDTH       12
`define HL_WND_SELECT_WIDTH      4

// Ring and deques
`define HL_WND_RING_DEPTH        4096
`define HL_WND_DEQUE_DEPTH       4096
`define HL_WND_DEQUE_ADDR_WIDTH  12
`define HL_WND_DEQUE_ENTRY_WIDTH 60
`define HL_WND_N_COUNT           10

// Timing
`define HL_WND_TAU0_MIN          24'd8192
`define HL_WND_START_LEAD        46'd64
`define HL_WND_TESTED_DELAY      11
`define HL_WND_RESET_CLOCKS      4

// Tau0 presets in clocks
`define HL_WND_PRESET_1MS        24'd480000
`define HL_WND_PRESET_2MS        24'd960000
`define HL_WND_PRESET_5MS        24'd2400000
`define HL_WND_PRESET_10MS       24'd4800000
`define HL_WND_PRESET_20MS       24'd9600000
`define HL_WND_PRESET_30TH       24'd16000000

// Register offsets
`define HL_WND_CTRL              8'h00
`define HL_WND_TAU0              8'h04
`define HL_WND_PERIOD            8'h08
`define HL_WND_SNAPSHOT          8'h0C
`define HL_WND_STATUS            8'h10
`define HL_WND_START_LO          8'h14
`define HL_WND_START_HI          8'h18
`define HL_WND_SELECT            8'h1C
`define HL_WND_SAMPLES_LO        8'h20
`define HL_WND_SAMPLES_HI        8'h24
`define HL_WND_MISSING_LO        8'h28
`define HL_WND_MISSING_HI        8'h2C
`define HL_WND_TE_LO             8'h30
`define HL_WND_TE_HI             8'h34
`define HL_WND_TIE_SUM_LO        8'h38
`define HL_WND_TIE_SUM_HI        8'h3C
`define HL_WND_TIE_SQUARES_0     8'h40
`define HL_WND_TIE_SQUARES_3     8'h4C
`define HL_WND_N                 8'h50
`define HL_WND_MTIE_LO           8'h54
`define HL_WND_MTIE_HI           8'h58
`define HL_WND_TDEV_COUNT_LO     8'h5C
`define HL_WND_TDEV_COUNT_HI     8'h60
`define HL_WND_TDEV_SUM_0        8'h64
`define HL_WND_TDEV_SUM_4        8'h74
`define HL_WND_LAST_OFFSET       8'h74

// Control fields
`define HL_WND_CTRL_ENABLE             0
`define HL_WND_CTRL_TESTED_LSB         4
`define HL_WND_CTRL_TESTED_FALLING     8
`define HL_WND_CTRL_REFERENCE_LSB      12
`define HL_WND_CTRL_REFERENCE_FALLING  16
`define HL_WND_CTRL_MASK               32'h0001_F1F1
`define HL_WND_TAU0_RESET              32'h0107_5300
`define HL_WND_TAU0_MASK               32'h07FF_FFFF

// Status fields
`define HL_WND_STATUS_RUNNING    0
`define HL_WND_STATUS_SNAPSHOT   1
`define HL_WND_STATUS_ENGINE     2

`endif
