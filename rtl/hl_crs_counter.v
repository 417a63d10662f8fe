// Split coarse counter

`include "hl_defs.vh"

module hl_crs_counter #(
    parameter integer WIDTH = `HL_COARSE_WIDTH,
    parameter integer LOW_WIDTH = `HL_COARSE_WIDTH / 2,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst_n,
    input              advance,
    input              load,
    input  [WIDTH-1:0] load_value,
    output [WIDTH-1:0] value,
    output             last
);

  localparam integer HIGH_WIDTH = WIDTH - LOW_WIDTH;
  localparam [LOW_WIDTH-1:0] LOW_ONE = {{(LOW_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [HIGH_WIDTH-1:0] HIGH_ONE = {{(HIGH_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [LOW_WIDTH-1:0] LOW_ONES = {LOW_WIDTH{1'b1}};
  localparam [HIGH_WIDTH-1:0] HIGH_ONES = {HIGH_WIDTH{1'b1}};
  localparam [LOW_WIDTH-1:0] LOW_RESET = RESET_VALUE[LOW_WIDTH-1:0];
  localparam [HIGH_WIDTH-1:0] HIGH_RESET = RESET_VALUE[WIDTH-1:LOW_WIDTH];

  reg [ LOW_WIDTH-1:0] low_reg;
  reg [ LOW_WIDTH-1:0] low_next;
  reg [HIGH_WIDTH-1:0] high_reg;
  reg [HIGH_WIDTH-1:0] high_next;
  reg                  low_last_reg;
  reg                  low_last_next;
  reg                  high_last_reg;
  reg                  high_last_next;

  // Count in two halves. The all-ones flags of each half are kept one clock
  // ahead, so the upper half steps on a registered carry in the same clock
  // as the lower half wraps and the value is exact every cycle.
  always @(*) begin
    low_next = low_reg;
    high_next = high_reg;
    low_last_next = low_last_reg;
    high_last_next = high_last_reg;
    if (load) begin
      low_next = load_value[LOW_WIDTH-1:0];
      high_next = load_value[WIDTH-1:LOW_WIDTH];
      low_last_next = (load_value[LOW_WIDTH-1:0] == LOW_ONES);
      high_last_next = (load_value[WIDTH-1:LOW_WIDTH] == HIGH_ONES);
    end else if (advance) begin
      low_next = low_reg + LOW_ONE;
      low_last_next = (low_reg == LOW_ONES - LOW_ONE);
      if (low_last_reg) begin
        high_next = high_reg + HIGH_ONE;
        high_last_next = (high_reg == HIGH_ONES - HIGH_ONE);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      low_reg <= LOW_RESET;
      high_reg <= HIGH_RESET;
      low_last_reg <= (LOW_RESET == LOW_ONES);
      high_last_reg <= (HIGH_RESET == HIGH_ONES);
    end else begin
      low_reg <= low_next;
      high_reg <= high_next;
      low_last_reg <= low_last_next;
      high_last_reg <= high_last_next;
    end
  end

  assign value = {high_reg, low_reg};
  assign last  = low_last_reg && high_last_reg;

endmodule
