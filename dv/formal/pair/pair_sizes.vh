// Pairing proof sizes

// Short buffers and short times. The compares over the low 18 bits order
// times up to 32 clocks apart.
`undef HL_TIME_WIDTH
`undef HL_HST_START_DEPTH
`undef HL_HST_STOP_DEPTH
`undef HL_HST_NEAR_WIDTH
`define HL_TIME_WIDTH 24
`define HL_HST_START_DEPTH 3
`define HL_HST_STOP_DEPTH 3
`define HL_HST_NEAR_WIDTH 18
