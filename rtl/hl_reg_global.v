// Global settings and command pulses

`include "hl_defs.vh"

module hl_reg_global #(
    parameter integer CHANNELS = 16
) (
    input clk,
    input rst_n,

    // Captured write
    input                              write_execute,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] write_data,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0] write_strobe,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] write_mask,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] write_bits,
    input                              write_scratch,
    input                              write_load_low,
    input                              write_load_high,
    input                              write_cal_select,
    input                              write_dma_ctrl,
    input                              write_ring_base_low,
    input                              write_ring_base_high,
    input                              write_ring_size,
    input                              write_ring_tail,
    input                              write_irq_threshold,
    input                              write_irq_timer,
    input                              write_flush_timeout,
    input                              write_stream_ctrl,
    input                              write_table_swap,
    input                              apply_request,
    input                              reset_request,
    input                              load_accepted,

    // Settings
    output [      `HL_AXIL_DATA_WIDTH-1:0] scratch,
    output [      `HL_AXIL_DATA_WIDTH-1:0] load_low,
    output [`HL_COARSE_WIDTH-`HL_AXIL_DATA_WIDTH-1:0] load_high,
    output [                 CHANNELS-1:0] cal_select,
    output                                 dma_enable,
    output [`HL_AXIL_DATA_WIDTH-1:`HL_RING_LOG2_MIN] ring_base_low,
    output [      `HL_AXIL_DATA_WIDTH-1:0] ring_base_high,
    output [                          4:0] ring_size,
    output [        `HL_POINTER_WIDTH-1:0] ring_tail,
    output [      `HL_AXIL_DATA_WIDTH-1:0] irq_threshold,
    output [      `HL_AXIL_DATA_WIDTH-1:0] irq_timer,
    output [      `HL_AXIL_DATA_WIDTH-1:0] flush_timeout,
    output                                 stream_compress_written,
    output                                 stream_compress,

    // Command pulses
    output                dma_flush,
    output [CHANNELS-1:0] table_swap,
    output                load_valid,
    output                apply_token
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer COARSE_HIGH_WIDTH = `HL_COARSE_WIDTH - DATA_WIDTH;
  localparam integer RING_BASE_LSB = `HL_RING_LOG2_MIN;
  localparam integer RING_SIZE_WIDTH = 5;
  localparam integer DMA_CTRL_ENABLE = 0;
  localparam integer DMA_CTRL_FLUSH = 1;
  localparam [RING_SIZE_WIDTH-1:0] RING_SIZE_RESET = `HL_RING_LOG2_MIN;

  reg  [       DATA_WIDTH-1:0] scratch_reg;
  reg  [       DATA_WIDTH-1:0] load_low_reg;
  reg  [COARSE_HIGH_WIDTH-1:0] load_high_reg;
  reg  [         CHANNELS-1:0] cal_select_reg;
  reg                          dma_enable_reg;
  reg  [DATA_WIDTH-1:RING_BASE_LSB] ring_base_low_reg;
  reg  [       DATA_WIDTH-1:0] ring_base_high_reg;
  reg  [  RING_SIZE_WIDTH-1:0] ring_size_reg;
  reg  [`HL_POINTER_WIDTH-1:0] ring_tail_reg;
  reg  [       DATA_WIDTH-1:0] irq_threshold_reg;
  reg  [       DATA_WIDTH-1:0] irq_timer_reg;
  reg  [       DATA_WIDTH-1:0] flush_timeout_reg;
  reg                          compress_written_reg;
  reg                          compress_reg;
  reg                          dma_flush_reg;
  reg  [         CHANNELS-1:0] table_swap_reg;
  reg                          load_valid_reg;
  reg                          apply_token_reg;

  // Merge the written bytes into each setting
  always @(posedge clk) begin
    if (!rst_n) begin
      scratch_reg <= {DATA_WIDTH{1'b0}};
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
      compress_written_reg <= 1'b0;
    end else if (write_execute) begin
      if (write_scratch) begin
        scratch_reg <= (scratch_reg & ~write_mask) | write_bits;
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
      if (write_dma_ctrl && write_strobe[0]) begin
        dma_enable_reg <= write_data[DMA_CTRL_ENABLE];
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
      if (write_stream_ctrl) begin
        compress_written_reg <= (compress_written_reg & ~write_mask[`HL_STREAM_CTRL_COMPRESS]) |
                                write_bits[`HL_STREAM_CTRL_COMPRESS];
      end
    end
  end

  // Put the stream mode in force in the clock after the apply write
  always @(posedge clk) begin
    if (!rst_n) begin
      compress_reg <= 1'b0;
    end else if (apply_request) begin
      compress_reg <= compress_written_reg;
    end
  end

  // Pulse commands
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_flush_reg <= 1'b0;
      table_swap_reg <= {CHANNELS{1'b0}};
      load_valid_reg <= 1'b0;
      apply_token_reg <= 1'b0;
    end else begin
      dma_flush_reg <= write_execute & write_dma_ctrl & write_bits[DMA_CTRL_FLUSH];
      table_swap_reg <= (write_execute & write_table_swap) ? write_bits[CHANNELS-1:0] : {CHANNELS{1'b0}};
      load_valid_reg <= load_accepted;
      apply_token_reg <= apply_request;
    end
  end

  assign scratch = scratch_reg;
  assign load_low = load_low_reg;
  assign load_high = load_high_reg;
  assign cal_select = cal_select_reg;
  assign dma_enable = dma_enable_reg;
  assign ring_base_low = ring_base_low_reg;
  assign ring_base_high = ring_base_high_reg;
  assign ring_size = ring_size_reg;
  assign ring_tail = ring_tail_reg;
  assign irq_threshold = irq_threshold_reg;
  assign irq_timer = irq_timer_reg;
  assign flush_timeout = flush_timeout_reg;
  assign stream_compress_written = compress_written_reg;
  assign stream_compress = compress_reg;
  assign dma_flush = dma_flush_reg;
  assign table_swap = table_swap_reg;
  assign load_valid = load_valid_reg;
  assign apply_token = apply_token_reg;

  wire unused_strobe = ^write_strobe[DATA_WIDTH/8-1:1];

endmodule
