// Pairing proof sizes

// Short buffers and short times. One clock is 16 LSB here, and the compares
// over the low 10 bits order times up to 32 clocks apart.
`undef HL_TIME_WIDTH
`undef HL_HST_START_DEPTH
`undef HL_HST_STOP_DEPTH
`undef HL_HST_NEAR_WIDTH
`define HL_TIME_WIDTH 16
`define HL_HST_START_DEPTH 2
`define HL_HST_STOP_DEPTH 2
`define HL_HST_NEAR_WIDTH 10
