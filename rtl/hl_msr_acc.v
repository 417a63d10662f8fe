// Measurement accumulator

`include "hl_msr_defs.vh"

module hl_msr_acc (
    input                                  clk,
    input                                  rst_n,
    input                                  clear,
    input                                  valid,
    input  [   `HL_MSR_RESULT_WIDTH-1:0]   value,
    output [    `HL_MSR_COUNT_WIDTH-1:0]   count,
    output [      `HL_MSR_SUM_WIDTH-1:0]   sum,
    output [  `HL_MSR_SQUARES_WIDTH-1:0]   squares,
    output [   `HL_MSR_RESULT_WIDTH-1:0]   minimum,
    output [   `HL_MSR_RESULT_WIDTH-1:0]   maximum
);

  localparam integer VALUE_WIDTH = `HL_MSR_RESULT_WIDTH;
  localparam integer COUNT_WIDTH = `HL_MSR_COUNT_WIDTH;
  localparam integer SQUARES_WIDTH = `HL_MSR_SQUARES_WIDTH;
  localparam integer CHUNK = 24;
  localparam integer HALF = CHUNK / 2;
  localparam integer SIGN_WIDTH = VALUE_WIDTH + 1;
  localparam integer SIGN_PART_WIDTH = 12;
  localparam integer SIGN_LOW_PARTS = 3;
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [VALUE_WIDTH-1:0] VALUE_MAX = {1'b0, {(VALUE_WIDTH - 1) {1'b1}}};
  localparam [VALUE_WIDTH-1:0] VALUE_MIN = {1'b1, {(VALUE_WIDTH - 1) {1'b0}}};
  localparam [HALF-1:0] HALF_ONE = 1;

  reg                      data_rst_n_reg;
  reg                      clear_reg;
  reg                      in_valid_reg;
  reg  [  VALUE_WIDTH-1:0] in_value_reg;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg  [  VALUE_WIDTH-1:0] minimum_reg;
  reg  [  VALUE_WIDTH-1:0] maximum_reg;
  wire                     below_minimum;
  wire                     above_maximum;

  reg  [        CHUNK-1:0] sum_0_reg;
  reg                      sum_carry_0_reg;
  reg  [        CHUNK-1:0] sum_high_1_reg;
  reg                      sum_sign_1_reg;
  reg  [        CHUNK-1:0] sum_1_reg;
  reg                      sum_carry_1_reg;
  reg                      sum_sign_2_reg;
  reg  [        CHUNK-1:0] sum_2_reg;
  wire [          CHUNK:0] sum_0_next;
  wire [          CHUNK:0] sum_1_next;
  wire [        CHUNK-1:0] sum_2_next;
  wire                     sum_2_up_carry;
  wire                     sum_2_down_borrow;
  wire [        CHUNK-1:0] sum_2_up;
  wire [        CHUNK-1:0] sum_2_down;

  wire [SQUARES_WIDTH-1:0] square_sum;
  wire [SQUARES_WIDTH-1:0] square_carry;
  reg  [    8*CHUNK-1:0] skew_1_reg;
  reg  [    6*CHUNK-1:0] skew_2_reg;
  reg  [    4*CHUNK-1:0] skew_3_reg;
  reg  [    2*CHUNK-1:0] skew_4_reg;
  reg  [        CHUNK-1:0] squares_0_reg;
  reg  [        CHUNK-1:0] squares_1_reg;
  reg  [        CHUNK-1:0] squares_2_reg;
  reg  [        CHUNK-1:0] squares_3_reg;
  reg  [        CHUNK-1:0] squares_4_reg;
  reg  [              1:0] squares_carry_0_reg;
  reg  [              1:0] squares_carry_1_reg;
  reg  [              1:0] squares_carry_2_reg;
  reg  [              1:0] squares_carry_3_reg;
  wire [        CHUNK+1:0] squares_0_next;
  wire [        CHUNK+1:0] squares_1_next;
  wire [        CHUNK+1:0] squares_2_next;
  wire [        CHUNK+1:0] squares_3_next;
  wire [        CHUNK-1:0] squares_4_next;

  `include "hl_sign.vh"

  // Sum of two chunks and a carry in, by halves. The upper half is also added
  // as a - ~b, which is a + b + 1, and the carry out of the lower half picks
  // one of the two by AND and OR. Synthesis would fold a multiplexer of the two
  // into one add with a carry in, which is the long chain again.
  function [CHUNK:0] chunk_sum;
    input [CHUNK-1:0] a;
    input [CHUNK-1:0] b;
    input             carry_in;
    reg   [     HALF:0] low;
    reg   [     HALF:0] high;
    reg   [     HALF:0] high_carried;
    begin
      low = {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]} + {{HALF{1'b0}}, carry_in};
      high = {1'b0, a[CHUNK-1:HALF]} + {1'b0, b[CHUNK-1:HALF]};
      high_carried = {1'b1, a[CHUNK-1:HALF]} - {1'b0, ~b[CHUNK-1:HALF]};
      chunk_sum = {({(HALF + 1) {low[HALF]}} & high_carried) | ({(HALF + 1) {!low[HALF]}} & high), low[HALF-1:0]};
    end
  endfunction

  // Sum of three chunks and a two-bit carry, reduced to two vectors first
  function [CHUNK+1:0] squares_sum;
    input [CHUNK-1:0] total;
    input [CHUNK-1:0] sum_part;
    input [CHUNK-1:0] carry_part;
    input [      1:0] carry_in;
    reg   [CHUNK+1:0] save_sum;
    reg   [CHUNK+1:0] save_carry;
    reg   [CHUNK+1:0] final_sum;
    reg   [CHUNK+1:0] final_carry;
    reg   [   HALF+1:0] low;
    reg   [     HALF:0] high;
    reg   [     HALF:0] high_carried;
    begin
      save_sum = {2'b00, total ^ sum_part ^ carry_part};
      save_carry = {1'b0, (total & sum_part) | (total & carry_part) | (sum_part & carry_part), carry_in[0]};
      final_sum = save_sum ^ save_carry ^ {{CHUNK{1'b0}}, carry_in[1], 1'b0};
      final_carry = ((save_sum & save_carry) | (save_sum & {{CHUNK{1'b0}}, carry_in[1], 1'b0}) |
                     (save_carry & {{CHUNK{1'b0}}, carry_in[1], 1'b0})) << 1;
      low = {1'b0, final_sum[HALF:0]} + {1'b0, final_carry[HALF:0]};
      high = final_sum[CHUNK+1:HALF+1] + final_carry[CHUNK+1:HALF+1];
      high_carried = final_sum[CHUNK+1:HALF+1] - ~final_carry[CHUNK+1:HALF+1];
      squares_sum = {({(HALF + 1) {low[HALF+1]}} & high_carried) | ({(HALF + 1) {!low[HALF+1]}} & high), low[HALF:0]};
    end
  endfunction

  // The same for the top chunk, which has no carry out
  function [CHUNK-1:0] squares_top_sum;
    input [CHUNK-1:0] total;
    input [CHUNK-1:0] sum_part;
    input [CHUNK-1:0] carry_part;
    input [      1:0] carry_in;
    reg   [CHUNK-2:0] majority;
    reg   [CHUNK-1:0] save_sum;
    reg   [CHUNK-1:0] save_carry;
    reg   [CHUNK-1:0] final_sum;
    reg   [CHUNK-1:0] final_carry;
    reg   [     HALF:0] low;
    reg   [   HALF-1:0] high;
    reg   [   HALF-1:0] high_carried;
    begin
      save_sum = total ^ sum_part ^ carry_part;
      majority = (total[CHUNK-2:0] & sum_part[CHUNK-2:0]) | (total[CHUNK-2:0] & carry_part[CHUNK-2:0]) |
                 (sum_part[CHUNK-2:0] & carry_part[CHUNK-2:0]);
      save_carry = {majority, carry_in[0]};
      final_sum = save_sum ^ save_carry ^ {{(CHUNK - 2) {1'b0}}, carry_in[1], 1'b0};
      final_carry = ((save_sum & save_carry) | (save_sum & {{(CHUNK - 2) {1'b0}}, carry_in[1], 1'b0}) |
                     (save_carry & {{(CHUNK - 2) {1'b0}}, carry_in[1], 1'b0})) << 1;
      low = {1'b0, final_sum[HALF-1:0]} + {1'b0, final_carry[HALF-1:0]};
      high = final_sum[CHUNK-1:HALF] + final_carry[CHUNK-1:HALF];
      high_carried = final_sum[CHUNK-1:HALF] - ~final_carry[CHUNK-1:HALF];
      squares_top_sum = {({HALF{low[HALF]}} & high_carried) | ({HALF{!low[HALF]}} & high), low[HALF-1:0]};
    end
  endfunction

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Register the clear and the valid
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
      in_valid_reg <= 1'b0;
    end else begin
      clear_reg <= clear;
      in_valid_reg <= valid;
    end
  end

  // Register the value, with an idle clock adding zero
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      in_value_reg <= {VALUE_WIDTH{1'b0}};
    end else begin
      in_value_reg <= valid ? value : {VALUE_WIDTH{1'b0}};
    end
  end

  // Count, minimum and maximum, with split compares
  assign below_minimum = sign_negative({in_value_reg[VALUE_WIDTH-1], in_value_reg},
                                       {minimum_reg[VALUE_WIDTH-1], minimum_reg}, 1'b0);
  assign above_maximum = sign_negative({maximum_reg[VALUE_WIDTH-1], maximum_reg},
                                       {in_value_reg[VALUE_WIDTH-1], in_value_reg}, 1'b0);

  always @(posedge clk) begin
    if (!data_rst_n_reg || clear_reg) begin
      count_reg <= {COUNT_WIDTH{1'b0}};
      minimum_reg <= VALUE_MAX;
      maximum_reg <= VALUE_MIN;
    end else if (in_valid_reg) begin
      count_reg <= count_reg + COUNT_ONE;
      if (below_minimum) begin
        minimum_reg <= in_value_reg;
      end
      if (above_maximum) begin
        maximum_reg <= in_value_reg;
      end
    end
  end

  // Sum in three chunks, each a clock behind the one below with its carry
  assign sum_0_next = chunk_sum(sum_0_reg, in_value_reg[CHUNK-1:0], 1'b0);
  assign sum_1_next = chunk_sum(sum_1_reg, sum_high_1_reg, sum_carry_0_reg);

  // Add the sign extension and the carry to the top chunk as a step up, a step
  // down or none, each by halves with the carry or borrow of the lower half
  // from an AND or a NOR
  assign sum_2_up_carry = &sum_2_reg[HALF-1:0];
  assign sum_2_down_borrow = ~|sum_2_reg[HALF-1:0];
  assign sum_2_up = {sum_2_reg[CHUNK-1:HALF] + {{(HALF - 1) {1'b0}}, sum_2_up_carry}, sum_2_reg[HALF-1:0] + HALF_ONE};
  assign sum_2_down = {sum_2_reg[CHUNK-1:HALF] - {{(HALF - 1) {1'b0}}, sum_2_down_borrow},
                       sum_2_reg[HALF-1:0] - HALF_ONE};
  assign sum_2_next = (sum_sign_2_reg == sum_carry_1_reg) ? sum_2_reg : (sum_carry_1_reg ? sum_2_up : sum_2_down);

  always @(posedge clk) begin
    if (!data_rst_n_reg || clear_reg) begin
      sum_0_reg <= {CHUNK{1'b0}};
      sum_carry_0_reg <= 1'b0;
      sum_high_1_reg <= {CHUNK{1'b0}};
      sum_sign_1_reg <= 1'b0;
      sum_1_reg <= {CHUNK{1'b0}};
      sum_carry_1_reg <= 1'b0;
      sum_sign_2_reg <= 1'b0;
      sum_2_reg <= {CHUNK{1'b0}};
    end else begin
      sum_0_reg <= sum_0_next[CHUNK-1:0];
      sum_carry_0_reg <= sum_0_next[CHUNK];
      sum_high_1_reg <= in_value_reg[2*CHUNK-1:CHUNK];
      sum_sign_1_reg <= in_value_reg[VALUE_WIDTH-1];
      sum_1_reg <= sum_1_next[CHUNK-1:0];
      sum_carry_1_reg <= sum_1_next[CHUNK];
      sum_sign_2_reg <= sum_sign_1_reg;
      sum_2_reg <= sum_2_next;
    end
  end

  // Square of each result as two carry-save vectors
  hl_msr_square u_square (
      .clk         (clk),
      .rst_n       (rst_n),
      .value       (in_value_reg),
      .square_sum  (square_sum),
      .square_carry(square_carry)
  );

  // Delay the upper chunks of both vectors, one clock per chunk
  always @(posedge clk) begin
    if (!data_rst_n_reg || clear_reg) begin
      skew_1_reg <= {8 * CHUNK{1'b0}};
      skew_2_reg <= {6 * CHUNK{1'b0}};
      skew_3_reg <= {4 * CHUNK{1'b0}};
      skew_4_reg <= {2 * CHUNK{1'b0}};
    end else begin
      skew_1_reg <= {square_carry[5*CHUNK-1:CHUNK], square_sum[5*CHUNK-1:CHUNK]};
      skew_2_reg <= {skew_1_reg[8*CHUNK-1:5*CHUNK], skew_1_reg[4*CHUNK-1:CHUNK]};
      skew_3_reg <= {skew_2_reg[6*CHUNK-1:4*CHUNK], skew_2_reg[3*CHUNK-1:CHUNK]};
      skew_4_reg <= {skew_3_reg[4*CHUNK-1:3*CHUNK], skew_3_reg[2*CHUNK-1:CHUNK]};
    end
  end

  // Sum of squares in five chunks with two-bit carries
  assign squares_0_next = squares_sum(squares_0_reg, square_sum[CHUNK-1:0], square_carry[CHUNK-1:0], 2'b00);
  assign squares_1_next = squares_sum(squares_1_reg, skew_1_reg[CHUNK-1:0], skew_1_reg[5*CHUNK-1:4*CHUNK],
                                      squares_carry_0_reg);
  assign squares_2_next = squares_sum(squares_2_reg, skew_2_reg[CHUNK-1:0], skew_2_reg[4*CHUNK-1:3*CHUNK],
                                      squares_carry_1_reg);
  assign squares_3_next = squares_sum(squares_3_reg, skew_3_reg[CHUNK-1:0], skew_3_reg[3*CHUNK-1:2*CHUNK],
                                      squares_carry_2_reg);
  assign squares_4_next = squares_top_sum(squares_4_reg, skew_4_reg[CHUNK-1:0], skew_4_reg[2*CHUNK-1:CHUNK],
                                          squares_carry_3_reg);

  always @(posedge clk) begin
    if (!data_rst_n_reg || clear_reg) begin
      squares_0_reg <= {CHUNK{1'b0}};
      squares_1_reg <= {CHUNK{1'b0}};
      squares_2_reg <= {CHUNK{1'b0}};
      squares_3_reg <= {CHUNK{1'b0}};
      squares_4_reg <= {CHUNK{1'b0}};
      squares_carry_0_reg <= 2'b00;
      squares_carry_1_reg <= 2'b00;
      squares_carry_2_reg <= 2'b00;
      squares_carry_3_reg <= 2'b00;
    end else begin
      squares_0_reg <= squares_0_next[CHUNK-1:0];
      squares_1_reg <= squares_1_next[CHUNK-1:0];
      squares_2_reg <= squares_2_next[CHUNK-1:0];
      squares_3_reg <= squares_3_next[CHUNK-1:0];
      squares_4_reg <= squares_4_next;
      squares_carry_0_reg <= squares_0_next[CHUNK+1:CHUNK];
      squares_carry_1_reg <= squares_1_next[CHUNK+1:CHUNK];
      squares_carry_2_reg <= squares_2_next[CHUNK+1:CHUNK];
      squares_carry_3_reg <= squares_3_next[CHUNK+1:CHUNK];
    end
  end

  assign count = count_reg;
  assign sum = {sum_2_reg, sum_1_reg, sum_0_reg};
  assign squares = {squares_4_reg, squares_3_reg, squares_2_reg, squares_1_reg, squares_0_reg};
  assign minimum = minimum_reg;
  assign maximum = maximum_reg;

endmodule
