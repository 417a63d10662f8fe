// Register read channel

`include "hl_defs.vh"

module hl_reg_read #(
    parameter integer CHANNELS  = 16,
    parameter integer HAS_HST   = 1,
    parameter integer HAS_WND   = 1,
    parameter integer HST_BANKS = 4,
    parameter integer QUEUE_LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1
) (
    input clk,
    input rst_n,

    // AXI4-Lite read channels
    input                            s_axil_arvalid,
    output                           s_axil_arready,
    input  [`HL_AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    output                           s_axil_rvalid,
    input                            s_axil_rready,
    output [`HL_AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output [                    1:0] s_axil_rresp,

    // Global registers
    input [                 `HL_AXIL_DATA_WIDTH-1:0] scratch,
    input [                      `HL_IRQ_CAUSES-1:0] irq_status,
    input [                      `HL_IRQ_CAUSES-1:0] irq_enable,
    input [                 `HL_AXIL_DATA_WIDTH-1:0] load_low,
    input [`HL_COARSE_WIDTH-`HL_AXIL_DATA_WIDTH-1:0] load_high,
    input [                            CHANNELS-1:0] cal_select,
    input [                                     1:0] error,
    input                                            dma_enable,
    input [ `HL_AXIL_DATA_WIDTH-1:`HL_RING_LOG2_MIN] ring_base_low,
    input [                 `HL_AXIL_DATA_WIDTH-1:0] ring_base_high,
    input [                                     4:0] ring_size,
    input [                   `HL_POINTER_WIDTH-1:0] ring_tail,
    input [                 `HL_AXIL_DATA_WIDTH-1:0] irq_threshold,
    input [                 `HL_AXIL_DATA_WIDTH-1:0] irq_timer,
    input [                 `HL_AXIL_DATA_WIDTH-1:0] flush_timeout,
    input                                            stream_compress_written,
    input [                   `HL_CHANNEL_WIDTH-1:0] table_channel,
    input [                                     1:0] table_line,
    input [                      `HL_CODE_WIDTH-1:0] table_code,

    // Block status
    input                          channel_reset_busy,
    input                          dma_reset_busy,
    input                          table_reset_busy,
    input [  `HL_COARSE_WIDTH-1:0] coarse_count,
    input [   `HL_EPOCH_WIDTH-1:0] epoch,
    input [ `HL_POINTER_WIDTH-1:0] ring_head,
    input                          dma_running,
    input                          dma_stopped,
    input [                   1:0] dma_error_response,
    input                          dma_outstanding_none,
    input [`HL_AXI_ADDR_WIDTH-1:0] dma_error_address,
    input [          CHANNELS-1:0] table_busy,

    // Channel registers and status
    input [                 CHANNELS*16-1:0] shadow_ctrl,
    input [   CHANNELS*`HL_OFFSET_WIDTH-1:0] shadow_offset,
    input [CHANNELS*`HL_DEAD_TIME_WIDTH-1:0] shadow_dead_time,
    input [  CHANNELS*`HL_DIVIDER_WIDTH-1:0] shadow_divider,
    input [                    CHANNELS-1:0] channel_idle,
    input [                    CHANNELS-1:0] active_version,
    input [                    CHANNELS-1:0] table_ready,
    input [                    CHANNELS-1:0] queue_empty,
    input [                    CHANNELS-1:0] loss_pending,
    input [  CHANNELS*QUEUE_LEVEL_WIDTH-1:0] queue_level,

    // Counter read bus
    output [  `HL_COUNTER_SELECT_WIDTH-1:0] counter_select,
    input  [CHANNELS*`HL_COUNTER_WIDTH-1:0] counter_value,

    // Unit register port
    output [`HL_AXIL_ADDR_WIDTH-1:0] unit_address,
    input                            unit_hit,
    input                            unit_built,
    output                           unit_request,
    input                            unit_done,
    input  [`HL_AXIL_DATA_WIDTH-1:0] unit_read_data,
    input                            unit_error
);

  localparam integer ADDR_WIDTH = `HL_AXIL_ADDR_WIDTH;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CTRL_WIDTH = 16;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer CHANNEL_SHIFT = $clog2(`HL_REG_CHANNEL_STRIDE);
  localparam integer CAUSES = `HL_IRQ_CAUSES;
  localparam integer COUNTER_WIDTH = `HL_COUNTER_WIDTH;
  localparam integer SNAPSHOT_WIDTH = COUNTER_WIDTH - DATA_WIDTH;
  localparam integer COARSE_HIGH_WIDTH = `HL_COARSE_WIDTH - DATA_WIDTH;
  localparam integer RING_BASE_LSB = `HL_RING_LOG2_MIN;
  localparam integer RING_SIZE_WIDTH = 5;
  localparam integer ERROR_BITS = 2;
  localparam integer READ_STAGES = 4;
  localparam integer COUNTER_SHIFT = 3;
  localparam [CHANNEL_SHIFT-1:0] COUNTER_FIRST = `HL_CH_ACCEPTED_LO;
  localparam [ADDR_WIDTH-1:0] CHANNEL_BASE = `HL_REG_CHANNEL_BASE;
  localparam [ADDR_WIDTH-CHANNEL_SHIFT-1:0] CHANNEL_LIMIT = CHANNELS[ADDR_WIDTH-CHANNEL_SHIFT-1:0];

  // Field positions not in the common header
  localparam integer TABLE_SELECT_LINE_LSB = 4;
  localparam integer TABLE_SELECT_CODE_LSB = 8;
  localparam integer DMA_CTRL_ENABLE = 0;
  localparam integer STATUS_TABLE_BUSY = 0;
  localparam integer STATUS_CHANNEL_RESET = 1;
  localparam integer STATUS_DMA_RESET = 2;
  localparam integer STATUS_ALL_IDLE = 3;

  // Build identification
  localparam [4:0] BUILD_CHANNELS = CHANNELS[4:0];
  localparam [0:0] BUILD_HAS_HST = HAS_HST[0];
  localparam [0:0] BUILD_HAS_WND = HAS_WND[0];
  localparam [2:0] BUILD_HST_BANKS = HST_BANKS[2:0];
  localparam [DATA_WIDTH-1:0] BUILD_ID = {
    `HL_BUILD_MAGIC, `HL_VERSION, BUILD_CHANNELS, BUILD_HAS_HST, BUILD_HAS_WND, BUILD_HST_BANKS, 6'd0
  };

  localparam [1:0] READ_DATA = 2'd0;
  localparam [1:0] READ_COUNTER = 2'd1;
  localparam [1:0] READ_SNAPSHOT = 2'd2;
  localparam [1:0] READ_ERROR = 2'd3;

  integer index;
  genvar channel;

  // Read state
  reg                          ar_ready_reg;
  reg                          read_busy_reg;
  reg  [       ADDR_WIDTH-1:0] read_address_reg;
  reg  [      READ_STAGES-1:0] read_stage_reg;
  reg  [                  1:0] read_kind_reg;
  reg                          read_coarse_reg;
  reg  [       DATA_WIDTH-1:0] read_data_reg;
  reg  [COARSE_HIGH_WIDTH-1:0] read_coarse_high_reg;
  reg  [    CHANNEL_WIDTH-1:0] read_channel_reg;
  reg  [`HL_COUNTER_SELECT_WIDTH-1:0] counter_select_reg;
  reg  [    COUNTER_WIDTH-1:0] counter_mux_reg;
  reg  [   SNAPSHOT_WIDTH-1:0] snapshot_reg;
  reg                          read_unit_reg;
  reg                          unit_request_reg;
  reg                          rvalid_reg;
  reg  [                  1:0] rresp_reg;
  reg  [       DATA_WIDTH-1:0] rdata_reg;

  // Read decode
  reg                          read_global;
  reg  [                  1:0] read_kind;
  reg                          read_coarse;
  reg  [       DATA_WIDTH-1:0] global_read_data;
  reg  [       DATA_WIDTH-1:0] channel_read_data;
  reg  [`HL_COUNTER_SELECT_WIDTH-1:0] counter_select_next;

  wire                         ar_handshake;
  wire                         r_handshake;
  wire                         read_busy_next;
  wire [       ADDR_WIDTH-1:0] read_word;
  wire [ADDR_WIDTH-1:CHANNEL_SHIFT] read_relative;
  wire                         read_channel_hit;
  wire [    CHANNEL_WIDTH-1:0] read_channel;
  wire [       DATA_WIDTH-1:0] status_word;
  wire [       DATA_WIDTH-1:0] dma_status_word;
  wire [CHANNEL_SHIFT-1:COUNTER_SHIFT] counter_offset;
  wire [       DATA_WIDTH-1:0] channel_word             [0:CHANNELS-1];

  reg data_rst_n_reg;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Handshakes
  assign ar_handshake = s_axil_arvalid & ar_ready_reg;
  assign r_handshake = rvalid_reg & s_axil_rready;

  // Take one read at a time
  assign read_busy_next = (read_busy_reg | ar_handshake) & ~r_handshake;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg <= 1'b0;
      ar_ready_reg <= 1'b0;
      read_stage_reg <= {READ_STAGES{1'b0}};
    end else begin
      read_busy_reg <= read_busy_next;
      ar_ready_reg <= ~read_busy_next;
      read_stage_reg <= {read_stage_reg[READ_STAGES-2:0], ar_handshake};
    end
  end

  always @(posedge clk) begin
    if (ar_handshake) begin
      read_address_reg <= s_axil_araddr;
    end
  end

  // Decode the read address
  assign read_word = {read_address_reg[ADDR_WIDTH-1:2], 2'b00};
  assign read_relative = read_word[ADDR_WIDTH-1:CHANNEL_SHIFT] - CHANNEL_BASE[ADDR_WIDTH-1:CHANNEL_SHIFT];
  assign read_channel_hit = (read_word >= CHANNEL_BASE) &&
                            (read_relative < CHANNEL_LIMIT);
  assign read_channel = read_relative[CHANNEL_SHIFT+:CHANNEL_WIDTH];

  // Assemble the status words
  assign status_word[STATUS_TABLE_BUSY] = ~(&table_ready) | table_reset_busy;
  assign status_word[STATUS_CHANNEL_RESET] = channel_reset_busy;
  assign status_word[STATUS_DMA_RESET] = dma_reset_busy;
  assign status_word[STATUS_ALL_IDLE] = &channel_idle;
  assign status_word[DATA_WIDTH-1:STATUS_ALL_IDLE+1] = {(DATA_WIDTH - STATUS_ALL_IDLE - 1) {1'b0}};

  assign dma_status_word = {
    {(DATA_WIDTH - 5) {1'b0}}, dma_outstanding_none, dma_error_response, dma_stopped, dma_running
  };

  // Select the global register
  always @* begin
    global_read_data = {DATA_WIDTH{1'b0}};
    read_global = 1'b1;
    read_coarse = 1'b0;
    case (read_word)
      `HL_REG_BUILD_ID: global_read_data = BUILD_ID;
      `HL_REG_SCRATCH: global_read_data = scratch;
      `HL_REG_STATUS: global_read_data = status_word;
      `HL_REG_IRQ_STATUS: global_read_data[CAUSES-1:0] = irq_status;
      `HL_REG_IRQ_ENABLE: global_read_data[CAUSES-1:0] = irq_enable;
      `HL_REG_COARSE_LO: begin
        global_read_data = coarse_count[DATA_WIDTH-1:0];
        read_coarse = 1'b1;
      end
      `HL_REG_LOAD_LO: global_read_data = load_low;
      `HL_REG_LOAD_HI: global_read_data[COARSE_HIGH_WIDTH-1:0] = load_high;
      `HL_REG_EPOCH: global_read_data = epoch;
      `HL_REG_CAL_SELECT: global_read_data[CHANNELS-1:0] = cal_select;
      `HL_REG_ERROR: global_read_data[ERROR_BITS-1:0] = error;
      `HL_REG_DMA_CTRL: global_read_data[DMA_CTRL_ENABLE] = dma_enable;
      `HL_REG_DMA_STATUS: global_read_data = dma_status_word;
      `HL_REG_RING_BASE_LO: global_read_data[DATA_WIDTH-1:RING_BASE_LSB] = ring_base_low;
      `HL_REG_RING_BASE_HI: global_read_data = ring_base_high;
      `HL_REG_RING_SIZE: global_read_data[RING_SIZE_WIDTH-1:0] = ring_size;
      `HL_REG_RING_HEAD: global_read_data = ring_head;
      `HL_REG_RING_TAIL: global_read_data = ring_tail;
      `HL_REG_IRQ_THRESHOLD: global_read_data = irq_threshold;
      `HL_REG_IRQ_TIMER: global_read_data = irq_timer;
      `HL_REG_FLUSH_TIMEOUT: global_read_data = flush_timeout;
      `HL_REG_STREAM_CTRL: global_read_data[`HL_STREAM_CTRL_COMPRESS] = stream_compress_written;
      `HL_REG_DMA_ERROR_LO: global_read_data = dma_error_address[DATA_WIDTH-1:0];
      `HL_REG_DMA_ERROR_HI: global_read_data = dma_error_address[2*DATA_WIDTH-1:DATA_WIDTH];
      `HL_REG_TABLE_SELECT: begin
        global_read_data[CHANNEL_WIDTH-1:0] = table_channel;
        global_read_data[TABLE_SELECT_LINE_LSB+:2] = table_line;
        global_read_data[TABLE_SELECT_CODE_LSB+:`HL_CODE_WIDTH] = table_code;
      end
      `HL_REG_TABLE_STATUS: global_read_data[CHANNELS-1:0] = table_busy;
      `HL_REG_COARSE_HI, `HL_REG_APPLY, `HL_REG_SOFT_RESET, `HL_REG_LOAD, `HL_REG_TABLE_DATA,
      `HL_REG_WINDOW_DATA, `HL_REG_TABLE_SWAP:
      ;
      default: read_global = 1'b0;
    endcase
  end

  // Select the plain channel word by offset
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel

      reg [DATA_WIDTH-1:0] word;

      always @* begin
        word = {DATA_WIDTH{1'b0}};
        case (read_word[CHANNEL_SHIFT-1:0])
          `HL_CH_CTRL: word[CTRL_WIDTH-1:0] = shadow_ctrl[channel*CTRL_WIDTH+:CTRL_WIDTH];
          `HL_CH_OFFSET:
          word[`HL_OFFSET_WIDTH-1:0] = shadow_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH];
          `HL_CH_DEAD_TIME:
          word[`HL_DEAD_TIME_WIDTH-1:0] = shadow_dead_time[channel*`HL_DEAD_TIME_WIDTH+:`HL_DEAD_TIME_WIDTH];
          `HL_CH_DIVIDER:
          word[`HL_DIVIDER_WIDTH-1:0] = shadow_divider[channel*`HL_DIVIDER_WIDTH+:`HL_DIVIDER_WIDTH];
          `HL_CH_STATUS: begin
            word[`HL_CH_STATUS_IDLE] = channel_idle[channel];
            word[`HL_CH_STATUS_VERSION] = active_version[channel];
            word[`HL_CH_STATUS_READY] = table_ready[channel];
            word[`HL_CH_STATUS_EMPTY] = queue_empty[channel];
            word[`HL_CH_STATUS_LOSS] = loss_pending[channel];
          end
          `HL_CH_QUEUE_LEVEL: word[QUEUE_LEVEL_WIDTH-1:0] = queue_level[channel*QUEUE_LEVEL_WIDTH+:QUEUE_LEVEL_WIDTH];
          default: ;
        endcase
      end

      assign channel_word[channel] = word;

    end
  endgenerate

  // Pick the addressed channel
  always @* begin
    channel_read_data = {DATA_WIDTH{1'b0}};
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (read_channel == index[CHANNEL_WIDTH-1:0]) begin
        channel_read_data = channel_word[index];
      end
    end
  end

  // Classify the read
  assign counter_offset = read_word[CHANNEL_SHIFT-1:COUNTER_SHIFT] - COUNTER_FIRST[CHANNEL_SHIFT-1:COUNTER_SHIFT];

  always @* begin
    read_kind = READ_DATA;
    counter_select_next = counter_select_reg;
    if (read_global) begin
      if (read_word == `HL_REG_COARSE_HI) begin
        read_kind = READ_SNAPSHOT;
      end
    end else if (unit_hit && unit_built) begin
      read_kind = READ_DATA;
    end else if (read_channel_hit) begin
      case (read_word[CHANNEL_SHIFT-1:0])
        `HL_CH_ACCEPTED_LO, `HL_CH_FILTERED_LO, `HL_CH_LOST_LO, `HL_CH_MISS_LO, `HL_CH_MISSING_LO: begin
          read_kind = READ_COUNTER;
          counter_select_next = counter_offset;
        end
        `HL_CH_ACCEPTED_HI, `HL_CH_FILTERED_HI, `HL_CH_LOST_HI, `HL_CH_MISS_HI, `HL_CH_MISSING_HI:
        read_kind = READ_SNAPSHOT;
        default: read_kind = READ_DATA;
      endcase
    end else begin
      read_kind = READ_ERROR;
    end
  end

  // Register the decode, the plain read data and the counter select
  always @(posedge clk) begin
    if (!rst_n) begin
      counter_select_reg <= `HL_COUNTER_ACCEPTED;
      read_kind_reg <= READ_DATA;
      read_coarse_reg <= 1'b0;
      read_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      read_unit_reg <= 1'b0;
    end else if (read_stage_reg[0]) begin
      counter_select_reg <= counter_select_next;
      read_kind_reg <= read_kind;
      read_unit_reg <= ~read_global & unit_hit & unit_built;
      read_coarse_reg <= read_coarse;
      read_channel_reg <= read_channel;
    end
  end

  always @(posedge clk) begin
    if (read_stage_reg[0]) begin
      read_data_reg <= read_global ? global_read_data : channel_read_data;
      read_coarse_high_reg <= coarse_count[`HL_COARSE_WIDTH-1:DATA_WIDTH];
    end
  end

  // Take the addressed counter one clock after the select
  always @(posedge clk) begin
    if (read_stage_reg[2]) begin
      counter_mux_reg <= counter_value[read_channel_reg*COUNTER_WIDTH+:COUNTER_WIDTH];
    end
  end

  // Respond
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rresp_reg <= `HL_RESP_OKAY;
      rdata_reg <= {DATA_WIDTH{1'b0}};
    end else begin
      if (r_handshake) begin
        rvalid_reg <= 1'b0;
      end else if ((read_stage_reg[READ_STAGES-1] && !read_unit_reg) || unit_done) begin
        rvalid_reg <= 1'b1;
      end

      // Answer a unit read when the unit does
      if (unit_done) begin
        rresp_reg <= unit_error ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
        rdata_reg <= unit_read_data;
      end

      if (read_stage_reg[READ_STAGES-1] && !read_unit_reg) begin
        rresp_reg <= (read_kind_reg == READ_ERROR) ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
        case (read_kind_reg)
          READ_DATA: rdata_reg <= read_data_reg;
          READ_COUNTER: rdata_reg <= counter_mux_reg[DATA_WIDTH-1:0];
          READ_SNAPSHOT: rdata_reg <= {{(DATA_WIDTH - SNAPSHOT_WIDTH) {1'b0}}, snapshot_reg};
          default: rdata_reg <= {DATA_WIDTH{1'b0}};
        endcase
      end
    end
  end

  // Update the snapshot. Only a read answered from the last stage reads it,
  // and none is answered in the clock after reset.
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      snapshot_reg <= {SNAPSHOT_WIDTH{1'b0}};
    end else if (read_stage_reg[READ_STAGES-1] && !read_unit_reg) begin
      if (read_kind_reg == READ_COUNTER) begin
        snapshot_reg <= counter_mux_reg[COUNTER_WIDTH-1:DATA_WIDTH];
      end else if (read_kind_reg == READ_DATA && read_coarse_reg) begin
        snapshot_reg <= {{(SNAPSHOT_WIDTH - COARSE_HIGH_WIDTH) {1'b0}}, read_coarse_high_reg};
      end
    end
  end

  // Hold the unit request until the unit answers
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_request_reg <= 1'b0;
    end else if (unit_done) begin
      unit_request_reg <= 1'b0;
    end else if (read_stage_reg[1] && read_unit_reg) begin
      unit_request_reg <= 1'b1;
    end
  end

  // Outputs
  assign s_axil_arready = ar_ready_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;
  assign counter_select = counter_select_reg;
  assign unit_address = read_word;
  assign unit_request = unit_request_reg;

  wire unused_address = ^read_address_reg[1:0];

endmodule
