// Wander square and accumulate

`include "hl_wnd_defs.vh"

module hl_wnd_tdev (
    input                                                    clk,
    input                                                    rst_n,
    input                                                    clear,
    input                                                    start,
    input  [                                            3:0] target,
    input  [                       `HL_WND_PREFIX_WIDTH-1:0] operand,
    output                                                   done,
    output [`HL_WND_N_COUNT*`HL_WND_TDEV_WIDTH-1:0]          tdev_sums,
    output [                  `HL_WND_TIE_SQUARES_WIDTH-1:0] tie_squares
);

  localparam integer DIGIT = `HL_WND_DIGIT_WIDTH;
  localparam integer OPERAND_WIDTH = `HL_WND_PREFIX_WIDTH;
  localparam integer PRODUCT_WIDTH = 2 * OPERAND_WIDTH;
  localparam integer TDEV_WIDTH = `HL_WND_TDEV_WIDTH;
  localparam integer TDEV_DIGITS = TDEV_WIDTH / DIGIT;
  localparam integer SQUARES_DIGITS = `HL_WND_TIE_SQUARES_WIDTH / DIGIT;
  localparam integer N_COUNT = `HL_WND_N_COUNT;
  localparam integer COLUMN_WIDTH = 40;
  localparam integer TDEV_SLOTS = N_COUNT * TDEV_DIGITS;
  localparam [3:0] SQUARES_TARGET = 4'd10;
  localparam [6:0] TDEV_END = TDEV_SLOTS[6:0];
  localparam [3:0] LAST_STEP = 4'd15;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_MULTIPLY = 3'd1;
  localparam [2:0] STATE_DRAIN = 3'd2;
  localparam [2:0] STATE_ACCUMULATE = 3'd3;
  localparam [2:0] STATE_DONE = 3'd4;

  reg  [             2:0] state_reg;
  reg  [             3:0] target_reg;
  reg  [OPERAND_WIDTH-1:0] operand_reg;
  reg  [             3:0] step_reg;
  reg  [             2:0] drain_reg;
  reg  [             3:0] digit_reg;
  reg                     done_reg;

  // Product scanning pipeline
  reg  [        DIGIT-1:0] factor_a_reg;
  reg  [        DIGIT-1:0] factor_b_reg;
  reg                      issue_valid_reg;
  reg                      issue_last_reg;
  reg  [        DIGIT-1:0] low_by_low_reg;
  reg  [        DIGIT-1:0] high_by_low_reg;
  reg  [        DIGIT-1:0] low_by_high_reg;
  reg  [        DIGIT-1:0] high_by_high_reg;
  reg                      half_valid_reg;
  reg                      half_last_reg;
  reg  [      2*DIGIT-1:0] partial_reg;
  reg                      partial_valid_reg;
  reg                      partial_last_reg;
  reg  [        DIGIT-1:0] column_low_reg;
  reg  [COLUMN_WIDTH-DIGIT-1:0] column_high_reg;
  reg                      low_carry_reg;
  reg                      high_carry_reg;
  reg  [              2:0] column_index_reg;
  reg  [PRODUCT_WIDTH-1:0] product_reg;
  wire [          DIGIT:0] low_sum;
  wire [COLUMN_WIDTH-DIGIT-1:0] high_sum;
  reg  [              1:0] index_a;
  reg  [              1:0] index_b;
  reg                      index_last;

  // Digit-serial accumulate
  reg                      read_valid_reg;
  reg  [              3:0] read_digit_reg;
  reg  [        DIGIT-1:0] read_acc_reg;
  reg  [        DIGIT-1:0] read_product_reg;
  reg                      carry_reg;
  wire [          DIGIT:0] digit_sum;
  wire [              3:0] last_digit;
  reg  [        DIGIT-1:0] selected_acc;
  wire [              6:0] read_index;
  wire [              6:0] write_index;

  reg  [        DIGIT-1:0] tdev_digit_reg     [0:TDEV_SLOTS-1];
  reg  [        DIGIT-1:0] squares_digit_reg  [0:SQUARES_DIGITS-1];

  integer index;

  // Order the sixteen digit products by column, the last of each marked
  always @(*) begin
    case (step_reg)
      4'd0: {index_a, index_b, index_last} = {2'd0, 2'd0, 1'b1};
      4'd1: {index_a, index_b, index_last} = {2'd0, 2'd1, 1'b0};
      4'd2: {index_a, index_b, index_last} = {2'd1, 2'd0, 1'b1};
      4'd3: {index_a, index_b, index_last} = {2'd0, 2'd2, 1'b0};
      4'd4: {index_a, index_b, index_last} = {2'd1, 2'd1, 1'b0};
      4'd5: {index_a, index_b, index_last} = {2'd2, 2'd0, 1'b1};
      4'd6: {index_a, index_b, index_last} = {2'd0, 2'd3, 1'b0};
      4'd7: {index_a, index_b, index_last} = {2'd1, 2'd2, 1'b0};
      4'd8: {index_a, index_b, index_last} = {2'd2, 2'd1, 1'b0};
      4'd9: {index_a, index_b, index_last} = {2'd3, 2'd0, 1'b1};
      4'd10: {index_a, index_b, index_last} = {2'd1, 2'd3, 1'b0};
      4'd11: {index_a, index_b, index_last} = {2'd2, 2'd2, 1'b0};
      4'd12: {index_a, index_b, index_last} = {2'd3, 2'd1, 1'b1};
      4'd13: {index_a, index_b, index_last} = {2'd2, 2'd3, 1'b0};
      4'd14: {index_a, index_b, index_last} = {2'd3, 2'd2, 1'b1};
      default: {index_a, index_b, index_last} = {2'd3, 2'd3, 1'b1};
    endcase
  end

  assign last_digit = (target_reg == SQUARES_TARGET) ? SQUARES_DIGITS[3:0] - 4'd1 :
                                                       TDEV_DIGITS[3:0] - 4'd1;

  // Sequence the multiply, the drain and the accumulate
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= STATE_IDLE;
      step_reg <= 4'd0;
      drain_reg <= 3'd0;
      digit_reg <= 4'd0;
      done_reg <= 1'b0;
      issue_valid_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      issue_valid_reg <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_MULTIPLY;
            step_reg <= 4'd0;
          end
        end
        STATE_MULTIPLY: begin
          issue_valid_reg <= 1'b1;
          step_reg <= step_reg + 4'd1;
          if (step_reg == LAST_STEP) begin
            state_reg <= STATE_DRAIN;
            drain_reg <= 3'd0;
          end
        end
        STATE_DRAIN: begin
          drain_reg <= drain_reg + 3'd1;
          if (drain_reg == 3'd4) begin
            state_reg <= STATE_ACCUMULATE;
            digit_reg <= 4'd0;
          end
        end
        STATE_ACCUMULATE: begin
          digit_reg <= digit_reg + 4'd1;
          if (digit_reg == last_digit + 4'd1) begin
            state_reg <= STATE_DONE;
          end
        end
        default: begin
          done_reg <= 1'b1;
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && state_reg == STATE_IDLE) begin
      target_reg <= target;
      operand_reg <= operand;
    end
  end

  // Pick the two digits
  always @(posedge clk) begin
    factor_a_reg <= operand_reg[index_a*DIGIT+:DIGIT];
    factor_b_reg <= operand_reg[index_b*DIGIT+:DIGIT];
    issue_last_reg <= index_last;
  end

  // Multiply the halves of the two factors, then add the four products
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      half_valid_reg <= 1'b0;
      partial_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= issue_valid_reg;
      partial_valid_reg <= half_valid_reg;
    end
    low_by_low_reg <= factor_a_reg[DIGIT/2-1:0] * factor_b_reg[DIGIT/2-1:0];
    high_by_low_reg <= factor_a_reg[DIGIT-1:DIGIT/2] * factor_b_reg[DIGIT/2-1:0];
    low_by_high_reg <= factor_a_reg[DIGIT/2-1:0] * factor_b_reg[DIGIT-1:DIGIT/2];
    high_by_high_reg <= factor_a_reg[DIGIT-1:DIGIT/2] * factor_b_reg[DIGIT-1:DIGIT/2];
    half_last_reg <= issue_last_reg;
    partial_reg <= {high_by_high_reg, low_by_low_reg} +
                   {{(DIGIT / 2) {1'b0}}, high_by_low_reg, {(DIGIT / 2) {1'b0}}} +
                   {{(DIGIT / 2) {1'b0}}, low_by_high_reg, {(DIGIT / 2) {1'b0}}};
    partial_last_reg <= half_last_reg;
  end

  // Sum each column, emit its low digit and carry the rest. The column is
  // kept as a low digit and a high part, and the carry between them waits a
  // clock in high_carry_reg, so no add is wider than the high part. After a
  // shift the carry out of the low digit waits in low_carry_reg instead.
  assign low_sum = {1'b0, column_low_reg} + {1'b0, partial_reg[DIGIT-1:0]} + {{DIGIT{1'b0}}, low_carry_reg};
  assign high_sum = column_high_reg + {{(COLUMN_WIDTH - 2 * DIGIT) {1'b0}}, partial_reg[2*DIGIT-1:DIGIT]} +
                    {{(COLUMN_WIDTH - DIGIT - 1) {1'b0}}, high_carry_reg};

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE) begin
      column_low_reg <= {DIGIT{1'b0}};
      column_high_reg <= {(COLUMN_WIDTH - DIGIT) {1'b0}};
      low_carry_reg <= 1'b0;
      high_carry_reg <= 1'b0;
      column_index_reg <= 3'd0;
      product_reg <= {PRODUCT_WIDTH{1'b0}};
    end else if (partial_valid_reg) begin
      if (partial_last_reg) begin
        product_reg[column_index_reg*DIGIT+:DIGIT] <= low_sum[DIGIT-1:0];
        column_low_reg <= high_sum[DIGIT-1:0];
        column_high_reg <= high_sum >> DIGIT;
        low_carry_reg <= low_sum[DIGIT];
        high_carry_reg <= 1'b0;
        column_index_reg <= column_index_reg + 3'd1;
      end else begin
        column_low_reg <= low_sum[DIGIT-1:0];
        column_high_reg <= high_sum;
        low_carry_reg <= 1'b0;
        high_carry_reg <= low_sum[DIGIT];
      end
    end else if (state_reg == STATE_DRAIN && drain_reg == 3'd4) begin
      product_reg[PRODUCT_WIDTH-1-:DIGIT] <= column_low_reg + {{(DIGIT - 1) {1'b0}}, low_carry_reg};
    end
  end

  // Read one accumulator digit a clock, add it in the next
  assign read_index = {3'd0, target_reg} * 7'd10 + {3'd0, digit_reg};
  assign write_index = {3'd0, target_reg} * 7'd10 + {3'd0, read_digit_reg};

  // The read one digit past the last is never added, so it returns zero
  // rather than reach past the array
  always @(*) begin
    if (target_reg == SQUARES_TARGET) begin
      selected_acc = squares_digit_reg[digit_reg[2:0]];
    end else if (read_index < TDEV_END) begin
      selected_acc = tdev_digit_reg[read_index];
    end else begin
      selected_acc = {DIGIT{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= (state_reg == STATE_ACCUMULATE) && (digit_reg <= last_digit);
    end
    read_digit_reg <= digit_reg;
    read_acc_reg <= selected_acc;
    read_product_reg <= (digit_reg < 4'd8) ? product_reg[digit_reg[2:0]*DIGIT+:DIGIT] : {DIGIT{1'b0}};
  end

  assign digit_sum = {1'b0, read_acc_reg} + {1'b0, read_product_reg} + {{DIGIT{1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      carry_reg <= 1'b0;
      for (index = 0; index < TDEV_SLOTS; index = index + 1) begin
        tdev_digit_reg[index] <= {DIGIT{1'b0}};
      end
      for (index = 0; index < SQUARES_DIGITS; index = index + 1) begin
        squares_digit_reg[index] <= {DIGIT{1'b0}};
      end
    end else if (read_valid_reg) begin
      carry_reg <= digit_sum[DIGIT];
      if (target_reg == SQUARES_TARGET) begin
        squares_digit_reg[read_digit_reg[2:0]] <= digit_sum[DIGIT-1:0];
      end else begin
        tdev_digit_reg[write_index] <= digit_sum[DIGIT-1:0];
      end
    end else begin
      carry_reg <= 1'b0;
    end
  end

  // Flatten the accumulators
  genvar flat;
  generate
    for (flat = 0; flat < N_COUNT * TDEV_DIGITS; flat = flat + 1) begin : g_tdev
      assign tdev_sums[flat*DIGIT+:DIGIT] = tdev_digit_reg[flat];
    end
    for (flat = 0; flat < SQUARES_DIGITS; flat = flat + 1) begin : g_squares
      assign tie_squares[flat*DIGIT+:DIGIT] = squares_digit_reg[flat];
    end
  endgenerate

  assign done = done_reg;

endmodule
