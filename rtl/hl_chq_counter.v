// Channel event counter

`include "hl_defs.vh"

module hl_chq_counter #(
    parameter integer SATURATE = 0
) (
    input                          clk,
    input                          rst_n,
    input                          clear,
    input  [                  1:0] increment,
    output [`HL_COUNTER_WIDTH-1:0] value
);

  localparam integer WIDTH = `HL_COUNTER_WIDTH;
  localparam integer LOW_WIDTH = WIDTH / 2;
  localparam integer HIGH_WIDTH = WIDTH - LOW_WIDTH;

  reg  [ LOW_WIDTH-1:0] low_reg;
  reg                   carry_reg;
  reg  [HIGH_WIDTH-1:0] high_reg;
  wire [   LOW_WIDTH:0] low_sum;
  wire [HIGH_WIDTH-1:0] high_sum;
  wire                  overflow;

  // Carry into the upper half a clock late and add the carry back on the
  // output, so no carry chain is longer than half the count. A saturating
  // count stops the lower half at the top instead of carrying.
  assign low_sum  = {1'b0, low_reg} + {{(LOW_WIDTH - 1) {1'b0}}, increment};
  assign high_sum = high_reg + {{(HIGH_WIDTH - 1) {1'b0}}, carry_reg};
  assign overflow = (SATURATE != 0) && low_sum[LOW_WIDTH] && (&high_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      low_reg   <= {LOW_WIDTH{1'b0}};
      carry_reg <= 1'b0;
      high_reg  <= {HIGH_WIDTH{1'b0}};
    end else begin
      low_reg   <= overflow ? {LOW_WIDTH{1'b1}} : low_sum[LOW_WIDTH-1:0];
      carry_reg <= low_sum[LOW_WIDTH] && !overflow;
      high_reg  <= high_sum;
    end
  end

  assign value = {high_sum, low_reg};

endmodule
