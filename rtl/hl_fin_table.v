// Fine-time table of one line

`include "hl_defs.vh"

module hl_fin_table (
    input                                                   clk,
    input                                                   read_enable,
    input                                                   read_version,
    input  [                            `HL_CODE_WIDTH-1:0] read_code,
    output [                           `HL_TABLE_WIDTH-1:0] read_value,
    input                                                   write_enable,
    input                                                   write_version,
    input  [                      `HL_TABLE_ADDR_WIDTH-2:0] write_word,
    input  [                `HL_TABLE_ENTRIES_PER_WORD-1:0] write_lanes,
    input  [`HL_TABLE_ENTRIES_PER_WORD*`HL_TABLE_WIDTH-1:0] write_values
);

  localparam integer LANES = `HL_TABLE_ENTRIES_PER_WORD;
  localparam integer LANE_WIDTH = `HL_TABLE_LANE_WIDTH;
  localparam integer VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam integer PAD_WIDTH = LANE_WIDTH - VALUE_WIDTH;
  localparam integer WORD_WIDTH = `HL_TABLE_WORD_WIDTH;
  localparam integer ADDR_WIDTH = `HL_TABLE_ADDR_WIDTH;
  localparam integer LANE_SELECT_WIDTH = 2;

  // The version is the top address bit, so the RAM is declared with the full
  // address range. Words 48 to 63 of each version are never used. The array
  // still maps to one 128 x 64 register file.
  localparam integer DEPTH = 1 << ADDR_WIDTH;

  wire [  WORD_WIDTH-1:0] write_data;
  wire [  WORD_WIDTH-1:0] write_mask;
  wire [  WORD_WIDTH-1:0] read_data;
  wire [  ADDR_WIDTH-1:0] read_address;
  reg  [LANE_SELECT_WIDTH-1:0] read_lane_reg;
  wire [   PAD_WIDTH*LANES-1:0] unused_read_pad;

  // Place each entry in the low bits of its lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign write_data[lane*LANE_WIDTH+:LANE_WIDTH] = {
        {PAD_WIDTH{1'b0}}, write_values[lane*VALUE_WIDTH+:VALUE_WIDTH]
      };
      assign write_mask[lane*LANE_WIDTH+:LANE_WIDTH] = {
        {PAD_WIDTH{1'b0}}, {VALUE_WIDTH{write_lanes[lane]}}
      };
      assign unused_read_pad[lane*PAD_WIDTH+:PAD_WIDTH] =
          read_data[lane*LANE_WIDTH+VALUE_WIDTH+:PAD_WIDTH];
    end
  endgenerate

  assign read_address = {read_version, read_code[`HL_CODE_WIDTH-1:LANE_SELECT_WIDTH]};

  hl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr({write_version, write_word}),
      .wr_data(write_data),
      .wr_mask(write_mask),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(read_data)
  );

  // Select the entry of the word read last clock
  always @(posedge clk) begin
    if (read_enable) begin
      read_lane_reg <= read_code[LANE_SELECT_WIDTH-1:0];
    end
  end

  assign read_value = read_data[read_lane_reg*LANE_WIDTH+:VALUE_WIDTH];

endmodule
