// Histogram and coincidence unit definitions
`ifndef HL_HST_DEFS_VH
`define HL_HST_DEFS_VH

// Sizes
`define HL_HST_BINS             16384
`define HL_HST_BIN_WIDTH        32
`define HL_HST_WORD_WIDTH       64
`define HL_HST_STOP_DEPTH       8
`define HL_HST_START_DEPTH      16
`define HL_HST_LANE_DEPTH       8
`define HL_HST_COUNTERS         16
`define HL_HST_COUNTER_WIDTH    48
`define HL_HST_SHIFT_WIDTH      6
`define HL_HST_OFFSET_WIDTH     32
`define HL_HST_WINDOW_WIDTH     16

// Buffered times are compared over their low bits only. Every buffered event
// leaves within a few hundred clocks of its arrival, far inside the 2048
// clocks that 24 bits order, and the coincidence ages a latest edge out after
// 255 clocks for the same reason.
`define HL_HST_NEAR_WIDTH       24

// Interval edges lie this far past the horizon of the request clock
`define HL_HST_OPEN_LEAD        58'd32768
`define HL_HST_CHECK_CLOCKS     4'd8
`define HL_HST_AGE_WIDTH        8

// Address decode
`define HL_HST_BIN_SELECT       2'b01
`define HL_HST_BANK_SPAN        8
`define HL_HST_COINC_BIT        11

// Bank registers, offsets in the block of 0x100
`define HL_HB_CTRL              8'h00
`define HL_HB_STOP_MASK         8'h04
`define HL_HB_OFFSET            8'h08
`define HL_HB_COMMAND           8'h0C
`define HL_HB_STATUS            8'h10
`define HL_HB_OPEN_LO           8'h18
`define HL_HB_OPEN_HI           8'h1C
`define HL_HB_CLOSE_LO          8'h20
`define HL_HB_CLOSE_HI          8'h24
`define HL_HB_COUNTER_BASE      8'h28
`define HL_HB_COUNTER_LAST      8'h54
`define HL_HB_COUNTERS          6

// Bank counter index
`define HL_HB_HITS              0
`define HL_HB_UNDERFLOW         1
`define HL_HB_OVERFLOW          2
`define HL_HB_SATURATED         3
`define HL_HB_LOST              4
`define HL_HB_NO_START          5

// HB_CTRL fields
`define HL_HB_RUN               0
`define HL_HB_START_FALLING     1
`define HL_HB_STOP_RISING       2
`define HL_HB_STOP_FALLING      3
`define HL_HB_START_LSB         4
`define HL_HB_START_MSB         7
`define HL_HB_SHIFT_LSB         8
`define HL_HB_SHIFT_MSB         13

// HB_STATUS and CO_STATUS fields
`define HL_HST_STATUS_RUN       0
`define HL_HST_STATUS_BUSY      1
`define HL_HST_STATUS_CLEARING  2

// Coincidence registers, offsets from 0x02800
`define HL_CO_CTRL              11'h000
`define HL_CO_WINDOW            11'h004
`define HL_CO_COMMAND           11'h008
`define HL_CO_STATUS            11'h00C
`define HL_CO_OPEN_LO           11'h010
`define HL_CO_OPEN_HI           11'h014
`define HL_CO_CLOSE_LO          11'h018
`define HL_CO_CLOSE_HI          11'h01C
`define HL_CO_LOST_LO           11'h020
`define HL_CO_LOST_HI           11'h024
`define HL_CO_MASK_BASE         11'h080
`define HL_CO_COUNT_BASE        11'h100

// CO_MASK fields above the channel mask
`define HL_CO_RISING            16
`define HL_CO_FALLING           17

`endif
