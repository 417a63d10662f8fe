// Register block

`include "hl_defs.vh"

module hl_reg #(
    parameter integer CHANNELS  = 16,
    parameter integer HAS_HST   = 1,
    parameter integer HAS_WND   = 1,
    parameter integer HST_BANKS = 4,
    parameter integer QUEUE_LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1
) (
    input clk,
    input rst_n,

    // AXI4-Lite subordinate
    input                              s_axil_awvalid,
    output                             s_axil_awready,
    input  [  `HL_AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  [                      2:0] s_axil_awprot,
    input                              s_axil_wvalid,
    output                             s_axil_wready,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0] s_axil_wstrb,
    output                             s_axil_bvalid,
    input                              s_axil_bready,
    output [                      1:0] s_axil_bresp,
    input                              s_axil_arvalid,
    output                             s_axil_arready,
    input  [  `HL_AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  [                      2:0] s_axil_arprot,
    output                             s_axil_rvalid,
    input                              s_axil_rready,
    output [  `HL_AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output [                      1:0] s_axil_rresp,

    output irq,

    // Channel settings and apply
    output                              apply_token,
    output [             CHANNELS*16-1:0] pending_ctrl,
    output [CHANNELS*`HL_OFFSET_WIDTH-1:0] pending_offset,
    output [CHANNELS*`HL_DEAD_TIME_WIDTH-1:0] pending_dead_time,
    output [CHANNELS*`HL_DIVIDER_WIDTH-1:0] pending_divider,
    input  [                CHANNELS-1:0] token_out,
    input  [                CHANNELS-1:0] offset_error,
    output                              flush,
    output [                CHANNELS-1:0] cal_select,

    // Channel status
    input [                     CHANNELS-1:0] channel_idle,
    input [                     CHANNELS-1:0] active_version,
    input [                     CHANNELS-1:0] table_ready,
    input [                     CHANNELS-1:0] queue_empty,
    input [                     CHANNELS-1:0] loss_pending,
    input [CHANNELS*QUEUE_LEVEL_WIDTH-1:0] queue_level,
    input [                     CHANNELS-1:0] loss_event,
    input [                     CHANNELS-1:0] miss_event,

    // Counter read bus
    output [     `HL_COUNTER_SELECT_WIDTH-1:0] counter_select,
    input  [CHANNELS*`HL_COUNTER_WIDTH-1:0] counter_value,

    // Table write port
    output                           table_reset,
    output [             CHANNELS-1:0] table_write_valid,
    output [             CHANNELS-1:0] window_write_valid,
    input  [             CHANNELS-1:0] table_write_ready,
    output [                     1:0] table_write_line,
    output [     `HL_CODE_WIDTH-1:0]  table_write_code,
    output [    `HL_TABLE_WIDTH-1:0]  table_write_value,
    output [     `HL_CODE_WIDTH-1:0]  window_write_window,
    output [    `HL_GUARD_WIDTH-1:0]  window_write_guard,
    output [             CHANNELS-1:0] table_swap,
    input  [             CHANNELS-1:0] table_busy,

    // Coarse counter
    output                        load_valid,
    output [`HL_COARSE_WIDTH-1:0] load_value,
    input  [`HL_COARSE_WIDTH-1:0] coarse_count,
    input  [ `HL_EPOCH_WIDTH-1:0] epoch,
    input                         rollover_event,

    // Merge and analysis units
    input merge_empty,
    input analysis_idle,

    // Stream writer
    output                           dma_enable,
    output                           dma_flush,
    output [ `HL_AXI_ADDR_WIDTH-1:0] ring_base,
    output [                    4:0] ring_size,
    output [`HL_POINTER_WIDTH-1:0]   ring_tail,
    output [                   31:0] irq_threshold,
    output [                   31:0] irq_timer,
    output [                   31:0] flush_timeout,
    output                           dma_soft_reset,
    input                            dma_soft_reset_done,
    input  [`HL_POINTER_WIDTH-1:0]   ring_head,
    input                            dma_running,
    input                            dma_stopped,
    input  [                    1:0] dma_error_response,
    input                            dma_outstanding_none,
    input                            dma_empty,
    input  [ `HL_AXI_ADDR_WIDTH-1:0] dma_error_address,
    input                            dma_threshold_event,
    input                            dma_timer_event,
    input                            dma_error_event,

    // Unit register port
    output [                  `HL_UNITS-1:0] unit_request,
    output                                   unit_write,
    output [        `HL_AXIL_ADDR_WIDTH-1:0] unit_address,
    output [        `HL_AXIL_DATA_WIDTH-1:0] unit_write_data,
    output [      `HL_AXIL_DATA_WIDTH/8-1:0] unit_write_strobe,
    input  [                  `HL_UNITS-1:0] unit_done,
    input  [`HL_UNITS*`HL_AXIL_DATA_WIDTH-1:0] unit_read_data,
    input  [                  `HL_UNITS-1:0] unit_error,

    // Unit resets and interrupt causes
    output                 cal_soft_reset,
    output                 analysis_soft_reset,
    input  [`HL_UNITS-1:0] unit_reset_busy,
    input                  cal_done_event,
    input                  cal_timeout_event,
    input                  cal_error_event,
    input                  measure_event,
    input                  histogram_event,
    input                  wander_event,

    // Offsets proposed by calibration
    input                                 offset_load,
    input  [                CHANNELS-1:0] offset_load_mask,
    input  [CHANNELS*`HL_OFFSET_WIDTH-1:0] proposed_offset
);

  localparam integer ADDR_WIDTH = `HL_AXIL_ADDR_WIDTH;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer STROBE_WIDTH = DATA_WIDTH / 8;
  localparam integer CTRL_WIDTH = 16;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer CHANNEL_SHIFT = $clog2(`HL_REG_CHANNEL_STRIDE);
  localparam integer CAUSES = `HL_IRQ_CAUSES;
  localparam integer COARSE_HIGH_WIDTH = `HL_COARSE_WIDTH - DATA_WIDTH;
  localparam integer RING_BASE_LSB = `HL_RING_LOG2_MIN;
  localparam integer RING_SIZE_WIDTH = 5;
  localparam integer ERROR_BITS = 2;
  localparam integer RESET_BITS = `HL_RESET_ANALYSIS + 1;
  localparam [ADDR_WIDTH-1:0] CHANNEL_BASE = `HL_REG_CHANNEL_BASE;

  // Field positions not in the common header
  localparam integer TABLE_SELECT_LINE_LSB = 4;
  localparam integer TABLE_SELECT_CODE_LSB = 8;
  localparam integer WINDOW_GUARD_LSB = 8;
  localparam integer DMA_CTRL_ENABLE = 0;
  localparam integer DMA_CTRL_FLUSH = 1;

  localparam [`HL_CODE_WIDTH-1:0] LAST_TABLE_CODE = `HL_CODES - 1;
  localparam [`HL_CODE_WIDTH-1:0] WINDOW_MAX = `HL_TAPS;
  localparam [ADDR_WIDTH-CHANNEL_SHIFT-1:0] CHANNEL_LIMIT = CHANNELS[ADDR_WIDTH-CHANNEL_SHIFT-1:0];
  localparam [CHANNEL_WIDTH:0] TABLE_CHANNEL_LIMIT = CHANNELS[CHANNEL_WIDTH:0];
  localparam [RING_SIZE_WIDTH-1:0] RING_SIZE_RESET = `HL_RING_LOG2_MIN;

  localparam [2:0] WRITE_IDLE = 3'd0;
  localparam [2:0] WRITE_EXECUTE = 3'd1;
  localparam [2:0] WRITE_APPLY = 3'd2;
  localparam [2:0] WRITE_TABLE = 3'd3;
  localparam [2:0] WRITE_RESET = 3'd4;
  localparam [2:0] WRITE_RESPOND = 3'd5;
  localparam [2:0] WRITE_LOAD = 3'd6;
  localparam [2:0] WRITE_UNIT = 3'd7;

  // Hold the load response until the count copies hold only loaded counts
  localparam integer LOAD_SETTLE = `HL_LOAD_DELAY + `HL_CHOICE_COPIES + 1;
  localparam integer LOAD_SETTLE_WIDTH = $clog2(LOAD_SETTLE + 1);

  genvar channel;

  // Write channel state
  reg  [                  2:0] write_state_reg;
  reg  [                  2:0] write_state_next;
  reg                          aw_ready_reg;
  reg                          w_ready_reg;
  reg                          aw_full_reg;
  reg                          w_full_reg;
  reg  [       ADDR_WIDTH-1:0] write_address_reg;
  reg  [       DATA_WIDTH-1:0] write_data_reg;
  reg  [     STROBE_WIDTH-1:0] write_strobe_reg;
  reg                          bvalid_reg;
  reg  [                  1:0] bresp_reg;

  // Global registers
  reg  [       DATA_WIDTH-1:0] scratch_reg;
  reg  [           CAUSES-1:0] irq_status_reg;
  reg  [           CAUSES-1:0] irq_enable_reg;
  reg                          irq_reg;
  reg  [       DATA_WIDTH-1:0] load_low_reg;
  reg  [COARSE_HIGH_WIDTH-1:0] load_high_reg;
  reg                          load_valid_reg;
  reg  [LOAD_SETTLE_WIDTH-1:0] load_settle_reg;
  reg  [         CHANNELS-1:0] cal_select_reg;
  reg  [       ERROR_BITS-1:0] error_reg;
  reg                          dma_enable_reg;
  reg                          dma_flush_reg;
  reg  [DATA_WIDTH-1:RING_BASE_LSB] ring_base_low_reg;
  reg  [       DATA_WIDTH-1:0] ring_base_high_reg;
  reg  [  RING_SIZE_WIDTH-1:0] ring_size_reg;
  reg  [`HL_POINTER_WIDTH-1:0] ring_tail_reg;
  reg  [       DATA_WIDTH-1:0] irq_threshold_reg;
  reg  [       DATA_WIDTH-1:0] irq_timer_reg;
  reg  [       DATA_WIDTH-1:0] flush_timeout_reg;

  // Table port
  reg  [    CHANNEL_WIDTH-1:0] table_channel_reg;
  reg  [                  1:0] table_line_reg;
  reg  [   `HL_CODE_WIDTH-1:0] table_code_reg;
  reg  [  `HL_TABLE_WIDTH-1:0] table_value_reg;
  reg  [   `HL_CODE_WIDTH-1:0] window_reg;
  reg  [  `HL_GUARD_WIDTH-1:0] guard_reg;
  reg  [         CHANNELS-1:0] table_write_valid_reg;
  reg  [         CHANNELS-1:0] window_write_valid_reg;
  reg  [         CHANNELS-1:0] table_swap_reg;

  // Apply and soft reset
  reg                          apply_token_reg;
  reg  [         CHANNELS-1:0] token_seen_reg;
  wire                         dma_reset_busy;
  wire                         table_reset_busy;

  // Write decode
  reg                          write_mapped;
  reg                          write_scratch;
  reg                          write_apply;
  reg                          write_soft_reset;
  reg                          write_irq_status;
  reg                          write_irq_enable;
  reg                          write_load_low;
  reg                          write_load_high;
  reg                          write_load;
  reg                          write_cal_select;
  reg                          write_error;
  reg                          write_dma_ctrl;
  reg                          write_ring_base_low;
  reg                          write_ring_base_high;
  reg                          write_ring_size;
  reg                          write_ring_tail;
  reg                          write_irq_threshold;
  reg                          write_irq_timer;
  reg                          write_flush_timeout;
  reg                          write_table_select;
  reg                          write_table_data;
  reg                          write_window_data;
  reg                          write_table_swap;

  wire                         aw_handshake;
  wire                         w_handshake;
  wire                         b_handshake;
  wire                         aw_full_next;
  wire                         w_full_next;
  wire                         write_execute;
  wire [       ADDR_WIDTH-1:0] write_word;
  wire [ADDR_WIDTH-1:CHANNEL_SHIFT] write_relative;
  wire                         write_channel_hit;
  wire [    CHANNEL_WIDTH-1:0] write_channel;
  wire [       DATA_WIDTH-1:0] write_mask;
  wire [       DATA_WIDTH-1:0] write_bits;
  wire                         table_target_valid;
  wire                         table_request;
  wire                         table_refused;
  wire                         table_taken;
  wire                         apply_request;
  wire                         reset_request;
  wire                         reset_finished;
  wire                         load_request;
  wire                         load_allowed;
  wire                         load_accepted;
  wire                         load_refused;
  wire [         CHANNELS-1:0] token_seen_next;
  wire [           CAUSES-1:0] irq_set;
  wire [           CAUSES-1:0] irq_clear;
  wire [         CHANNELS-1:0] channel_write_enable;
  wire [         CHANNELS-1:0] table_channel_select;
  wire [CHANNELS*CTRL_WIDTH-1:0] shadow_ctrl;
  wire [CHANNELS*`HL_OFFSET_WIDTH-1:0] shadow_offset;
  wire [CHANNELS*`HL_DEAD_TIME_WIDTH-1:0] shadow_dead_time;
  wire [CHANNELS*`HL_DIVIDER_WIDTH-1:0] shadow_divider;
  wire                         write_unit_hit;
  wire                         write_unit_built;
  wire                         write_unit_request;
  wire                         write_unit_done;
  wire                         write_unit_error;
  wire [       ADDR_WIDTH-1:0] read_unit_address;
  wire                         read_unit_hit;
  wire                         read_unit_built;
  wire                         read_unit_request;
  wire                         read_unit_done;
  wire [       DATA_WIDTH-1:0] read_unit_data;
  wire                         read_unit_error;
  wire                         unit_access;

  // Handshakes
  assign aw_handshake = s_axil_awvalid & aw_ready_reg;
  assign w_handshake = s_axil_wvalid & w_ready_reg;
  assign b_handshake = bvalid_reg & s_axil_bready;

  // Write channel

  // Capture address and data in either order
  assign aw_full_next = aw_full_reg | aw_handshake;
  assign w_full_next = w_full_reg | w_handshake;

  always @(posedge clk) begin
    if (aw_handshake) begin
      write_address_reg <= s_axil_awaddr;
    end
    if (w_handshake) begin
      write_data_reg <= s_axil_wdata;
      write_strobe_reg <= s_axil_wstrb;
    end
  end

  // Decode the write address
  assign write_execute = (write_state_reg == WRITE_EXECUTE);
  assign write_word = {write_address_reg[ADDR_WIDTH-1:2], 2'b00};
  assign write_relative = write_word[ADDR_WIDTH-1:CHANNEL_SHIFT] - CHANNEL_BASE[ADDR_WIDTH-1:CHANNEL_SHIFT];
  assign write_channel_hit = (write_word >= CHANNEL_BASE) &&
                             (write_relative < CHANNEL_LIMIT);
  assign write_channel = write_relative[CHANNEL_SHIFT+:CHANNEL_WIDTH];

  always @* begin
    write_mapped = 1'b1;
    write_scratch = 1'b0;
    write_apply = 1'b0;
    write_soft_reset = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_load_low = 1'b0;
    write_load_high = 1'b0;
    write_load = 1'b0;
    write_cal_select = 1'b0;
    write_error = 1'b0;
    write_dma_ctrl = 1'b0;
    write_ring_base_low = 1'b0;
    write_ring_base_high = 1'b0;
    write_ring_size = 1'b0;
    write_ring_tail = 1'b0;
    write_irq_threshold = 1'b0;
    write_irq_timer = 1'b0;
    write_flush_timeout = 1'b0;
    write_table_select = 1'b0;
    write_table_data = 1'b0;
    write_window_data = 1'b0;
    write_table_swap = 1'b0;
    case (write_word)
      `HL_REG_BUILD_ID, `HL_REG_STATUS, `HL_REG_COARSE_LO, `HL_REG_COARSE_HI, `HL_REG_EPOCH,
      `HL_REG_DMA_STATUS, `HL_REG_RING_HEAD, `HL_REG_DMA_ERROR_LO, `HL_REG_DMA_ERROR_HI,
      `HL_REG_TABLE_STATUS:
      ;
      `HL_REG_SCRATCH: write_scratch = 1'b1;
      `HL_REG_APPLY: write_apply = 1'b1;
      `HL_REG_SOFT_RESET: write_soft_reset = 1'b1;
      `HL_REG_IRQ_STATUS: write_irq_status = 1'b1;
      `HL_REG_IRQ_ENABLE: write_irq_enable = 1'b1;
      `HL_REG_LOAD_LO: write_load_low = 1'b1;
      `HL_REG_LOAD_HI: write_load_high = 1'b1;
      `HL_REG_LOAD: write_load = 1'b1;
      `HL_REG_CAL_SELECT: write_cal_select = 1'b1;
      `HL_REG_ERROR: write_error = 1'b1;
      `HL_REG_DMA_CTRL: write_dma_ctrl = 1'b1;
      `HL_REG_RING_BASE_LO: write_ring_base_low = 1'b1;
      `HL_REG_RING_BASE_HI: write_ring_base_high = 1'b1;
      `HL_REG_RING_SIZE: write_ring_size = 1'b1;
      `HL_REG_RING_TAIL: write_ring_tail = 1'b1;
      `HL_REG_IRQ_THRESHOLD: write_irq_threshold = 1'b1;
      `HL_REG_IRQ_TIMER: write_irq_timer = 1'b1;
      `HL_REG_FLUSH_TIMEOUT: write_flush_timeout = 1'b1;
      `HL_REG_TABLE_SELECT: write_table_select = 1'b1;
      `HL_REG_TABLE_DATA: write_table_data = 1'b1;
      `HL_REG_WINDOW_DATA: write_window_data = 1'b1;
      `HL_REG_TABLE_SWAP: write_table_swap = 1'b1;
      default: write_mapped = write_channel_hit | (write_unit_hit & write_unit_built);
    endcase
  end

  // Expand byte strobes to a bit mask
  assign write_mask = {
    {8{write_strobe_reg[3]}}, {8{write_strobe_reg[2]}}, {8{write_strobe_reg[1]}}, {8{write_strobe_reg[0]}}
  };
  assign write_bits = write_data_reg & write_mask;

  // Classify commands
  assign apply_request = write_execute & write_apply & write_bits[0];
  assign reset_request = write_execute & write_soft_reset & (|write_bits[RESET_BITS-1:0]);
  assign load_request = write_execute & write_load & write_bits[0];
  assign load_allowed = (&channel_idle) & merge_empty & dma_empty;
  assign load_accepted = load_request & load_allowed & analysis_idle;
  assign load_refused = load_request & ~(load_allowed & analysis_idle);
  assign table_target_valid = ({1'b0, table_channel_reg} < TABLE_CHANNEL_LIMIT) &&
                              (write_window_data || (table_code_reg <= LAST_TABLE_CODE));
  assign table_request = write_execute & (write_table_data | write_window_data) &
                         (|write_strobe_reg[1:0]) & table_target_valid;
  assign table_refused = write_execute & (write_table_data | write_window_data) &
                         (|write_strobe_reg[1:0]) & ~table_target_valid;
  assign table_taken = |((table_write_valid_reg | window_write_valid_reg) & table_write_ready);
  assign token_seen_next = token_seen_reg | token_out;
  assign unit_access = write_unit_hit & write_unit_built;
  assign write_unit_request = (write_state_reg == WRITE_UNIT);

  // Sequence the write
  always @* begin
    write_state_next = write_state_reg;
    case (write_state_reg)
      WRITE_IDLE: begin
        if (aw_full_next && w_full_next) begin
          write_state_next = WRITE_EXECUTE;
        end
      end
      WRITE_EXECUTE: begin
        if (apply_request) begin
          write_state_next = WRITE_APPLY;
        end else if (reset_request) begin
          write_state_next = WRITE_RESET;
        end else if (table_request) begin
          write_state_next = WRITE_TABLE;
        end else if (load_accepted) begin
          write_state_next = WRITE_LOAD;
        end else if (unit_access) begin
          write_state_next = WRITE_UNIT;
        end else begin
          write_state_next = WRITE_RESPOND;
        end
      end
      WRITE_APPLY: begin
        if (&token_seen_next) begin
          write_state_next = WRITE_RESPOND;
        end
      end
      WRITE_TABLE: begin
        if (table_taken) begin
          write_state_next = WRITE_RESPOND;
        end
      end
      WRITE_RESET: begin
        if (reset_finished) begin
          write_state_next = WRITE_RESPOND;
        end
      end
      WRITE_LOAD: begin
        if (load_settle_reg == {LOAD_SETTLE_WIDTH{1'b0}}) begin
          write_state_next = WRITE_RESPOND;
        end
      end
      WRITE_UNIT: begin
        if (write_unit_done) begin
          write_state_next = WRITE_RESPOND;
        end
      end
      WRITE_RESPOND: begin
        if (b_handshake) begin
          write_state_next = WRITE_IDLE;
        end
      end
      default: write_state_next = WRITE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= WRITE_IDLE;
      aw_full_reg <= 1'b0;
      w_full_reg <= 1'b0;
      aw_ready_reg <= 1'b0;
      w_ready_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= `HL_RESP_OKAY;
    end else begin
      write_state_reg <= write_state_next;
      aw_full_reg <= aw_full_next & (write_state_next == WRITE_IDLE);
      w_full_reg <= w_full_next & (write_state_next == WRITE_IDLE);
      aw_ready_reg <= (write_state_next == WRITE_IDLE) & ~aw_full_next;
      w_ready_reg <= (write_state_next == WRITE_IDLE) & ~w_full_next;
      if (write_execute) begin
        bresp_reg <= (!write_mapped || table_refused) ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
      end else if (write_unit_done) begin
        bresp_reg <= write_unit_error ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
      end
      if (b_handshake) begin
        bvalid_reg <= 1'b0;
      end else if (write_state_next == WRITE_RESPOND && write_state_reg != WRITE_RESPOND) begin
        bvalid_reg <= 1'b1;
      end
    end
  end

  // Global registers

  always @(posedge clk) begin
    if (!rst_n) begin
      scratch_reg <= {DATA_WIDTH{1'b0}};
      irq_enable_reg <= {CAUSES{1'b0}};
      load_low_reg <= {DATA_WIDTH{1'b0}};
      load_high_reg <= {COARSE_HIGH_WIDTH{1'b0}};
      cal_select_reg <= {CHANNELS{1'b0}};
      dma_enable_reg <= 1'b0;
      ring_base_low_reg <= {(DATA_WIDTH - RING_BASE_LSB) {1'b0}};
      ring_base_high_reg <= {DATA_WIDTH{1'b0}};
      ring_size_reg <= RING_SIZE_RESET;
      ring_tail_reg <= {`HL_POINTER_WIDTH{1'b0}};
      irq_threshold_reg <= {DATA_WIDTH{1'b0}};
      irq_timer_reg <= {DATA_WIDTH{1'b0}};
      flush_timeout_reg <= {DATA_WIDTH{1'b0}};
    end else if (write_execute) begin
      if (write_scratch) begin
        scratch_reg <= (scratch_reg & ~write_mask) | write_bits;
      end
      if (write_irq_enable) begin
        irq_enable_reg <= (irq_enable_reg & ~write_mask[CAUSES-1:0]) | write_bits[CAUSES-1:0];
      end
      if (write_load_low) begin
        load_low_reg <= (load_low_reg & ~write_mask) | write_bits;
      end
      if (write_load_high) begin
        load_high_reg <= (load_high_reg & ~write_mask[COARSE_HIGH_WIDTH-1:0]) |
                         write_bits[COARSE_HIGH_WIDTH-1:0];
      end
      if (write_cal_select) begin
        cal_select_reg <= (cal_select_reg & ~write_mask[CHANNELS-1:0]) | write_bits[CHANNELS-1:0];
      end
      if (write_dma_ctrl && write_strobe_reg[0]) begin
        dma_enable_reg <= write_data_reg[DMA_CTRL_ENABLE];
      end
      if (write_ring_base_low) begin
        ring_base_low_reg <= (ring_base_low_reg & ~write_mask[DATA_WIDTH-1:RING_BASE_LSB]) |
                             write_bits[DATA_WIDTH-1:RING_BASE_LSB];
      end
      if (write_ring_base_high) begin
        ring_base_high_reg <= (ring_base_high_reg & ~write_mask) | write_bits;
      end
      if (write_ring_size) begin
        ring_size_reg <= (ring_size_reg & ~write_mask[RING_SIZE_WIDTH-1:0]) |
                         write_bits[RING_SIZE_WIDTH-1:0];
      end
      // A DMA soft reset clears the head, so the tail restarts from zero with it
      if (reset_request && write_bits[`HL_RESET_DMA]) begin
        ring_tail_reg <= {`HL_POINTER_WIDTH{1'b0}};
      end else if (write_ring_tail) begin
        ring_tail_reg <= (ring_tail_reg & ~write_mask) | write_bits;
      end
      if (write_irq_threshold) begin
        irq_threshold_reg <= (irq_threshold_reg & ~write_mask) | write_bits;
      end
      if (write_irq_timer) begin
        irq_timer_reg <= (irq_timer_reg & ~write_mask) | write_bits;
      end
      if (write_flush_timeout) begin
        flush_timeout_reg <= (flush_timeout_reg & ~write_mask) | write_bits;
      end
    end
  end

  // Pulse commands
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_flush_reg <= 1'b0;
      table_swap_reg <= {CHANNELS{1'b0}};
      load_valid_reg <= 1'b0;
      load_settle_reg <= {LOAD_SETTLE_WIDTH{1'b0}};
      apply_token_reg <= 1'b0;
    end else begin
      dma_flush_reg <= write_execute & write_dma_ctrl & write_bits[DMA_CTRL_FLUSH];
      table_swap_reg <= (write_execute & write_table_swap) ? write_bits[CHANNELS-1:0] : {CHANNELS{1'b0}};
      load_valid_reg <= load_accepted;
      if (load_accepted) begin
        load_settle_reg <= LOAD_SETTLE[LOAD_SETTLE_WIDTH-1:0];
      end else if (load_settle_reg != {LOAD_SETTLE_WIDTH{1'b0}}) begin
        load_settle_reg <= load_settle_reg - 1'b1;
      end
      apply_token_reg <= apply_request;
    end
  end

  // Collect tokens from every channel
  always @(posedge clk) begin
    if (!rst_n) begin
      token_seen_reg <= {CHANNELS{1'b0}};
    end else if (apply_request) begin
      token_seen_reg <= {CHANNELS{1'b0}};
    end else if (write_state_reg == WRITE_APPLY) begin
      token_seen_reg <= token_seen_next;
    end
  end

  // Soft reset

  hl_reg_reset #(
      .CHANNELS(CHANNELS)
  ) u_reset (
      .clk                (clk),
      .rst_n              (rst_n),
      .reset_request      (reset_request),
      .write_bits         (write_bits[RESET_BITS-1:0]),
      .dma_soft_reset_done(dma_soft_reset_done),
      .table_ready        (table_ready),
      .unit_reset_busy    (unit_reset_busy),
      .flush              (flush),
      .dma_soft_reset     (dma_soft_reset),
      .table_reset        (table_reset),
      .cal_soft_reset     (cal_soft_reset),
      .analysis_soft_reset(analysis_soft_reset),
      .dma_reset_busy     (dma_reset_busy),
      .table_reset_busy   (table_reset_busy),
      .finished           (reset_finished)
  );

  // Table port

  always @(posedge clk) begin
    if (!rst_n) begin
      table_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      table_line_reg <= 2'd0;
      table_code_reg <= {`HL_CODE_WIDTH{1'b0}};
    end else if (write_execute && write_table_select) begin
      if (write_strobe_reg[0]) begin
        table_channel_reg <= write_data_reg[CHANNEL_WIDTH-1:0];
        table_line_reg <= write_data_reg[TABLE_SELECT_LINE_LSB+:2];
      end
      if (write_strobe_reg[1]) begin
        table_code_reg <= write_data_reg[TABLE_SELECT_CODE_LSB+:`HL_CODE_WIDTH];
      end
    end else if (write_state_reg == WRITE_TABLE && table_taken && (|table_write_valid_reg)) begin
      table_code_reg <= (table_code_reg == LAST_TABLE_CODE) ? {`HL_CODE_WIDTH{1'b0}} : table_code_reg + 1'b1;
    end
  end

  assign table_channel_select = {{(CHANNELS - 1) {1'b0}}, 1'b1} << table_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_write_valid_reg <= {CHANNELS{1'b0}};
      window_write_valid_reg <= {CHANNELS{1'b0}};
    end else if (table_request) begin
      table_write_valid_reg <= write_table_data ? table_channel_select : {CHANNELS{1'b0}};
      window_write_valid_reg <= write_window_data ? table_channel_select : {CHANNELS{1'b0}};
    end else if (table_taken) begin
      table_write_valid_reg <= {CHANNELS{1'b0}};
      window_write_valid_reg <= {CHANNELS{1'b0}};
    end
  end

  // Hold the entry or window pair while the channel takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      table_value_reg <= {`HL_TABLE_WIDTH{1'b0}};
      window_reg <= WINDOW_MAX;
      guard_reg <= {`HL_GUARD_WIDTH{1'b0}};
    end else if (table_request) begin
      table_value_reg <= write_bits[`HL_TABLE_WIDTH-1:0];
      if (write_bits[`HL_CODE_WIDTH-1:0] == {`HL_CODE_WIDTH{1'b0}} ||
          write_bits[`HL_CODE_WIDTH-1:0] > WINDOW_MAX) begin
        window_reg <= WINDOW_MAX;
      end else begin
        window_reg <= write_bits[`HL_CODE_WIDTH-1:0];
      end
      guard_reg <= write_bits[WINDOW_GUARD_LSB+:`HL_GUARD_WIDTH];
    end
  end

  // Interrupts and errors

  assign irq_set[`HL_IRQ_THRESHOLD] = dma_threshold_event;
  assign irq_set[`HL_IRQ_TIMER] = dma_timer_event;
  assign irq_set[`HL_IRQ_DMA_ERROR] = dma_error_event;
  assign irq_set[`HL_IRQ_LOSS] = |loss_event;
  assign irq_set[`HL_IRQ_APPLY_ERROR] = |offset_error;
  assign irq_set[`HL_IRQ_LOAD_ERROR] = load_refused;
  assign irq_set[`HL_IRQ_WINDOW_MISS] = |miss_event;
  assign irq_set[`HL_IRQ_ROLLOVER] = rollover_event;
  assign irq_set[`HL_IRQ_RESET_DONE] = (write_state_reg == WRITE_RESET) & reset_finished;
  assign irq_set[`HL_IRQ_CAL_DONE] = cal_done_event;
  assign irq_set[`HL_IRQ_CAL_TIMEOUT] = cal_timeout_event;
  assign irq_set[`HL_IRQ_MEASURE] = measure_event;
  assign irq_set[`HL_IRQ_HISTOGRAM] = histogram_event;
  assign irq_set[`HL_IRQ_WANDER] = wander_event;
  assign irq_set[`HL_IRQ_CAL_ERROR] = cal_error_event;

  assign irq_clear = (write_execute && write_irq_status) ? write_bits[CAUSES-1:0] : {CAUSES{1'b0}};

  // Clear first, so a cause set in the same clock stays set
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {CAUSES{1'b0}};
      irq_reg <= 1'b0;
      error_reg <= {ERROR_BITS{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
      error_reg[`HL_ERROR_OFFSET] <= (error_reg[`HL_ERROR_OFFSET] &
                                      ~(write_execute & write_error & write_bits[`HL_ERROR_OFFSET])) |
                                     (|offset_error);
      error_reg[`HL_ERROR_LOAD] <= (error_reg[`HL_ERROR_LOAD] &
                                    ~(write_execute & write_error & write_bits[`HL_ERROR_LOAD])) |
                                   load_refused;
    end
  end

  // Channel registers

  assign channel_write_enable = (write_execute && write_channel_hit && write_mapped) ?
                                ({{(CHANNELS - 1) {1'b0}}, 1'b1} << write_channel) : {CHANNELS{1'b0}};

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel

      hl_reg_channel u_channel (
          .clk              (clk),
          .rst_n            (rst_n),
          .write_enable     (channel_write_enable[channel]),
          .write_offset     (write_word[CHANNEL_SHIFT-1:0]),
          .write_data       (write_data_reg),
          .write_strobe     (write_strobe_reg),
          .apply            (apply_request),
          .offset_load      (offset_load & offset_load_mask[channel]),
          .offset_load_value(proposed_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .shadow_ctrl      (shadow_ctrl[channel*CTRL_WIDTH+:CTRL_WIDTH]),
          .shadow_offset    (shadow_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .shadow_dead_time (shadow_dead_time[channel*`HL_DEAD_TIME_WIDTH+:`HL_DEAD_TIME_WIDTH]),
          .shadow_divider   (shadow_divider[channel*`HL_DIVIDER_WIDTH+:`HL_DIVIDER_WIDTH]),
          .pending_ctrl     (pending_ctrl[channel*CTRL_WIDTH+:CTRL_WIDTH]),
          .pending_offset   (pending_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .pending_dead_time(pending_dead_time[channel*`HL_DEAD_TIME_WIDTH+:`HL_DEAD_TIME_WIDTH]),
          .pending_divider  (pending_divider[channel*`HL_DIVIDER_WIDTH+:`HL_DIVIDER_WIDTH])
      );

    end
  endgenerate

  // Read channel

  hl_reg_read #(
      .CHANNELS         (CHANNELS),
      .HAS_HST          (HAS_HST),
      .HAS_WND          (HAS_WND),
      .HST_BANKS        (HST_BANKS),
      .QUEUE_LEVEL_WIDTH(QUEUE_LEVEL_WIDTH)
  ) u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .scratch             (scratch_reg),
      .irq_status          (irq_status_reg),
      .irq_enable          (irq_enable_reg),
      .load_low            (load_low_reg),
      .load_high           (load_high_reg),
      .cal_select          (cal_select_reg),
      .error               (error_reg),
      .dma_enable          (dma_enable_reg),
      .ring_base_low       (ring_base_low_reg),
      .ring_base_high      (ring_base_high_reg),
      .ring_size           (ring_size_reg),
      .ring_tail           (ring_tail_reg),
      .irq_threshold       (irq_threshold_reg),
      .irq_timer           (irq_timer_reg),
      .flush_timeout       (flush_timeout_reg),
      .table_channel       (table_channel_reg),
      .table_line          (table_line_reg),
      .table_code          (table_code_reg),
      .channel_reset_busy  (flush),
      .dma_reset_busy      (dma_reset_busy),
      .table_reset_busy    (table_reset_busy),
      .coarse_count        (coarse_count),
      .epoch               (epoch),
      .ring_head           (ring_head),
      .dma_running         (dma_running),
      .dma_stopped         (dma_stopped),
      .dma_error_response  (dma_error_response),
      .dma_outstanding_none(dma_outstanding_none),
      .dma_error_address   (dma_error_address),
      .table_busy          (table_busy),
      .shadow_ctrl         (shadow_ctrl),
      .shadow_offset       (shadow_offset),
      .shadow_dead_time    (shadow_dead_time),
      .shadow_divider      (shadow_divider),
      .channel_idle        (channel_idle),
      .active_version      (active_version),
      .table_ready         (table_ready),
      .queue_empty         (queue_empty),
      .loss_pending        (loss_pending),
      .queue_level         (queue_level),
      .counter_select      (counter_select),
      .counter_value       (counter_value),
      .unit_address        (read_unit_address),
      .unit_hit            (read_unit_hit),
      .unit_built          (read_unit_built),
      .unit_request        (read_unit_request),
      .unit_done           (read_unit_done),
      .unit_read_data      (read_unit_data),
      .unit_error          (read_unit_error)
  );

  // Unit register port

  hl_reg_unit #(
      .HAS_HST(HAS_HST),
      .HAS_WND(HAS_WND)
  ) u_unit (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_address    (write_word),
      .write_hit        (write_unit_hit),
      .write_built      (write_unit_built),
      .read_address     (read_unit_address),
      .read_hit         (read_unit_hit),
      .read_built       (read_unit_built),
      .write_request    (write_unit_request),
      .write_data       (write_data_reg),
      .write_strobe     (write_strobe_reg),
      .write_done       (write_unit_done),
      .write_error      (write_unit_error),
      .read_request     (read_unit_request),
      .read_done        (read_unit_done),
      .read_data        (read_unit_data),
      .read_error       (read_unit_error),
      .unit_request     (unit_request),
      .unit_write       (unit_write),
      .unit_address     (unit_address),
      .unit_write_data  (unit_write_data),
      .unit_write_strobe(unit_write_strobe),
      .unit_done        (unit_done),
      .unit_read_data   (unit_read_data),
      .unit_error       (unit_error)
  );

  // Outputs

  assign s_axil_awready = aw_ready_reg;
  assign s_axil_wready = w_ready_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign irq = irq_reg;

  assign apply_token = apply_token_reg;
  assign cal_select = cal_select_reg;

  assign table_write_valid = table_write_valid_reg;
  assign window_write_valid = window_write_valid_reg;
  assign table_write_line = table_line_reg;
  assign table_write_code = table_code_reg;
  assign table_write_value = table_value_reg;
  assign window_write_window = window_reg;
  assign window_write_guard = guard_reg;
  assign table_swap = table_swap_reg;

  assign load_valid = load_valid_reg;
  assign load_value = {load_high_reg, load_low_reg};

  assign dma_enable = dma_enable_reg;
  assign dma_flush = dma_flush_reg;
  assign ring_base = {ring_base_high_reg, ring_base_low_reg, {RING_BASE_LSB{1'b0}}};
  assign ring_size = ring_size_reg;
  assign ring_tail = ring_tail_reg;
  assign irq_threshold = irq_threshold_reg;
  assign irq_timer = irq_timer_reg;
  assign flush_timeout = flush_timeout_reg;

  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, write_address_reg[1:0]};

endmodule
