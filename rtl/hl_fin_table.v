// Fine-time table of one line

`include "hl_defs.vh"

module hl_fin_table (
    input                                                   clk,
    input                                                   read_enable,
    input                                                   read_version,
    input  [                            `HL_CODE_WIDTH-1:0] read_code,
    output [                           `HL_TABLE_WIDTH-1:0] read_value,
    input                                                   bypass_enable,
    input  [                           `HL_TABLE_WIDTH-1:0] bypass_value,
    input                                                   write_enable,
    input                                                   fill_enable,
    input                                                   write_version,
    input  [                      `HL_TABLE_ADDR_WIDTH-2:0] write_word,
    input  [`HL_TABLE_ENTRIES_PER_WORD*`HL_TABLE_WIDTH-1:0] write_values,
    output [`HL_TABLE_ENTRIES_PER_WORD*`HL_TABLE_WIDTH-1:0] fill_values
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
  // still maps to one 128 x 64 macro.
  localparam integer DEPTH = 1 << ADDR_WIDTH;

  wire                         port_enable;
  wire                         port_write;
  wire [       ADDR_WIDTH-1:0] port_address;
  wire [       WORD_WIDTH-1:0] write_data;
  wire [       WORD_WIDTH-1:0] read_data;
  wire [       ADDR_WIDTH-1:0] read_address;
  wire [LANE_SELECT_WIDTH-1:0] read_lane;
  reg  [LANE_SELECT_WIDTH-1:0] read_lane_reg;
  reg                          bypass_reg;
  reg  [      VALUE_WIDTH-1:0] bypass_value_reg;
  wire [  PAD_WIDTH*LANES-1:0] unused_read_pad;

  // Place each entry in the low bits of its lane
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign write_data[lane*LANE_WIDTH+:LANE_WIDTH] = {
        {PAD_WIDTH{1'b0}}, write_values[lane*VALUE_WIDTH+:VALUE_WIDTH]
      };
      assign fill_values[lane*VALUE_WIDTH+:VALUE_WIDTH] = read_data[lane*LANE_WIDTH+:VALUE_WIDTH];
      assign unused_read_pad[lane*PAD_WIDTH+:PAD_WIDTH] =
          read_data[lane*LANE_WIDTH+VALUE_WIDTH+:PAD_WIDTH];
    end
  endgenerate

  // Give the port to a lookup first, then to a write or a fill read
  assign read_address = {read_version, read_code[`HL_CODE_WIDTH-1:LANE_SELECT_WIDTH]};
  assign read_lane = read_code[LANE_SELECT_WIDTH-1:0];
  assign port_enable = read_enable || write_enable || fill_enable;
  assign port_write = write_enable && !read_enable;
  assign port_address = read_enable ? read_address : {write_version, write_word};

  hl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_WIDTH)
  ) u_ram (
      .clk    (clk),
      .enable (port_enable),
      .write  (port_write),
      .addr   (port_address),
      .wr_data(write_data),
      .rd_data(read_data)
  );

  // Select the entry of the word read last clock, or the entry that the
  // write side still held at the lookup
  always @(posedge clk) begin
    if (read_enable) begin
      read_lane_reg <= read_lane;
      bypass_reg <= bypass_enable;
      bypass_value_reg <= bypass_value;
    end
  end

  assign read_value = bypass_reg ? bypass_value_reg : read_data[read_lane_reg*LANE_WIDTH+:VALUE_WIDTH];

endmodule
