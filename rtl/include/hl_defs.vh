// Handloom-TDC shared definitions
`ifndef HL_DEFS_VH
`define HL_DEFS_VH

// Build identity
`define HL_BUILD_MAGIC          8'h48
`define HL_VERSION              8'h11

// Channel front end
`define HL_MAX_CHANNELS         16
`define HL_CHANNEL_WIDTH        4
`define HL_LINES                4
`define HL_TAPS                 192
`define HL_CODE_WIDTH           8
`define HL_CODES                192
`define HL_LAST_CODE            190
`define HL_GUARD_WIDTH          5
`define HL_GUARD_DEFAULT        5'd8
`define HL_WINDOW_RESET         8'd192
`define HL_TABLE_WIDTH          13
`define HL_TABLE_WORDS          96
`define HL_TABLE_WORD_WIDTH     64
`define HL_TABLE_LANE_WIDTH     16
`define HL_TABLE_ENTRIES_PER_WORD 4
`define HL_TABLE_ADDR_WIDTH     7

// Linear reset table, v(c) = ((2c+1) * HALF_STEP + ROUND) >> SHIFT
`define HL_LINEAR_HALF_STEP     32'd1030792
`define HL_LINEAR_STEP          32'd2061584
`define HL_LINEAR_ROUND         32'd32768
`define HL_LINEAR_SHIFT         16

// Time format
`define HL_TIME_WIDTH           58
`define HL_COARSE_WIDTH         46
`define HL_FRAC_WIDTH           12
`define HL_PERIOD_LSB           4096
`define HL_OFFSET_WIDTH         16
`define HL_OFFSET_MIN           16'sh8000
`define HL_SUM_WIDTH            16
`define HL_EPOCH_WIDTH          32

// Record format
`define HL_RECORD_WIDTH         64
`define HL_REC_SPECIAL_BIT      63
`define HL_REC_EDGE_BIT         62
`define HL_REC_CHANNEL_MSB      61
`define HL_REC_CHANNEL_LSB      58
`define HL_REC_TIME_MSB         57
`define HL_REC_KIND_MSB         62
`define HL_REC_KIND_LSB         60
`define HL_REC_SP_CHANNEL_MSB   59
`define HL_REC_SP_CHANNEL_LSB   56
`define HL_KIND_ROLLOVER        3'd1
`define HL_KIND_OVERFLOW        3'd2
`define HL_KIND_TRIPLE          3'd3
`define HL_KIND_PAIR            3'd4
`define HL_KIND_SINGLE          3'd5

// Coded entries: {edge, channel, delta}
`define HL_CMP_ENTRY_WIDTH      30
`define HL_CMP_DELTA_WIDTH      24
`define HL_CMP_SMALL_WIDTH      20
`define HL_CMP_SMALL_DELTA_WIDTH 14
`define HL_CMP_CHANNEL_WIDTH    5
`define HL_LOSS_COUNT_WIDTH     48

// Queue entry
`define HL_QUEUE_DEPTH          1024
`define HL_QUEUE_ENTRY_WIDTH    64
`define HL_QE_EDGE_BIT          58
`define HL_QE_LOSS_BIT          59
`define HL_QE_TAGLESS_BIT       60
`define HL_COUNT_FIFO_DEPTH     4

// Merge record: {tagless, loss, loss count, record}
`define HL_SOURCE_WIDTH         5
`define HL_SOURCE_ROLLOVER      5'd0
`define HL_MREC_WIDTH           114
`define HL_MREC_RECORD_MSB      63
`define HL_MREC_COUNT_LSB       64
`define HL_MREC_COUNT_MSB       111
`define HL_MREC_LOSS_BIT        112
`define HL_MREC_TAGLESS_BIT     113

// Shared pipeline timing
`define HL_CAP_LATENCY          7
`define HL_FIN_CHOICE_STAGE     4
`define HL_FIN_LATENCY          8
`define HL_WM_LAG               32
`define HL_LOAD_DELAY           3
`define HL_CHOICE_COPIES        4

// Channel filters
`define HL_DEAD_TIME_WIDTH      16
`define HL_DIVIDER_WIDTH        16
`define HL_COUNTER_WIDTH        48
`define HL_EDGE_SELECT_RISING   0
`define HL_EDGE_SELECT_FALLING  1

// Host interfaces
`define HL_AXIL_ADDR_WIDTH      20
`define HL_AXIL_DATA_WIDTH      32
`define HL_AXI_ADDR_WIDTH       64
`define HL_AXI_DATA_WIDTH       128
`define HL_AXI_STRB_WIDTH       16
`define HL_AXI_ID_WIDTH         4
`define HL_BURST_BEATS          16
`define HL_BURST_RECORDS        32
`define HL_MAX_BURSTS           16
`define HL_RING_LOG2_MIN        13
`define HL_RING_LOG2_MAX        31
`define HL_POINTER_WIDTH        32

`define HL_RESP_OKAY            2'b00
`define HL_RESP_EXOKAY          2'b01
`define HL_RESP_SLVERR          2'b10
`define HL_RESP_DECERR          2'b11

