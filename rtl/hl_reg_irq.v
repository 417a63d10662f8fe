// Interrupt status and error flags

`include "hl_defs.vh"

module hl_reg_irq #(
    parameter integer CHANNELS = 16
) (
    input clk,
    input rst_n,

    // Captured write
    input                            write_execute,
    input  [`HL_AXIL_DATA_WIDTH-1:0] write_mask,
    input  [`HL_AXIL_DATA_WIDTH-1:0] write_bits,
    input                            write_irq_status,
    input                            write_irq_enable,
    input                            write_error,

    // Causes
    input                dma_threshold_event,
    input                dma_timer_event,
    input                dma_error_event,
    input [CHANNELS-1:0] loss_event,
    input [CHANNELS-1:0] offset_error,
    input                load_refused,
    input [CHANNELS-1:0] miss_event,
    input                rollover_event,
    input                reset_done,
    input                cal_done_event,
    input                cal_timeout_event,
    input                measure_event,
    input                histogram_event,
    input                wander_event,
    input                cal_error_event,

    output [`HL_IRQ_CAUSES-1:0] irq_status,
    output [`HL_IRQ_CAUSES-1:0] irq_enable,
    output [               1:0] error,
    output                      irq
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CAUSES = `HL_IRQ_CAUSES;
  localparam integer ERROR_BITS = 2;

  reg  [    CAUSES-1:0] irq_status_reg;
  reg  [    CAUSES-1:0] irq_enable_reg;
  reg                   irq_reg;
  reg  [ERROR_BITS-1:0] error_reg;
  wire [    CAUSES-1:0] irq_set;
  wire [    CAUSES-1:0] irq_clear;

  assign irq_set[`HL_IRQ_THRESHOLD] = dma_threshold_event;
  assign irq_set[`HL_IRQ_TIMER] = dma_timer_event;
  assign irq_set[`HL_IRQ_DMA_ERROR] = dma_error_event;
  assign irq_set[`HL_IRQ_LOSS] = |loss_event;
  assign irq_set[`HL_IRQ_APPLY_ERROR] = |offset_error;
  assign irq_set[`HL_IRQ_LOAD_ERROR] = load_refused;
  assign irq_set[`HL_IRQ_WINDOW_MISS] = |miss_event;
  assign irq_set[`HL_IRQ_ROLLOVER] = rollover_event;
  assign irq_set[`HL_IRQ_RESET_DONE] = reset_done;
  assign irq_set[`HL_IRQ_CAL_DONE] = cal_done_event;
  assign irq_set[`HL_IRQ_CAL_TIMEOUT] = cal_timeout_event;
  assign irq_set[`HL_IRQ_MEASURE] = measure_event;
  assign irq_set[`HL_IRQ_HISTOGRAM] = histogram_event;
  assign irq_set[`HL_IRQ_WANDER] = wander_event;
  assign irq_set[`HL_IRQ_CAL_ERROR] = cal_error_event;

  assign irq_clear = (write_execute && write_irq_status) ? write_bits[CAUSES-1:0] : {CAUSES{1'b0}};

  // Take the enables as written
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= {CAUSES{1'b0}};
    end else if (write_execute && write_irq_enable) begin
      irq_enable_reg <= (irq_enable_reg & ~write_mask[CAUSES-1:0]) | write_bits[CAUSES-1:0];
    end
  end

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

  assign irq_status = irq_status_reg;
  assign irq_enable = irq_enable_reg;
  assign error = error_reg;
  assign irq = irq_reg;

  wire unused_write_bits = ^{write_mask[DATA_WIDTH-1:CAUSES], write_bits[DATA_WIDTH-1:CAUSES]};

endmodule
