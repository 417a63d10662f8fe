// Measurement result square

`include "hl_msr_defs.vh"

module hl_msr_square (
    input                                  clk,
    input                                  rst_n,
    input  [   `HL_MSR_RESULT_WIDTH-1:0]   value,
    output [  `HL_MSR_SQUARES_WIDTH-1:0]   square_sum,
    output [  `HL_MSR_SQUARES_WIDTH-1:0]   square_carry
);

  localparam integer VALUE_WIDTH = `HL_MSR_RESULT_WIDTH;
  localparam integer WIDTH = `HL_MSR_SQUARES_WIDTH;
  localparam integer LIMB_WIDTH = 16;
  localparam integer HALF_WIDTH = LIMB_WIDTH / 2;
  localparam integer QUARTER_WIDTH = HALF_WIDTH / 2;
  localparam integer PART_WIDTH = LIMB_WIDTH + HALF_WIDTH;
  localparam integer PRODUCT_WIDTH = HALF_WIDTH + QUARTER_WIDTH;
  localparam integer PARTS = 12;
  localparam integer NEGATE_PART = 12;
  localparam integer NEGATE_PARTS = VALUE_WIDTH / NEGATE_PART;
  localparam [NEGATE_PART-1:0] NEGATE_ONE = 1;

  reg                    data_rst_n_reg;
  reg  [VALUE_WIDTH-1:0] magnitude_reg;
  wire [NEGATE_PARTS-2:0] part_zero;
  wire [NEGATE_PARTS-1:0] below_zero;
  wire [VALUE_WIDTH-1:0] negated;
  reg  [     WIDTH-1:0] sum_reg;
  reg  [     WIDTH-1:0] carry_reg;

  wire [LIMB_WIDTH-1:0] limb      [0:2];
  wire [     WIDTH-1:0] term      [0:PARTS-1];
  wire [     WIDTH-1:0] sum_1     [0:3];
  wire [     WIDTH-1:0] carry_1   [0:3];
  wire [     WIDTH-1:0] sum_2     [0:1];
  wire [     WIDTH-1:0] carry_2   [0:1];
  wire [     WIDTH-1:0] sum_3     [0:1];
  wire [     WIDTH-1:0] carry_3   [0:1];
  wire [     WIDTH-1:0] sum_4;
  wire [     WIDTH-1:0] carry_4;
  wire [     WIDTH-1:0] sum_5;
  wire [     WIDTH-1:0] carry_5;

  function [WIDTH-1:0] csa_sum;
    input [WIDTH-1:0] a;
    input [WIDTH-1:0] b;
    input [WIDTH-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [WIDTH-1:0] csa_carry;
    input [WIDTH-1:0] a;
    input [WIDTH-1:0] b;
    input [WIDTH-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // Negate in 12-bit parts. A part takes the carry of the +1 only when every
  // bit below it is zero, so each part selects its complement or its
  // increment, and no carry ripples across the 48 bits.
  genvar negate_part;
  generate
    for (negate_part = 0; negate_part < NEGATE_PARTS; negate_part = negate_part + 1) begin : g_negate
      wire [NEGATE_PART-1:0] bits = value[negate_part*NEGATE_PART+:NEGATE_PART];

      if (negate_part < NEGATE_PARTS - 1) begin : g_zero
        assign part_zero[negate_part] = ~|bits;
      end
      if (negate_part == 0) begin : g_first
        assign below_zero[negate_part] = 1'b1;
      end else begin : g_upper
        assign below_zero[negate_part] = &part_zero[negate_part-1:0];
      end
      assign negated[negate_part*NEGATE_PART+:NEGATE_PART] = below_zero[negate_part] ? ~bits + NEGATE_ONE : ~bits;
    end
  endgenerate

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Take the magnitude, at most 2^47
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      magnitude_reg <= {VALUE_WIDTH{1'b0}};
    end else if (value[VALUE_WIDTH-1]) begin
      magnitude_reg <= negated;
    end else begin
      magnitude_reg <= value;
    end
  end

  assign limb[0] = magnitude_reg[LIMB_WIDTH-1:0];
  assign limb[1] = magnitude_reg[2*LIMB_WIDTH-1:LIMB_WIDTH];
  assign limb[2] = magnitude_reg[3*LIMB_WIDTH-1:2*LIMB_WIDTH];

  // Multiply each limb pair of the square as two 16 x 8 halves, using the
  // symmetry of the square. Each half is four 8 x 4 products, added in the
  // next stage, because an 8 x 8 multiply in one stage missed the clock in the
  // full build.
  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      localparam integer PAIR = part / 2;
      localparam integer LEFT = (PAIR == 0 || PAIR == 1 || PAIR == 3) ? 0 : ((PAIR == 5) ? 2 : 1);
      localparam integer RIGHT = (PAIR == 0) ? 0 : ((PAIR == 1 || PAIR == 2) ? 1 : 2);
      localparam integer SHIFT = ((PAIR == 0) ? 0 : (PAIR == 1) ? 17 : (PAIR == 2) ? 32 : (PAIR == 3) ? 33 :
                                  (PAIR == 4) ? 49 : 64) + HALF_WIDTH * (part % 2);
      wire [   HALF_WIDTH-1:0] half = limb[RIGHT][HALF_WIDTH*(part%2)+:HALF_WIDTH];
      wire [   HALF_WIDTH-1:0] left_low = limb[LEFT][HALF_WIDTH-1:0];
      wire [   HALF_WIDTH-1:0] left_high = limb[LEFT][LIMB_WIDTH-1:HALF_WIDTH];
      reg  [PRODUCT_WIDTH-1:0] low_product_0_reg;
      reg  [PRODUCT_WIDTH-1:0] low_product_1_reg;
      reg  [PRODUCT_WIDTH-1:0] high_product_0_reg;
      reg  [PRODUCT_WIDTH-1:0] high_product_1_reg;
      reg  [   PART_WIDTH-1:0] part_reg;

      always @(posedge clk) begin
        if (!data_rst_n_reg) begin
          low_product_0_reg <= {PRODUCT_WIDTH{1'b0}};
          low_product_1_reg <= {PRODUCT_WIDTH{1'b0}};
          high_product_0_reg <= {PRODUCT_WIDTH{1'b0}};
          high_product_1_reg <= {PRODUCT_WIDTH{1'b0}};
          part_reg <= {PART_WIDTH{1'b0}};
        end else begin
          low_product_0_reg <= left_low * half[QUARTER_WIDTH-1:0];
          low_product_1_reg <= left_low * half[HALF_WIDTH-1:QUARTER_WIDTH];
          high_product_0_reg <= left_high * half[QUARTER_WIDTH-1:0];
          high_product_1_reg <= left_high * half[HALF_WIDTH-1:QUARTER_WIDTH];
          part_reg <= {{(PART_WIDTH - PRODUCT_WIDTH) {1'b0}}, low_product_0_reg} +
                      {{(PART_WIDTH - PRODUCT_WIDTH - QUARTER_WIDTH) {1'b0}}, low_product_1_reg, {QUARTER_WIDTH{1'b0}}} +
                      {{QUARTER_WIDTH{1'b0}}, high_product_0_reg, {HALF_WIDTH{1'b0}}} +
                      {high_product_1_reg, {(HALF_WIDTH + QUARTER_WIDTH) {1'b0}}};
        end
      end

      assign term[part] = {{(WIDTH - PART_WIDTH - SHIFT) {1'b0}}, part_reg, {SHIFT{1'b0}}};
    end
  endgenerate

  // Reduce the twelve terms to two with carry-save adders
  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_level_1
      assign sum_1[group] = csa_sum(term[3*group], term[3*group+1], term[3*group+2]);
      assign carry_1[group] = csa_carry(term[3*group], term[3*group+1], term[3*group+2]);
    end
  endgenerate

  assign sum_2[0] = csa_sum(sum_1[0], carry_1[0], sum_1[1]);
  assign carry_2[0] = csa_carry(sum_1[0], carry_1[0], sum_1[1]);
  assign sum_2[1] = csa_sum(carry_1[1], sum_1[2], carry_1[2]);
  assign carry_2[1] = csa_carry(carry_1[1], sum_1[2], carry_1[2]);
  assign sum_3[0] = csa_sum(sum_2[0], carry_2[0], sum_2[1]);
  assign carry_3[0] = csa_carry(sum_2[0], carry_2[0], sum_2[1]);
  assign sum_3[1] = csa_sum(carry_2[1], sum_1[3], carry_1[3]);
  assign carry_3[1] = csa_carry(carry_2[1], sum_1[3], carry_1[3]);
  assign sum_4 = csa_sum(sum_3[0], carry_3[0], sum_3[1]);
  assign carry_4 = csa_carry(sum_3[0], carry_3[0], sum_3[1]);
  assign sum_5 = csa_sum(sum_4, carry_4, carry_3[1]);
  assign carry_5 = csa_carry(sum_4, carry_4, carry_3[1]);

  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      sum_reg <= {WIDTH{1'b0}};
      carry_reg <= {WIDTH{1'b0}};
    end else begin
      sum_reg <= sum_5;
      carry_reg <= carry_5;
    end
  end

  assign square_sum = sum_reg;
  assign square_carry = carry_reg;

endmodule
