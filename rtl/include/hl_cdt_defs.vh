// Calibration unit definitions
`ifndef HL_CDT_DEFS_VH
`define HL_CDT_DEFS_VH

// Register offsets inside the calibration range
`define HL_CDT_REG_CTRL             8'h00
`define HL_CDT_REG_CONFIG           8'h04
`define HL_CDT_REG_SETTLE           8'h08
`define HL_CDT_REG_TIME_LIMIT       8'h0C
`define HL_CDT_REG_OFFSET_CONFIG    8'h10
`define HL_CDT_REG_STATUS           8'h14
`define HL_CDT_REG_LINE_COUNT0      8'h18
`define HL_CDT_REG_LINE_COUNT1      8'h1C
`define HL_CDT_REG_LINE_COUNT2      8'h20
`define HL_CDT_REG_LINE_COUNT3      8'h24
`define HL_CDT_REG_RUN_COUNT        8'h28
`define HL_CDT_REG_DONE_MASK        8'h2C
`define HL_CDT_REG_TIMEOUT_MASK     8'h30
`define HL_CDT_REG_OFFSET_MASK      8'h34
`define HL_CDT_REG_CLOSE_COUNT      8'h38
`define HL_CDT_REG_CLOSE_MASK       8'h3C
`define HL_CDT_REG_PROPOSED         8'h40
`define HL_CDT_REG_PROPOSED_LAST    8'h7C

// Command bits of CAL_CTRL
`define HL_CDT_CTRL_START           0
`define HL_CDT_CTRL_ABORT           1
`define HL_CDT_CTRL_OFFSET_START    2
`define HL_CDT_CTRL_LOAD_OFFSETS    3

// CAL_CONFIG fields
`define HL_CDT_CONFIG_CHANNEL_MSB   3
`define HL_CDT_CONFIG_FALLING       4
`define HL_CDT_CONFIG_SOURCE        5
`define HL_CDT_CONFIG_BACKGROUND    6
`define HL_CDT_CONFIG_K_LSB         8
`define HL_CDT_CONFIG_K_MSB         12
`define HL_CDT_CONFIG_GUARD_LSB     16
`define HL_CDT_CONFIG_GUARD_MSB     20
`define HL_CDT_CONFIG_RESET         32'h00080E00
`define HL_CDT_CONFIG_MASK          32'h001F1F7F

// CAL_OFFSET_CONFIG fields
`define HL_CDT_OFFSET_REFERENCE_MSB 3
`define HL_CDT_OFFSET_M_LSB         8
`define HL_CDT_OFFSET_M_MSB         12
`define HL_CDT_OFFSET_AUTO_LOAD     16
`define HL_CDT_OFFSET_CONFIG_RESET  32'h00000A00
`define HL_CDT_OFFSET_CONFIG_MASK   32'h00011F0F

// Settle time and time limit
`define HL_CDT_SETTLE_WIDTH         16
`define HL_CDT_SETTLE_RESET         16'd16
`define HL_CDT_LIMIT_WIDTH          32

// CAL_STATUS fields
`define HL_CDT_STATUS_BUSY          0
`define HL_CDT_STATUS_WRITING       1
`define HL_CDT_STATUS_OFFSET        2
`define HL_CDT_STATUS_TIMEOUT       3
`define HL_CDT_STATUS_CLEARING      4
`define HL_CDT_STATUS_CLOSE         5
`define HL_CDT_STATUS_STOPPED       6
`define HL_CDT_STATUS_LINES_LSB     8
`define HL_CDT_STATUS_CHANNEL_LSB   16

// Histograms: K from 14 to 24, bins up to N = 2^24
`define HL_CDT_K_WIDTH              5
`define HL_CDT_K_MIN                5'd14
`define HL_CDT_K_MAX                5'd24
`define HL_CDT_BIN_WIDTH            25
`define HL_CDT_BIN_ADDR_WIDTH       8

// Offset calibration: M up to 20, pairs within 2,047 LSB of raw time and
// two capture cycles
`define HL_CDT_M_WIDTH              5
`define HL_CDT_M_MAX                5'd20
`define HL_CDT_RAW_WIDTH            16
`define HL_CDT_PAIR_LIMIT           2047
`define HL_CDT_DIFF_WIDTH           12
`define HL_CDT_SUM_WIDTH            32
`define HL_CDT_PAIR_SPAN            2

// Close tags: neighbours less than four periods apart, found within eight
// capture cycles
`define HL_CDT_CLOSE_DISTANCE       16'd16384
`define HL_CDT_CLOSE_STAGES         8

// Latencies from a sample to the unit's input registers
`define HL_CDT_HIT_DELAY            8
`define HL_CDT_TAG_DELAY            18

`endif
