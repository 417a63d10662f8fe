// Fine-time arithmetic

`include "hl_defs.vh"

module hl_fin_time (
    input                                           clk,
    input                                           rst_n,
    input                                           flush,
    input                                           edge_valid,
    input                                           edge_falling,
    input                                           edge_held,
    input                                           edge_version,
    input  [                         `HL_LINES-1:0] edge_late,
    input  [                       2*`HL_LINES-1:0] edge_source,
    input                                           edge_missing,
    input  [                  `HL_OFFSET_WIDTH-1:0] edge_offset,
    input                                           token_in,
    input  [         `HL_LINES*`HL_TABLE_WIDTH-1:0] table_value,
    input  [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
    output                                          tag_valid,
    output                                          tag_falling,
    output [                    `HL_TIME_WIDTH-1:0] tag_time,
    output                                          tag_missing,
    output                                          token_out,
    output [                                   1:0] version_busy,
    output                                          busy
);

  localparam integer LINES = `HL_LINES;
  localparam integer STAGES = `HL_FIN_LATENCY;
  localparam integer CHOICE_STAGE = `HL_FIN_CHOICE_STAGE;
  localparam integer OFFSET_STAGE = CHOICE_STAGE + 1;
  localparam integer VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam integer FRAC_WIDTH = `HL_FRAC_WIDTH;
  localparam integer TERM_WIDTH = VALUE_WIDTH + 1;
  localparam integer SUM_WIDTH = `HL_SUM_WIDTH;
  localparam integer AVERAGE_WIDTH = SUM_WIDTH - 2;
  localparam integer COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam integer LOW_WIDTH = OFFSET_WIDTH;
  localparam integer MIDDLE_WIDTH = (TIME_WIDTH - LOW_WIDTH) / 2;
  localparam integer TOP_WIDTH = TIME_WIDTH - LOW_WIDTH - MIDDLE_WIDTH;
  localparam integer HIGH_WIDTH = MIDDLE_WIDTH + TOP_WIDTH;
  localparam [MIDDLE_WIDTH-1:0] MIDDLE_ONE = {{(MIDDLE_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [TOP_WIDTH-1:0] TOP_ONE = {{(TOP_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [SUM_WIDTH-1:0] ROUND = 2;
  localparam [1:0] PERIOD_SAME = 2'd0;
  localparam [1:0] PERIOD_BEFORE = 2'd1;
  localparam [1:0] PERIOD_TWO_BEFORE = 2'd2;

  // Per-stage flags, bit s for the register stage loaded in cycle x + s + 1
  reg  [                   STAGES-1:0] valid_reg;
  reg  [                   STAGES-1:0] token_reg;
  reg  [                   STAGES-1:0] version_reg;
  reg  [                   STAGES-1:0] falling_reg;
  reg  [                   STAGES-1:0] missing_reg;
  reg  [             CHOICE_STAGE-1:0] held_reg;
  reg  [OFFSET_STAGE*OFFSET_WIDTH-1:0] offset_reg;

  reg  [                    LINES-1:0] lookup_late_reg;
  reg  [                  2*LINES-1:0] lookup_source_reg;
  wire [         LINES*TERM_WIDTH-1:0] line_term;
  reg  [         LINES*TERM_WIDTH-1:0] term_reg;
  reg  [                SUM_WIDTH-1:0] pair0_reg;
  reg  [                SUM_WIDTH-1:0] pair1_reg;
  wire [                SUM_WIDTH-1:0] sum;
  wire [                          1:0] unused_sum_remainder;
  reg  [            AVERAGE_WIDTH-1:0] average_reg;
  wire                                 average_after;
  wire                                 average_two_before;
  wire [                          1:0] period;
  wire [                          1:0] copy;
  wire [               FRAC_WIDTH-1:0] fraction;
  wire [              COUNT_WIDTH-1:0] count;
  reg  [               TIME_WIDTH-1:0] base_time_reg;
  wire [             OFFSET_WIDTH-1:0] base_offset;
  wire [                  LOW_WIDTH:0] low_sum;
  reg  [                LOW_WIDTH-1:0] low_reg;
  reg                                  carry_reg;
  reg  [               HIGH_WIDTH-1:0] high_reg;
  reg                                  negative_reg;
  wire [             MIDDLE_WIDTH-1:0] middle;
  reg  [             MIDDLE_WIDTH-1:0] middle_adjusted;
  wire                                 top_up;
  wire                                 top_down;
  reg  [               TIME_WIDTH-1:0] sum_time_reg;
  reg                                  top_up_reg;
  reg                                  top_down_reg;
  wire [                TOP_WIDTH-1:0] top;
  reg  [                TOP_WIDTH-1:0] top_adjusted;
  reg  [               TIME_WIDTH-1:0] tag_time_reg;

  // Move the flags along the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
      token_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= flush ? {STAGES{1'b0}} : {valid_reg[STAGES-2:0], edge_valid};
      token_reg <= {token_reg[STAGES-2:0], token_in};
    end
  end

  always @(posedge clk) begin
    version_reg <= {version_reg[STAGES-2:0], edge_version};
    falling_reg <= {falling_reg[STAGES-2:0], edge_falling};
    missing_reg <= {missing_reg[STAGES-2:0], edge_missing};
    held_reg <= {held_reg[CHOICE_STAGE-2:0], edge_held};
    offset_reg <= {offset_reg[(OFFSET_STAGE-1)*OFFSET_WIDTH-1:0], edge_offset};
    lookup_late_reg <= edge_late;
    lookup_source_reg <= edge_source;
  end

  // Form v - 4096 * late for each line, then give each line its source's term
  genvar line;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      wire [VALUE_WIDTH-1:0] value;
      wire [1:0] source;

      assign value = table_value[line*VALUE_WIDTH+:VALUE_WIDTH];
      assign line_term[line*TERM_WIDTH+:TERM_WIDTH] = {1'b0, value} - {lookup_late_reg[line], {FRAC_WIDTH{1'b0}}};
      assign source = lookup_source_reg[2*line+:2];

      always @(posedge clk) begin
        term_reg[line*TERM_WIDTH+:TERM_WIDTH] <= line_term[source*TERM_WIDTH+:TERM_WIDTH];
      end
    end
  endgenerate

  // Add the terms in pairs, with the rounding constant in the second pair
  always @(posedge clk) begin
    pair0_reg <= {{(SUM_WIDTH - TERM_WIDTH) {term_reg[TERM_WIDTH-1]}}, term_reg[0+:TERM_WIDTH]} +
        {{(SUM_WIDTH - TERM_WIDTH) {term_reg[2*TERM_WIDTH-1]}}, term_reg[TERM_WIDTH+:TERM_WIDTH]};
    pair1_reg <= {{(SUM_WIDTH - TERM_WIDTH) {term_reg[3*TERM_WIDTH-1]}}, term_reg[2*TERM_WIDTH+:TERM_WIDTH]} +
        {{(SUM_WIDTH - TERM_WIDTH) {term_reg[4*TERM_WIDTH-1]}}, term_reg[3*TERM_WIDTH+:TERM_WIDTH]} + ROUND;
  end

  // Divide by four, rounding down
  assign sum = pair0_reg + pair1_reg;
  assign unused_sum_remainder = sum[1:0];

  always @(posedge clk) begin
    average_reg <= sum[SUM_WIDTH-1:2];
  end

  // Choose the period with half-open ranges: 0 and below, 1 to 4096, above
  // 4096. A held edge left one clock late, so its copies are one further on.
  assign average_after = average_reg[AVERAGE_WIDTH-1] || (average_reg == {AVERAGE_WIDTH{1'b0}});
  assign average_two_before = !average_reg[AVERAGE_WIDTH-1] && average_reg[FRAC_WIDTH] &&
      (average_reg[FRAC_WIDTH-1:0] != {FRAC_WIDTH{1'b0}});
  assign period = average_after ? PERIOD_SAME : (average_two_before ? PERIOD_TWO_BEFORE : PERIOD_BEFORE);
  assign copy = period + {1'b0, held_reg[CHOICE_STAGE-1]};
  assign count = choice_count[copy*COUNT_WIDTH+:COUNT_WIDTH];
  assign fraction = {FRAC_WIDTH{1'b0}} - average_reg[FRAC_WIDTH-1:0];

  always @(posedge clk) begin
    base_time_reg <= {count, fraction};
  end

  // Add the offset to as many low bits as it has
  assign base_offset = offset_reg[(OFFSET_STAGE-1)*OFFSET_WIDTH+:OFFSET_WIDTH];
  assign low_sum = {1'b0, base_time_reg[LOW_WIDTH-1:0]} + {1'b0, base_offset};

  always @(posedge clk) begin
    low_reg <= low_sum[LOW_WIDTH-1:0];
    carry_reg <= low_sum[LOW_WIDTH];
    high_reg <= base_time_reg[TIME_WIDTH-1:LOW_WIDTH];
    negative_reg <= base_offset[OFFSET_WIDTH-1];
  end

  // Add carry minus sign (-1, 0 or +1) to the middle bits, keeping the carry
  // or borrow out for the top bits a clock later
  assign middle = high_reg[MIDDLE_WIDTH-1:0];
  assign top_up = carry_reg && !negative_reg && (&middle);
  assign top_down = !carry_reg && negative_reg && !(|middle);

  always @(*) begin
    case ({carry_reg, negative_reg})
      2'b10:   middle_adjusted = middle + MIDDLE_ONE;
      2'b01:   middle_adjusted = middle - MIDDLE_ONE;
      default: middle_adjusted = middle;
    endcase
  end

  always @(posedge clk) begin
    sum_time_reg <= {high_reg[HIGH_WIDTH-1:MIDDLE_WIDTH], middle_adjusted, low_reg};
    top_up_reg <= top_up;
    top_down_reg <= top_down;
  end

  // Carry into the top bits in the tag register, which also meets the fixed latency
  assign top = sum_time_reg[TIME_WIDTH-1:TIME_WIDTH-TOP_WIDTH];

  always @(*) begin
    case ({top_up_reg, top_down_reg})
      2'b10:   top_adjusted = top + TOP_ONE;
      2'b01:   top_adjusted = top - TOP_ONE;
      default: top_adjusted = top;
    endcase
  end

  always @(posedge clk) begin
    tag_time_reg <= {top_adjusted, sum_time_reg[TIME_WIDTH-TOP_WIDTH-1:0]};
  end

  assign tag_valid = valid_reg[STAGES-1];
  assign tag_falling = falling_reg[STAGES-1];
  assign tag_missing = missing_reg[STAGES-1];
  assign tag_time = tag_time_reg;
  assign token_out = token_reg[STAGES-1];
  assign version_busy[0] = |(valid_reg & ~version_reg);
  assign version_busy[1] = |(valid_reg & version_reg);
  assign busy = |valid_reg || |token_reg;

endmodule
