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
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [VALUE_WIDTH-1:0] VALUE_MAX = {1'b0, {(VALUE_WIDTH - 1) {1'b1}}};
  localparam [VALUE_WIDTH-1:0] VALUE_MIN = {1'b1, {(VALUE_WIDTH - 1) {1'b0}}};

  reg                      clear_reg;
  reg                      in_valid_reg;
  reg  [  VALUE_WIDTH-1:0] in_value_reg;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg  [  VALUE_WIDTH-1:0] minimum_reg;
  reg  [  VALUE_WIDTH-1:0] maximum_reg;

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

  // Register the input, with an idle clock adding zero
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
      in_valid_reg <= 1'b0;
      in_value_reg <= {VALUE_WIDTH{1'b0}};
    end else begin
      clear_reg <= clear;
      in_valid_reg <= valid;
      in_value_reg <= valid ? value : {VALUE_WIDTH{1'b0}};
    end
  end

  // Count, minimum and maximum
  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      count_reg <= {COUNT_WIDTH{1'b0}};
      minimum_reg <= VALUE_MAX;
      maximum_reg <= VALUE_MIN;
    end else if (in_valid_reg) begin
      count_reg <= count_reg + COUNT_ONE;
      if ($signed(in_value_reg) < $signed(minimum_reg)) begin
        minimum_reg <= in_value_reg;
      end
      if ($signed(in_value_reg) > $signed(maximum_reg)) begin
        maximum_reg <= in_value_reg;
      end
    end
  end

  // Sum in three chunks, each a clock behind the one below with its carry
  assign sum_0_next = {1'b0, sum_0_reg} + {1'b0, in_value_reg[CHUNK-1:0]};
  assign sum_1_next = {1'b0, sum_1_reg} + {1'b0, sum_high_1_reg} + {{CHUNK{1'b0}}, sum_carry_0_reg};
  assign sum_2_next = sum_2_reg + {CHUNK{sum_sign_2_reg}} + {{(CHUNK - 1) {1'b0}}, sum_carry_1_reg};

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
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
    if (!rst_n || clear_reg) begin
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
  assign squares_0_next = {2'b00, squares_0_reg} + {2'b00, square_sum[CHUNK-1:0]} +
                          {2'b00, square_carry[CHUNK-1:0]};
  assign squares_1_next = {2'b00, squares_1_reg} + {2'b00, skew_1_reg[CHUNK-1:0]} +
                          {2'b00, skew_1_reg[5*CHUNK-1:4*CHUNK]} +
                          {{CHUNK{1'b0}}, squares_carry_0_reg};
  assign squares_2_next = {2'b00, squares_2_reg} + {2'b00, skew_2_reg[CHUNK-1:0]} +
                          {2'b00, skew_2_reg[4*CHUNK-1:3*CHUNK]} +
                          {{CHUNK{1'b0}}, squares_carry_1_reg};
  assign squares_3_next = {2'b00, squares_3_reg} + {2'b00, skew_3_reg[CHUNK-1:0]} +
                          {2'b00, skew_3_reg[3*CHUNK-1:2*CHUNK]} +
                          {{CHUNK{1'b0}}, squares_carry_2_reg};
  assign squares_4_next = squares_4_reg + skew_4_reg[CHUNK-1:0] + skew_4_reg[2*CHUNK-1:CHUNK] +
                          {{(CHUNK - 2) {1'b0}}, squares_carry_3_reg};

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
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
