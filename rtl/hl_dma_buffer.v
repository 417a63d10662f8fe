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

  reg data_rst_n_reg;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Records in order through the one-port RAM, four to a word
  localparam integer LANE_COUNT_WIDTH = 2;

  reg  [  POSITION_WIDTH-1:0] write_position_reg;
  reg                         read_odd_reg;
  reg                         data_odd_reg;
  wire [LANE_COUNT_WIDTH-1:0] push_count;
  wire [LANE_COUNT_WIDTH-1:0] pop_count;
  wire [  2*RECORD_WIDTH-1:0] push_data;
  wire [  2*RECORD_WIDTH-1:0] pop_data;
  wire [     LEVEL_WIDTH-1:0] stored;
  wire                        unused_read;

  assign push_count = stage_count[LANE_COUNT_WIDTH-1:0];
  assign push_data  = {stage_second, stage_first};
  assign pop_count  = read_enable ? read_records[LANE_COUNT_WIDTH-1:0] : {LANE_COUNT_WIDTH{1'b0}};

  hl_ram_fifo #(
      .WIDTH      (RECORD_WIDTH),
      .DEPTH      (BUFFER_RECORDS),
      .GATHER     (4),
      .LANES      (2),
      .LEVEL_WIDTH(LEVEL_WIDTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_count(push_count),
      .push_data (push_data),
      .pop_count (pop_count),
      .pop_data  (pop_data),
      .level     (stored)
  );

  // Track the parity of the next record to read, which picks its half of the beat
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      read_odd_reg <= 1'b0;
    end else if (read_enable) begin
      read_odd_reg <= read_odd_reg ^ read_records[0];
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      data_odd_reg <= read_odd_reg;
    end
  end

  // Put a lone odd record in the high half. The data path zeroes the half
  // that the beat does not use, so the low half needs no select.
  assign low_read_data = pop_data[RECORD_WIDTH-1:0];
  assign high_read_data = data_odd_reg ? pop_data[RECORD_WIDTH-1:0] : pop_data[2*RECORD_WIDTH-1:RECORD_WIDTH];

  // The record order gives the beat, and the writer keeps its own level
  assign unused_read = ^{read_addr, stored};

  // Advance the write position and stamp the arrival of each block start
  reg  [ POINTER_WIDTH-1:0] block_time_reg      [0:BUFFER_BLOCKS-1];
  wire [POSITION_WIDTH-1:0] second_position;
  wire                      first_starts_block;
  wire                      second_starts_block;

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

      // A stamp is read only by an issue, and no burst issues in the clock after reset
      always @(posedge clk) begin
        if (!data_rst_n_reg) begin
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
