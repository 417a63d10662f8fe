// Register write path

`include "hl_defs.vh"

module hl_reg_write #(
    parameter integer CHANNELS = 16
) (
    input clk,
    input rst_n,

    // AXI4-Lite write channels
    input                              s_axil_awvalid,
    output                             s_axil_awready,
    input  [  `HL_AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input                              s_axil_wvalid,
    output                             s_axil_wready,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0] s_axil_wstrb,
    output                             s_axil_bvalid,
    input                              s_axil_bready,
    output [                      1:0] s_axil_bresp,

    // Captured write
    output                             write_execute,
    output [  `HL_AXIL_ADDR_WIDTH-1:0] write_word,
    output [  `HL_AXIL_DATA_WIDTH-1:0] write_data,
    output [`HL_AXIL_DATA_WIDTH/8-1:0] write_strobe,
    output [  `HL_AXIL_DATA_WIDTH-1:0] write_mask,
    output [  `HL_AXIL_DATA_WIDTH-1:0] write_bits,

    // Register selected by the write
    output reg                   write_scratch,
    output reg                   write_irq_status,
    output reg                   write_irq_enable,
    output reg                   write_load_low,
    output reg                   write_load_high,
    output reg                   write_cal_select,
    output reg                   write_error,
    output reg                   write_dma_ctrl,
    output reg                   write_ring_base_low,
    output reg                   write_ring_base_high,
    output reg                   write_ring_size,
    output reg                   write_ring_tail,
    output reg                   write_irq_threshold,
    output reg                   write_irq_timer,
    output reg                   write_flush_timeout,
    output reg                   write_stream_ctrl,
    output reg                   write_table_select,
    output reg                   write_table_data,
    output reg                   write_window_data,
    output reg                   write_table_swap,
    output [       CHANNELS-1:0] channel_write_enable,

    // Commands and their completion
    output                       apply_request,
    output                       reset_request,
    output                       load_accepted,
    output                       load_refused,
    output                       table_request,
    output                       table_writing,
    output                       reset_done,
    input                        load_allowed,
    input                        analysis_idle,
    input                        table_target_valid,
    input                        table_taken,
    input  [       CHANNELS-1:0] token_out,
    input                        reset_finished,

    // Unit register port
    input                        unit_hit,
    input                        unit_built,
    output                       unit_request,
    input                        unit_done,
    input                        unit_error
);

  localparam integer ADDR_WIDTH = `HL_AXIL_ADDR_WIDTH;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer STROBE_WIDTH = DATA_WIDTH / 8;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer CHANNEL_SHIFT = $clog2(`HL_REG_CHANNEL_STRIDE);
  localparam integer RESET_BITS = `HL_RESET_ANALYSIS + 1;
  localparam [ADDR_WIDTH-1:0] CHANNEL_BASE = `HL_REG_CHANNEL_BASE;
  localparam [ADDR_WIDTH-CHANNEL_SHIFT-1:0] CHANNEL_LIMIT = CHANNELS[ADDR_WIDTH-CHANNEL_SHIFT-1:0];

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
  reg  [LOAD_SETTLE_WIDTH-1:0] load_settle_reg;
  reg  [         CHANNELS-1:0] token_seen_reg;

  // Write decode
  reg                          write_mapped;
  reg                          write_apply;
  reg                          write_soft_reset;
  reg                          write_load;

  wire                         aw_handshake;
  wire                         w_handshake;
  wire                         b_handshake;
  wire                         aw_full_next;
  wire                         w_full_next;
  wire [ADDR_WIDTH-1:CHANNEL_SHIFT] write_relative;
  wire                         write_channel_hit;
  wire [    CHANNEL_WIDTH-1:0] write_channel;
  wire                         load_request;
  wire                         table_refused;
  wire [         CHANNELS-1:0] token_seen_next;
  wire                         unit_access;

  // Handshakes
  assign aw_handshake = s_axil_awvalid & aw_ready_reg;
  assign w_handshake = s_axil_wvalid & w_ready_reg;
  assign b_handshake = bvalid_reg & s_axil_bready;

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
    write_apply = 1'b0;
    write_soft_reset = 1'b0;
    write_load = 1'b0;
    write_scratch = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_load_low = 1'b0;
    write_load_high = 1'b0;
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
    write_stream_ctrl = 1'b0;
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
      `HL_REG_STREAM_CTRL: write_stream_ctrl = 1'b1;
      `HL_REG_TABLE_SELECT: write_table_select = 1'b1;
      `HL_REG_TABLE_DATA: write_table_data = 1'b1;
      `HL_REG_WINDOW_DATA: write_window_data = 1'b1;
      `HL_REG_TABLE_SWAP: write_table_swap = 1'b1;
      default: write_mapped = write_channel_hit | (unit_hit & unit_built);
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
  assign load_accepted = load_request & load_allowed & analysis_idle;
  assign load_refused = load_request & ~(load_allowed & analysis_idle);
  assign table_request = write_execute & (write_table_data | write_window_data) &
                         (|write_strobe_reg[1:0]) & table_target_valid;
  assign table_refused = write_execute & (write_table_data | write_window_data) &
                         (|write_strobe_reg[1:0]) & ~table_target_valid;
  assign token_seen_next = token_seen_reg | token_out;
  assign unit_access = unit_hit & unit_built;
  assign unit_request = (write_state_reg == WRITE_UNIT);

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
        if (unit_done) begin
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
      end else if (unit_done) begin
        bresp_reg <= unit_error ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
      end
      if (b_handshake) begin
        bvalid_reg <= 1'b0;
      end else if (write_state_next == WRITE_RESPOND && write_state_reg != WRITE_RESPOND) begin
        bvalid_reg <= 1'b1;
      end
    end
  end

  // Count down the load response
  always @(posedge clk) begin
    if (!rst_n) begin
      load_settle_reg <= {LOAD_SETTLE_WIDTH{1'b0}};
    end else if (load_accepted) begin
      load_settle_reg <= LOAD_SETTLE[LOAD_SETTLE_WIDTH-1:0];
    end else if (load_settle_reg != {LOAD_SETTLE_WIDTH{1'b0}}) begin
      load_settle_reg <= load_settle_reg - 1'b1;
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

  // Select a channel's registers
  assign channel_write_enable = (write_execute && write_channel_hit && write_mapped) ?
                                ({{(CHANNELS - 1) {1'b0}}, 1'b1} << write_channel) : {CHANNELS{1'b0}};

  // Outputs
  assign s_axil_awready = aw_ready_reg;
  assign s_axil_wready = w_ready_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;

  assign write_data = write_data_reg;
  assign write_strobe = write_strobe_reg;

  assign table_writing = (write_state_reg == WRITE_TABLE);
  assign reset_done = (write_state_reg == WRITE_RESET) & reset_finished;

  wire unused_address = ^write_address_reg[1:0];

endmodule
