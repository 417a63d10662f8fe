// Measurement unit definitions
`ifndef HL_MSR_DEFS_VH
`define HL_MSR_DEFS_VH

// Contexts
`define HL_MSR_CONTEXTS          8
`define HL_MSR_CONTEXT_WIDTH     3

// Modes
`define HL_MSR_MODE_WIDTH        3
`define HL_MSR_MODE_INTERVAL     3'd0
`define HL_MSR_MODE_ARMED        3'd1
`define HL_MSR_MODE_PULSE_WIDTH  3'd2
`define HL_MSR_MODE_PERIOD       3'd3
`define HL_MSR_MODE_FREQUENCY    3'd4
`define HL_MSR_MODE_TOTAL_LEVEL  3'd5
`define HL_MSR_MODE_TOTAL_WINDOW 3'd6
`define HL_MSR_MODE_RESERVED     3'd7

// Source fields
`define HL_MSR_SOURCE_WIDTH      5
`define HL_MSR_SOURCE_CHANNEL_MSB 3
`define HL_MSR_SOURCE_FALLING_BIT 8

// Widths
`define HL_MSR_RESULT_WIDTH      48
`define HL_MSR_COUNT_WIDTH       25
`define HL_MSR_LIMIT_MAX         25'h1000000
`define HL_MSR_SUM_WIDTH         72
`define HL_MSR_SQUARES_WIDTH     120
`define HL_MSR_PERIODS_WIDTH     24
`define HL_MSR_WINDOW_WIDTH      48
`define HL_MSR_OFFSET_WIDTH      48
`define HL_MSR_TOTAL_WIDTH       48
`define HL_MSR_EVENT_COUNT_WIDTH 32
`define HL_MSR_SEQUENCE_WIDTH    16
`define HL_MSR_SIGNED_WIDTH      60

// Event order works on the low bits of each time, within half their range of the horizon
`define HL_MSR_NEAR_WIDTH        22
`define HL_MSR_FAR_LOG2          20

// Role buffers
`define HL_MSR_BUFFER_DEPTH_LOG2 4
`define HL_MSR_ROLES             3

// Order sources, in the order taken at equal times
`define HL_MSR_SOURCES           5
`define HL_MSR_SOURCE_WINDOW     0
`define HL_MSR_SOURCE_HOST       1
`define HL_MSR_SOURCE_STOP       2
`define HL_MSR_SOURCE_READY      3
`define HL_MSR_SOURCE_START      4

// Timing
`define HL_MSR_START_LEAD        21
`define HL_MSR_ACC_LATENCY       11
`define HL_MSR_SNAPSHOT_DELAY    5'd16
`define HL_MSR_SNAPSHOT_DELAY_WIDTH 5
`define HL_MSR_RESET_CLOCKS      8

// Context registers (byte offsets)
`define HL_MSR_OFFSET_WIDTH_BITS 8
`define HL_MSR_CTX_CONTROL       8'h00
`define HL_MSR_CTX_MODE          8'h04
`define HL_MSR_CTX_START_SOURCE  8'h08
`define HL_MSR_CTX_STOP_SOURCE   8'h0C
`define HL_MSR_CTX_READY_SOURCE  8'h10
`define HL_MSR_CTX_COUNT_LIMIT   8'h14
`define HL_MSR_CTX_PERIODS       8'h18
`define HL_MSR_CTX_WINDOW_LO     8'h1C
`define HL_MSR_CTX_WINDOW_HI     8'h20
`define HL_MSR_CTX_OFFSET_LO     8'h24
`define HL_MSR_CTX_OFFSET_HI     8'h28
`define HL_MSR_CTX_STATUS        8'h30
`define HL_MSR_CTX_LIVE_COUNT    8'h34
`define HL_MSR_CTX_LOST          8'h38
`define HL_MSR_CTX_OVERRANGE     8'h3C
`define HL_MSR_SNAP_STATUS       8'h40
`define HL_MSR_SNAP_COUNT        8'h44
`define HL_MSR_SNAP_SUM_0        8'h48
`define HL_MSR_SNAP_SUM_1        8'h4C
`define HL_MSR_SNAP_SUM_2        8'h50
`define HL_MSR_SNAP_SQUARES_0    8'h54
`define HL_MSR_SNAP_SQUARES_1    8'h58
`define HL_MSR_SNAP_SQUARES_2    8'h5C
`define HL_MSR_SNAP_SQUARES_3    8'h60
`define HL_MSR_SNAP_MIN_LO       8'h64
`define HL_MSR_SNAP_MIN_HI       8'h68
`define HL_MSR_SNAP_MAX_LO       8'h6C
`define HL_MSR_SNAP_MAX_HI       8'h70
`define HL_MSR_SNAP_START_LO     8'h74
`define HL_MSR_SNAP_START_HI     8'h78
`define HL_MSR_SNAP_END_LO       8'h7C
`define HL_MSR_SNAP_END_HI       8'h80
`define HL_MSR_SNAP_LOST         8'h84
`define HL_MSR_SNAP_OVERRANGE    8'h88

// Control and status fields
`define HL_MSR_CONTROL_START     0
`define HL_MSR_CONTROL_STOP      1
`define HL_MSR_STATUS_RUNNING    0
`define HL_MSR_STATUS_DONE       1
`define HL_MSR_STATUS_LIMIT      2
`define HL_MSR_STATUS_HOST       3
`define HL_MSR_STATUS_LOST       4
`define HL_MSR_STATUS_OVERRANGE  5

`endif
