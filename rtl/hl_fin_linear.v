// Linear table reset sequence

`include "hl_defs.vh"

module hl_fin_linear (
    input                                                   clk,
    input                                                   rst_n,
    input                                                   start,
    output                                                  active,
    output                                                  write_version,
    output [                      `HL_TABLE_ADDR_WIDTH-2:0] write_word,
    output [`HL_TABLE_ENTRIES_PER_WORD*`HL_TABLE_WIDTH-1:0] write_values
);

  localparam integer LANES = `HL_TABLE_ENTRIES_PER_WORD;
  localparam integer VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam integer SHIFT = `HL_LINEAR_SHIFT;
  localparam integer ACCUMULATOR_WIDTH = VALUE_WIDTH + SHIFT;
  localparam integer WORD_WIDTH = `HL_TABLE_ADDR_WIDTH - 1;
  localparam [31:0] LAST_WORD_INDEX = `HL_CODES / LANES - 1;
  localparam [WORD_WIDTH-1:0] LAST_WORD = LAST_WORD_INDEX[WORD_WIDTH-1:0];
  localparam [WORD_WIDTH-1:0] WORD_ONE = {{(WORD_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [31:0] WORD_STEP_FULL = LANES * `HL_LINEAR_STEP;
  localparam [ACCUMULATOR_WIDTH-1:0] WORD_STEP = WORD_STEP_FULL[ACCUMULATOR_WIDTH-1:0];

  reg                  active_reg;
  reg                  version_reg;
  reg [WORD_WIDTH-1:0] word_reg;

  // Write word w of version 0, then of version 1, then step to w + 1
  always @(posedge clk) begin
    if (!rst_n || start) begin
      active_reg <= 1'b1;
      version_reg <= 1'b0;
      word_reg <= {WORD_WIDTH{1'b0}};
    end else if (active_reg) begin
      version_reg <= !version_reg;
      if (version_reg) begin
        word_reg <= word_reg + WORD_ONE;
        if (word_reg == LAST_WORD) begin
          active_reg <= 1'b0;
        end
      end
    end
  end

  // Keep (2c + 1) * half step + round for the code of each lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [31:0] START_FULL = (2 * lane + 1) * `HL_LINEAR_HALF_STEP + `HL_LINEAR_ROUND;
      localparam [ACCUMULATOR_WIDTH-1:0] START = START_FULL[ACCUMULATOR_WIDTH-1:0];

      reg [ACCUMULATOR_WIDTH-1:0] accumulator_reg;

      always @(posedge clk) begin
        if (!rst_n || start) begin
          accumulator_reg <= START;
        end else if (active_reg && version_reg) begin
          accumulator_reg <= accumulator_reg + WORD_STEP;
        end
      end

      assign write_values[lane*VALUE_WIDTH+:VALUE_WIDTH] = accumulator_reg[ACCUMULATOR_WIDTH-1:SHIFT];
    end
  endgenerate

  assign active = active_reg;
  assign write_version = version_reg;
  assign write_word = word_reg;

endmodule
