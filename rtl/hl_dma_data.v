// Stream writer data engine

`include "hl_defs.vh"

module hl_dma_data #(
    parameter integer BEAT_ADDR_WIDTH = 7,
    parameter integer BURST_COUNT_WIDTH = 6
) (
    input                           clk,
    input                           rst_n,
    input                           clear,
    input                           burst_pending,
    input  [ BURST_COUNT_WIDTH-1:0] burst_count,
    input                           burst_many,
    output                          burst_start,
    output                          read_enable,
    output [   BEAT_ADDR_WIDTH-1:0] read_addr,
    output [ BURST_COUNT_WIDTH-1:0] read_records,
    input  [  `HL_RECORD_WIDTH-1:0] low_read_data,
    input  [  `HL_RECORD_WIDTH-1:0] high_read_data,
    output                          m_axi_wvalid,
    input                           m_axi_wready,
    output [`HL_AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output [`HL_AXI_STRB_WIDTH-1:0] m_axi_wstrb,
    output                          m_axi_wlast
);

  localparam integer RECORD_WIDTH = `HL_RECORD_WIDTH;
  localparam integer POSITION_WIDTH = BEAT_ADDR_WIDTH + 1;
  localparam integer HALF_STRB_WIDTH = `HL_AXI_STRB_WIDTH / 2;
  localparam integer SKID_DEPTH = 4;
  localparam integer SKID_INDEX_WIDTH = 2;
  localparam [BURST_COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [BURST_COUNT_WIDTH-1:0] COUNT_TWO = 2;
  localparam [SKID_INDEX_WIDTH:0] SKID_FULL = SKID_DEPTH[SKID_INDEX_WIDTH:0];

  reg                           data_active_reg;
  reg  [ BURST_COUNT_WIDTH-1:0] data_left_reg;
  reg                           data_many_reg;
  reg                           credit_reg;
  reg  [    POSITION_WIDTH-1:0] read_position_reg;
  reg                           read_valid_reg;
  reg                           read_low_reg;
  reg                           read_high_reg;
  reg                           read_last_reg;
  reg  [    SKID_INDEX_WIDTH:0] skid_count_reg;
  reg  [  SKID_INDEX_WIDTH-1:0] skid_write_reg;
  reg  [  SKID_INDEX_WIDTH-1:0] skid_read_reg;
  reg  [`HL_AXI_DATA_WIDTH-1:0] skid_data_reg   [0:SKID_DEPTH-1];
  reg  [`HL_AXI_STRB_WIDTH-1:0] skid_strb_reg   [0:SKID_DEPTH-1];
  reg  [        SKID_DEPTH-1:0] skid_last_reg;
  wire [ BURST_COUNT_WIDTH-1:0] beat_left;
  wire [ BURST_COUNT_WIDTH-1:0] left_next;
  wire                          beat_available;
  wire                          beat_many;
  wire                          beat_odd;
  wire                          beat_pair;
  wire                          beat_last;
  wire [ BURST_COUNT_WIDTH-1:0] beat_records;
  wire                          w_fire;
  wire [    SKID_INDEX_WIDTH:0] skid_in_flight;
  wire [    SKID_INDEX_WIDTH:0] skid_count_next;
  wire                          read_valid_next;

  // Read a beat while the skid queue has a free place for it. The read decision and the
  // beat's record count drive the wide head shift of the beat buffer's queue, so both are
  // decoded from registers: the credit, the pending burst and whether more than one record
  // is left are all formed a clock ahead.
  assign beat_left = data_active_reg ? data_left_reg : burst_count;
  assign beat_many = data_active_reg ? data_many_reg : burst_many;
  assign beat_available = data_active_reg || burst_pending;
  assign skid_in_flight = skid_count_reg + {{SKID_INDEX_WIDTH{1'b0}}, read_valid_reg};
  assign read_enable = beat_available && credit_reg;
  assign burst_start = read_enable && !data_active_reg;

  // Split the beat: a burst that starts on an odd record has its high half only
  assign beat_odd = read_position_reg[0];
  assign beat_pair = !beat_odd && beat_many;
  assign beat_records = beat_pair ? COUNT_TWO : COUNT_ONE;
  assign beat_last = beat_left == beat_records;
  assign read_addr = read_position_reg[POSITION_WIDTH-1:1];
  assign read_records = beat_records;
  assign left_next = beat_left - beat_records;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      data_active_reg <= 1'b0;
      data_left_reg <= {BURST_COUNT_WIDTH{1'b0}};
      data_many_reg <= 1'b0;
      read_position_reg <= {POSITION_WIDTH{1'b0}};
      read_valid_reg <= 1'b0;
    end else begin
      if (read_enable) begin
        data_active_reg <= !beat_last;
        data_left_reg <= left_next;
        data_many_reg <= left_next > COUNT_ONE;
        read_position_reg <= read_position_reg + {{(POSITION_WIDTH - 2) {1'b0}}, beat_pair, !beat_pair};
      end
      read_valid_reg <= read_enable;
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      read_low_reg <= !beat_odd;
      read_high_reg <= beat_odd || beat_pair;
      read_last_reg <= beat_last;
    end
  end

  // Queue beats for the W channel, zeroing the unused half
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign skid_count_next = skid_in_flight - {{SKID_INDEX_WIDTH{1'b0}}, w_fire};
  assign read_valid_next = read_enable && !clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_count_reg <= {(SKID_INDEX_WIDTH + 1) {1'b0}};
      skid_write_reg <= {SKID_INDEX_WIDTH{1'b0}};
      skid_read_reg <= {SKID_INDEX_WIDTH{1'b0}};
      credit_reg <= 1'b1;
    end else begin
      credit_reg <= (skid_count_next + {{SKID_INDEX_WIDTH{1'b0}}, read_valid_next}) != SKID_FULL;
      if (read_valid_reg) begin
        skid_write_reg <= skid_write_reg + 1'b1;
      end
      if (w_fire) begin
        skid_read_reg <= skid_read_reg + 1'b1;
      end
      skid_count_reg <= skid_count_next;
    end
  end

  always @(posedge clk) begin
    if (read_valid_reg) begin
      skid_data_reg[skid_write_reg] <= {
        read_high_reg ? high_read_data : {RECORD_WIDTH{1'b0}}, read_low_reg ? low_read_data : {RECORD_WIDTH{1'b0}}
      };
      skid_strb_reg[skid_write_reg] <= {{HALF_STRB_WIDTH{read_high_reg}}, {HALF_STRB_WIDTH{read_low_reg}}};
      skid_last_reg[skid_write_reg] <= read_last_reg;
    end
  end

  assign m_axi_wvalid = skid_count_reg != {(SKID_INDEX_WIDTH + 1) {1'b0}};
  assign m_axi_wdata = skid_data_reg[skid_read_reg];
  assign m_axi_wstrb = skid_strb_reg[skid_read_reg];
  assign m_axi_wlast = skid_last_reg[skid_read_reg];

endmodule