// Global registers (byte offsets)
`define HL_REG_BUILD_ID         20'h00000
`define HL_REG_SCRATCH          20'h00004
`define HL_REG_APPLY            20'h00008
`define HL_REG_SOFT_RESET       20'h0000C
`define HL_REG_STATUS           20'h00010
`define HL_REG_IRQ_STATUS       20'h00014
`define HL_REG_IRQ_ENABLE       20'h00018
`define HL_REG_COARSE_LO        20'h00020
`define HL_REG_COARSE_HI        20'h00024
`define HL_REG_LOAD_LO          20'h00028
`define HL_REG_LOAD_HI          20'h0002C
`define HL_REG_LOAD             20'h00030
`define HL_REG_EPOCH            20'h00034
`define HL_REG_CAL_SELECT       20'h00038
`define HL_REG_ERROR            20'h0003C
`define HL_REG_DMA_CTRL         20'h00040
`define HL_REG_DMA_STATUS       20'h00044
`define HL_REG_RING_BASE_LO     20'h00048
`define HL_REG_RING_BASE_HI     20'h0004C
`define HL_REG_RING_SIZE        20'h00050
`define HL_REG_RING_HEAD        20'h00054
`define HL_REG_RING_TAIL        20'h00058
`define HL_REG_IRQ_THRESHOLD    20'h0005C
`define HL_REG_IRQ_TIMER        20'h00060
`define HL_REG_FLUSH_TIMEOUT    20'h00064
`define HL_REG_DMA_ERROR_LO     20'h00068
`define HL_REG_DMA_ERROR_HI     20'h0006C
`define HL_REG_STREAM_CTRL      20'h00070
`define HL_STREAM_CTRL_COMPRESS 0
`define HL_REG_TABLE_SELECT     20'h00080
`define HL_REG_TABLE_DATA       20'h00084
`define HL_REG_WINDOW_DATA      20'h00088
`define HL_REG_TABLE_SWAP       20'h0008C
`define HL_REG_TABLE_STATUS     20'h00090

// Channel registers: base + channel * stride + offset
`define HL_REG_CHANNEL_BASE     20'h00100
`define HL_REG_CHANNEL_STRIDE   20'h00040
`define HL_CH_CTRL              6'h00
`define HL_CH_OFFSET            6'h04
`define HL_CH_DEAD_TIME         6'h08
`define HL_CH_DIVIDER           6'h0C
`define HL_CH_STATUS            6'h10
`define HL_CH_QUEUE_LEVEL       6'h14
`define HL_CH_ACCEPTED_LO       6'h18
`define HL_CH_ACCEPTED_HI       6'h1C
`define HL_CH_FILTERED_LO       6'h20
`define HL_CH_FILTERED_HI       6'h24
`define HL_CH_LOST_LO           6'h28
`define HL_CH_LOST_HI           6'h2C
`define HL_CH_MISS_LO           6'h30
`define HL_CH_MISS_HI           6'h34
`define HL_CH_MISSING_LO        6'h38
`define HL_CH_MISSING_HI        6'h3C

// Channel counter index on the counter read bus
`define HL_COUNTER_SELECT_WIDTH 3
`define HL_COUNTER_ACCEPTED     3'd0
`define HL_COUNTER_FILTERED     3'd1
`define HL_COUNTER_LOST         3'd2
`define HL_COUNTER_MISS         3'd3
`define HL_COUNTER_MISSING      3'd4

// Channel control fields
`define HL_CTRL_ENABLE          0
`define HL_CTRL_STREAM          1
`define HL_CTRL_RISING          2
`define HL_CTRL_FALLING         3
`define HL_CTRL_GATE_ENABLE     4
`define HL_CTRL_GATE_LEVEL      5
`define HL_CTRL_GATE_LSB        8
`define HL_CTRL_GATE_MSB        11

// Channel status fields
`define HL_CH_STATUS_IDLE       0
`define HL_CH_STATUS_VERSION    1
`define HL_CH_STATUS_READY      2
`define HL_CH_STATUS_EMPTY      3
`define HL_CH_STATUS_LOSS       4

// Soft reset bits
`define HL_RESET_CHANNELS       0
`define HL_RESET_DMA            1
`define HL_RESET_TABLES         2
`define HL_RESET_CALIBRATION    3
`define HL_RESET_ANALYSIS       4

// Interrupt causes
`define HL_IRQ_CAUSES           15
`define HL_IRQ_THRESHOLD        0
`define HL_IRQ_TIMER            1
`define HL_IRQ_DMA_ERROR        2
`define HL_IRQ_LOSS             3
`define HL_IRQ_APPLY_ERROR      4
`define HL_IRQ_LOAD_ERROR       5
`define HL_IRQ_WINDOW_MISS      6
`define HL_IRQ_ROLLOVER         7
`define HL_IRQ_RESET_DONE       8
`define HL_IRQ_CAL_DONE         9
`define HL_IRQ_CAL_TIMEOUT      10
`define HL_IRQ_MEASURE          11
`define HL_IRQ_HISTOGRAM        12
`define HL_IRQ_WANDER           13
`define HL_IRQ_CAL_ERROR        14

// Error register bits
`define HL_ERROR_OFFSET         0
`define HL_ERROR_LOAD           1
`define HL_ERROR_TABLE          2

// Analysis bus
`define HL_BUS_SETTLE           4

// Unit register port: one request at a time to one unit
`define HL_UNITS                4
`define HL_UNIT_CDT             0
`define HL_UNIT_MSR             1
`define HL_UNIT_HST             2
`define HL_UNIT_WND             3
`define HL_UNIT_ANSWER_LIMIT    64

// Unit register ranges, base and log2 of the size in bytes
`define HL_REG_CDT_BASE         20'h00800
`define HL_REG_CDT_SPAN         8
`define HL_REG_MSR_BASE         20'h01000
`define HL_REG_MSR_SPAN         11
`define HL_REG_HST_BASE         20'h02000
`define HL_REG_HST_SPAN         12
`define HL_REG_WND_BASE         20'h03000
`define HL_REG_WND_SPAN         8
`define HL_REG_BIN_BASE         20'h40000
`define HL_REG_BIN_SPAN         18

`endif
