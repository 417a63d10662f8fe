// Wide event counter

`include "hl_hst_defs.vh"

module hl_hst_counter #(
    parameter integer STEP_WIDTH = 1
) (
    input                              clk,
    input                              rst_n,
    input                              clear,
    input  [STEP_WIDTH-1:0]            increment,
    output [`HL_HST_COUNTER_WIDTH-1:0] value
);

  localparam integer WIDTH = `HL_HST_COUNTER_WIDTH;
  localparam integer LOW_WIDTH = WIDTH / 2;
  localparam integer HIGH_WIDTH = WIDTH - LOW_WIDTH;

  reg  [ LOW_WIDTH-1:0] low_reg;
  reg                   carry_reg;
  reg  [HIGH_WIDTH-1:0] high_reg;
  wire [   LOW_WIDTH:0] low_sum;
  wire [HIGH_WIDTH-1:0] high_value;
  reg                   data_rst_n_reg;

  // Register the reset of the count
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Add the carry of the low half one clock later. The value adds a pending
  // carry back, so a read never sees the halves apart.
  assign low_sum = {1'b0, low_reg} + {{(LOW_WIDTH + 1 - STEP_WIDTH) {1'b0}}, increment};
  assign high_value = high_reg + {{(HIGH_WIDTH - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (!data_rst_n_reg || clear) begin
      low_reg   <= {LOW_WIDTH{1'b0}};
      carry_reg <= 1'b0;
      high_reg  <= {HIGH_WIDTH{1'b0}};
    end else begin
      low_reg   <= low_sum[LOW_WIDTH-1:0];
      carry_reg <= low_sum[LOW_WIDTH];
      high_reg  <= high_value;
    end
  end

  assign value = {high_value, low_reg};

endmodule
