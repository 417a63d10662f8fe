// Soft reset sequencing

`include "hl_defs.vh"

module hl_reg_reset #(
    parameter integer CHANNELS = 16
) (
    input                          clk,
    input                          rst_n,
    input                          reset_request,
    input  [`HL_RESET_ANALYSIS:0]  write_bits,
    input                          dma_soft_reset_done,
    input  [           CHANNELS-1:0] table_ready,
    input  [         `HL_UNITS-1:0] unit_reset_busy,
    output                         flush,
    output                         dma_soft_reset,
    output                         table_reset,
    output                         cal_soft_reset,
    output                         analysis_soft_reset,
    output                         dma_reset_busy,
    output                         table_reset_busy,
    output                         finished
);

  localparam [1:0] RESET_SETTLE = 2'd2;

  reg       flush_reg;
  reg       dma_soft_reset_reg;
  reg       table_reset_reg;
  reg       dma_reset_wait_reg;
  reg       table_reset_wait_reg;
  reg       unit_reset_wait_reg;
  reg       cal_soft_reset_reg;
  reg       analysis_soft_reset_reg;
  reg [1:0] reset_settle_reg;

  // Pulse each reset and wait for the units it reaches
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg <= 1'b0;
      dma_soft_reset_reg <= 1'b0;
      table_reset_reg <= 1'b0;
      dma_reset_wait_reg <= 1'b0;
      table_reset_wait_reg <= 1'b0;
      unit_reset_wait_reg <= 1'b0;
      cal_soft_reset_reg <= 1'b0;
      analysis_soft_reset_reg <= 1'b0;
      reset_settle_reg <= 2'd0;
    end else begin
      flush_reg <= reset_request & write_bits[`HL_RESET_CHANNELS];
      dma_soft_reset_reg <= reset_request & write_bits[`HL_RESET_DMA];
      table_reset_reg <= reset_request & write_bits[`HL_RESET_TABLES];
      cal_soft_reset_reg <= reset_request & write_bits[`HL_RESET_CALIBRATION];
      analysis_soft_reset_reg <= reset_request & write_bits[`HL_RESET_ANALYSIS];

      if (reset_request && write_bits[`HL_RESET_DMA]) begin
        dma_reset_wait_reg <= 1'b1;
      end else if (dma_soft_reset_done) begin
        dma_reset_wait_reg <= 1'b0;
      end

      // Ignore table_ready and the unit busy flags for a few clocks, until the
      // channels and units have seen the pulse
      if (reset_request) begin
        reset_settle_reg <= RESET_SETTLE;
      end else if (reset_settle_reg != 2'd0) begin
        reset_settle_reg <= reset_settle_reg - 2'd1;
      end

      if (reset_request && write_bits[`HL_RESET_TABLES]) begin
        table_reset_wait_reg <= 1'b1;
      end else if (reset_settle_reg == 2'd0 && (&table_ready)) begin
        table_reset_wait_reg <= 1'b0;
      end

      // A table reset stops a busy calibration unit as well, so wait for it too
      if (reset_request && (write_bits[`HL_RESET_CALIBRATION] || write_bits[`HL_RESET_TABLES]
                            || write_bits[`HL_RESET_ANALYSIS])) begin
        unit_reset_wait_reg <= 1'b1;
      end else if (reset_settle_reg == 2'd0 && !(|unit_reset_busy)) begin
        unit_reset_wait_reg <= 1'b0;
      end
    end
  end

  assign flush = flush_reg;
  assign dma_soft_reset = dma_soft_reset_reg;
  assign table_reset = table_reset_reg;
  assign cal_soft_reset = cal_soft_reset_reg;
  assign analysis_soft_reset = analysis_soft_reset_reg;
  assign dma_reset_busy = dma_reset_wait_reg;
  assign table_reset_busy = table_reset_wait_reg;
  assign finished = ~flush_reg & ~dma_reset_wait_reg & ~table_reset_wait_reg & ~unit_reset_wait_reg;

endmodule
