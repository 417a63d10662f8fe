// Stream writer proof sizes

// Shrink the burst block and the burst window so that the ring wraps within the proof depth.
`undef HL_BURST_BEATS
`undef HL_BURST_RECORDS
`undef HL_MAX_BURSTS
`define HL_BURST_BEATS 2
`define HL_BURST_RECORDS 4
`define HL_MAX_BURSTS 4
