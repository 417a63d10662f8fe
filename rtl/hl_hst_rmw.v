// Bin read-modify-write with forwarding

`include "hl_hst_defs.vh"

module hl_hst_rmw #(
    parameter integer BINS = 16384,
    parameter integer BIN_BITS = $clog2(BINS),
    parameter integer VALUE_WIDTH = `HL_HST_BIN_WIDTH
) (
    input                    clk,
    input                    rst_n,
    input                    flush,
    input                    clear_start,
    input                    hit_valid,
    input  [   BIN_BITS-1:0] hit_bin,
    input                    read_request,
    input  [   BIN_BITS-1:0] read_bin,
    output                   read_done,
    output [VALUE_WIDTH-1:0] read_data,
    output                   hit,
    output                   saturated,
    output                   clearing,
    output                   clear_done,
    output                   busy
);

  localparam integer WORD_WIDTH = 2 * VALUE_WIDTH;
  localparam integer WORDS = BINS / 2;
  localparam integer WORD_BITS = BIN_BITS - 1;
  localparam [WORD_BITS:0] WORD_COUNT = WORDS[WORD_BITS:0];
  localparam [WORD_BITS:0] ONE_WORD = 1;

  // Read, then modify
  reg                     r_valid_reg;
  reg  [    BIN_BITS-1:0] r_bin_reg;
  reg                     r_host_reg;
  reg                     m_valid_reg;
  reg  [    BIN_BITS-1:0] m_bin_reg;
  reg                     m_host_reg;
  reg  [  WORD_WIDTH-1:0] m_word_reg;
  reg                     m_match_1_reg;
  reg                     m_match_2_reg;
  reg                     m_match_3_reg;
  wire [ VALUE_WIDTH-1:0] m_stored;
  wire [ VALUE_WIDTH-1:0] m_current;
  wire                    m_full;
  wire [ VALUE_WIDTH-1:0] m_next;

  // Results of the last three hits, the first one being written
  reg                     w1_valid_reg;
  reg  [    BIN_BITS-1:0] w1_bin_reg;
  reg  [ VALUE_WIDTH-1:0] w1_value_reg;
  reg                     w2_valid_reg;
  reg  [    BIN_BITS-1:0] w2_bin_reg;
  reg  [ VALUE_WIDTH-1:0] w2_value_reg;
  reg  [ VALUE_WIDTH-1:0] w3_value_reg;

  // RAM ports
  wire                    ram_wr_en;
  wire [   WORD_BITS-1:0] ram_wr_addr;
  wire [  WORD_WIDTH-1:0] ram_wr_data;
  wire [  WORD_WIDTH-1:0] ram_wr_mask;
  wire                    ram_rd_en;
  wire [   WORD_BITS-1:0] ram_rd_addr;
  wire [  WORD_WIDTH-1:0] ram_rd_data;

  // Clear engine
  reg  [     WORD_BITS:0] clear_left_reg;
  reg  [     WORD_BITS:0] clear_left_next;
  wire                    clearing_next;
  wire [     WORD_BITS:0] clear_word_next;

  // Write port, registered so that no logic sits before the macro pins
  reg                     write_enable_reg;
  reg  [   WORD_BITS-1:0] write_address_reg;
  reg  [ VALUE_WIDTH-1:0] write_value_reg;
  reg                     write_high_mask_reg;
  reg                     write_low_mask_reg;

  // Read the word of the bin; a host read comes only while no hit is in flight
  assign ram_rd_en   = hit_valid || read_request;
  assign ram_rd_addr = hit_valid ? hit_bin[BIN_BITS-1:1] : read_bin[BIN_BITS-1:1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid_reg <= 1'b0;
      r_host_reg  <= 1'b0;
    end else begin
      r_valid_reg <= hit_valid;
      r_host_reg  <= read_request && !hit_valid;
    end
  end

  always @(posedge clk) begin
    r_bin_reg <= hit_valid ? hit_bin : read_bin;
  end

  // Register the read word, and match the bin against the three results that
  // will be ahead of it and not yet in the RAM it read
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid_reg <= 1'b0;
      m_host_reg  <= 1'b0;
    end else begin
      m_valid_reg <= r_valid_reg;
      m_host_reg  <= r_host_reg;
    end
  end

  always @(posedge clk) begin
    m_bin_reg     <= r_bin_reg;
    m_word_reg    <= ram_rd_data;
    m_match_1_reg <= m_valid_reg && (m_bin_reg == r_bin_reg);
    m_match_2_reg <= w1_valid_reg && (w1_bin_reg == r_bin_reg);
    m_match_3_reg <= w2_valid_reg && (w2_bin_reg == r_bin_reg);
  end

  // Take the newest value of the bin and count it up, stopping at the top
  assign m_stored  = m_bin_reg[0] ? m_word_reg[WORD_WIDTH-1:VALUE_WIDTH] : m_word_reg[VALUE_WIDTH-1:0];
  assign m_current = m_match_1_reg ? w1_value_reg :
                     m_match_2_reg ? w2_value_reg :
                     m_match_3_reg ? w3_value_reg : m_stored;
  assign m_full    = &m_current;
  assign m_next    = m_full ? m_current : m_current + {{(VALUE_WIDTH - 1) {1'b0}}, 1'b1};

  assign hit       = m_valid_reg && !m_full;
  assign saturated = m_valid_reg && m_full;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= m_valid_reg;
      w2_valid_reg <= w1_valid_reg;
    end
  end

  always @(posedge clk) begin
    w1_bin_reg   <= m_bin_reg;
    w1_value_reg <= m_next;
    w2_bin_reg   <= w1_bin_reg;
    w2_value_reg <= w1_value_reg;
    w3_value_reg <= w2_value_reg;
  end

  // Count the clear down from the last word. It starts on request and with
  // reset, where the extra count makes it last BINS / 2 clocks after reset.
  // The bank holds no hits while it runs.
  always @(*) begin
    if (!rst_n) begin
      clear_left_next = WORD_COUNT + ONE_WORD;
    end else if (clear_start) begin
      clear_left_next = WORD_COUNT;
    end else if (clear_left_reg != {(WORD_BITS + 1) {1'b0}}) begin
      clear_left_next = clear_left_reg - ONE_WORD;
    end else begin
      clear_left_next = clear_left_reg;
    end
  end

  always @(posedge clk) begin
    clear_left_reg <= clear_left_next;
  end

  assign clearing   = (clear_left_reg != {(WORD_BITS + 1) {1'b0}});
  assign clear_done = (clear_left_reg == ONE_WORD);

  // Load the write of the next clock: the hit's half word, or a whole cleared
  // word
  assign clearing_next   = (clear_left_next != {(WORD_BITS + 1) {1'b0}});
  assign clear_word_next = clear_left_next - ONE_WORD;

  always @(posedge clk) begin
    write_enable_reg    <= clearing_next || (rst_n && !flush && m_valid_reg);
    write_address_reg   <= clearing_next ? clear_word_next[WORD_BITS-1:0] : m_bin_reg[BIN_BITS-1:1];
    write_value_reg     <= clearing_next ? {VALUE_WIDTH{1'b0}} : m_next;
    write_high_mask_reg <= clearing_next || m_bin_reg[0];
    write_low_mask_reg  <= clearing_next || !m_bin_reg[0];
  end

  assign ram_wr_en   = write_enable_reg;
  assign ram_wr_addr = write_address_reg;
  assign ram_wr_data = {write_value_reg, write_value_reg};
  assign ram_wr_mask = {{VALUE_WIDTH{write_high_mask_reg}}, {VALUE_WIDTH{write_low_mask_reg}}};

  hl_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  assign read_done = m_host_reg;
  assign read_data = m_stored;
  assign busy = r_valid_reg || m_valid_reg || w1_valid_reg;

  wire unused_clear_word = clear_word_next[WORD_BITS];

endmodule
