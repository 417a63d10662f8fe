// Stream writer assembly buffer

`include "hl_defs.vh"

module hl_dma_buffer #(
    parameter integer BUFFER_BLOCKS = 8,
    parameter integer BLOCK_INDEX_BITS = 3,
    parameter integer POSITION_WIDTH = 8,
    parameter integer BEAT_ADDR_WIDTH = 7,
    parameter integer LEVEL_WIDTH = 9,
    parameter integer BURST_COUNT_WIDTH = 6
) (
    input                          clk,
    input                          rst_n,
    input                          clear,
    input                          soft_reset,
    input                          resetting,
    output                         in_ready,
    input  [      LEVEL_WIDTH-1:0] in_count,
    input                          stage_valid,
    input                          stage_pair,
    input  [ `HL_RECORD_WIDTH-1:0] stage_first,
    input  [ `HL_RECORD_WIDTH-1:0] stage_second,
    input  [   POSITION_WIDTH-1:0] stage_count,
    input  [`HL_POINTER_WIDTH-1:0] now,
    input  [ BLOCK_INDEX_BITS-1:0] next_block_index,
    output [`HL_POINTER_WIDTH-1:0] next_block_time,
    input                          read_enable,
    input  [  BEAT_ADDR_WIDTH-1:0] read_addr,
    input  [BURST_COUNT_WIDTH-1:0] read_records,
    output [ `HL_RECORD_WIDTH-1:0] low_read_data,
    output [ `HL_RECORD_WIDTH-1:0] high_read_data
);

  localparam integer POINTER_WIDTH = `HL_POINTER_WIDTH;
  localparam integer RECORD_WIDTH = `HL_RECORD_WIDTH;
  localparam integer BLOCK_BITS = BURST_COUNT_WIDTH - 1;
  localparam integer BUFFER_RECORDS = BUFFER_BLOCKS * `HL_BURST_RECORDS;
  localparam integer ACCEPT_LIMIT = BUFFER_RECORDS - 2;
  localparam [LEVEL_WIDTH-1:0] LEVEL_ACCEPT_MAX = ACCEPT_LIMIT[LEVEL_WIDTH-1:0];

  genvar block;

  // Even records in the low half and odd ones in the high
  reg  [   POSITION_WIDTH-1:0] write_position_reg;
  wire [  BEAT_ADDR_WIDTH-1:0] write_beat;
  wire [  BEAT_ADDR_WIDTH-1:0] write_beat_after;
  wire                         write_odd;
  wire                         low_write;
  wire                         high_write;
  wire [  BEAT_ADDR_WIDTH-1:0] low_write_addr;
  wire [     RECORD_WIDTH-1:0] low_write_data;
  wire [     RECORD_WIDTH-1:0] high_write_data;

  assign write_odd = write_position_reg[0];
  assign write_beat = write_position_reg[POSITION_WIDTH-1:1];
  assign write_beat_after = write_beat + 1'b1;
  assign low_write = stage_valid && (!write_odd || stage_pair);
  assign high_write = stage_valid && (write_odd || stage_pair);
  assign low_write_addr = write_odd ? write_beat_after : write_beat;
  assign low_write_data = write_odd ? stage_second : stage_first;
  assign high_write_data = write_odd ? stage_first : stage_second;

  hl_ram_1r1w #(
      .DEPTH(BUFFER_RECORDS / 2),
      .WIDTH(RECORD_WIDTH)
  ) u_low_buffer (
      .clk    (clk),
      .wr_en  (low_write),
      .wr_addr(low_write_addr),
      .wr_data(low_write_data),
      .wr_mask({RECORD_WIDTH{1'b1}}),
      .rd_en  (read_enable),
      .rd_addr(read_addr),
      .rd_data(low_read_data)
  );

  hl_ram_1r1w #(
      .DEPTH(BUFFER_RECORDS / 2),
      .WIDTH(RECORD_WIDTH)
  ) u_high_buffer (
      .clk    (clk),
      .wr_en  (high_write),
      .wr_addr(write_beat),
      .wr_data(high_write_data),
      .wr_mask({RECORD_WIDTH{1'b1}}),
      .rd_en  (read_enable),
      .rd_addr(read_addr),
      .rd_data(high_read_data)
  );

  // Advance the write position and stamp the arrival of each block start
  reg  [   POINTER_WIDTH-1:0] block_time_reg [0:BUFFER_BLOCKS-1];
  wire [  POSITION_WIDTH-1:0] second_position;
  wire                        first_starts_block;
  wire                        second_starts_block;

  assign second_position = write_position_reg + 1'b1;
  assign first_starts_block = stage_valid && (write_position_reg[BLOCK_BITS-1:0] == {BLOCK_BITS{1'b0}});
  assign second_starts_block = stage_pair && (second_position[BLOCK_BITS-1:0] == {BLOCK_BITS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_position_reg <= {POSITION_WIDTH{1'b0}};
    end else begin
      write_position_reg <= write_position_reg + stage_count;
    end
  end

  generate
    for (block = 0; block < BUFFER_BLOCKS; block = block + 1) begin : g_block_time
      localparam [BLOCK_INDEX_BITS-1:0] BLOCK_INDEX = block;

      always @(posedge clk) begin
        if (!rst_n) begin
          block_time_reg[block] <= {POINTER_WIDTH{1'b0}};
        end else if ((first_starts_block && write_position_reg[POSITION_WIDTH-1:BLOCK_BITS] == BLOCK_INDEX) ||
                     (second_starts_block && second_position[POSITION_WIDTH-1:BLOCK_BITS] == BLOCK_INDEX)) begin
          block_time_reg[block] <= now;
        end
      end
    end
  endgenerate

  assign next_block_time = block_time_reg[next_block_index];

  // Track the level and accept while two more records fit
  reg                    in_ready_reg;
  reg  [LEVEL_WIDTH-1:0] level_reg;
  wire [LEVEL_WIDTH-1:0] level_next;
  wire [LEVEL_WIDTH-1:0] level_freed;

  assign level_freed = read_enable ? {{(LEVEL_WIDTH - BURST_COUNT_WIDTH) {1'b0}}, read_records} : {LEVEL_WIDTH{1'b0}};
  assign level_next = level_reg + in_count - level_freed;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      level_reg <= {LEVEL_WIDTH{1'b0}};
    end else begin
      level_reg <= level_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_ready_reg <= 1'b0;
    end else begin
      in_ready_reg <= !soft_reset && !(resetting && !clear) && (clear || level_next <= LEVEL_ACCEPT_MAX);
    end
  end

  assign in_ready = in_ready_reg;

endmodule
