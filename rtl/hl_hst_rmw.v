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

  localparam integer PAIRS = BINS / 2;
  localparam integer PAIR_BITS = BIN_BITS - 1;
  localparam [PAIR_BITS:0] PAIR_COUNT = PAIRS[PAIR_BITS:0];
  localparam [PAIR_BITS:0] ONE_PAIR = 1;
  localparam integer PARTS = (VALUE_WIDTH % 4 == 0) ? 4 : 2;
  localparam integer PART_WIDTH = VALUE_WIDTH / PARTS;
  localparam [PART_WIDTH-1:0] PART_ONE = 1;

  // Lookup of the copy, a clock ahead of the RAM read
  reg                    l_valid_reg;
  reg  [   BIN_BITS-1:0] l_bin_reg;

  // Read, then modify
  reg                    r_valid_reg;
  reg  [   BIN_BITS-1:0] r_bin_reg;
  reg                    r_host_reg;
  reg                    m_valid_reg;
  reg  [   BIN_BITS-1:0] m_bin_reg;
  reg                    m_host_reg;
  reg  [VALUE_WIDTH-1:0] m_value_reg;
  reg                    m_match_1_reg;
  reg                    m_match_2_reg;
  reg                    m_match_3_reg;
  reg  [      PARTS-2:0] m_ones_reg;
  wire [VALUE_WIDTH-1:0] m_stored;
  wire [VALUE_WIDTH-1:0] m_current;
  wire [      PARTS-2:0] m_current_ones;
  wire                   m_full;
  wire [VALUE_WIDTH-1:0] m_next;
  wire [      PARTS-2:0] m_next_ones;
  wire [      PARTS-2:0] ram_rd_ones;

  // Results of the last three hits, the first one being written
  reg                    w1_valid_reg;
  reg  [   BIN_BITS-1:0] w1_bin_reg;
  reg  [VALUE_WIDTH-1:0] w1_value_reg;
  reg                    w2_valid_reg;
  reg  [   BIN_BITS-1:0] w2_bin_reg;
  reg  [VALUE_WIDTH-1:0] w2_value_reg;
  reg  [VALUE_WIDTH-1:0] w3_value_reg;
  reg  [      PARTS-2:0] w1_ones_reg;
  reg  [      PARTS-2:0] w2_ones_reg;
  reg  [      PARTS-2:0] w3_ones_reg;

  // RAM ports
  wire [   BIN_BITS-1:0] ram_lookup_bin;
  wire                   ram_read;
  wire                   ram_read_both;
  wire [   BIN_BITS-1:0] ram_read_bin;
  wire [VALUE_WIDTH-1:0] ram_rd_data;

  // Clear engine
  reg  [    PAIR_BITS:0] clear_left_reg;
  reg  [    PAIR_BITS:0] clear_left_next;
  wire                   clearing_next;
  wire [    PAIR_BITS:0] clear_pair_next;

  // Write port, registered so that only the copy choice sits before the macro pins
  reg                    write_enable_reg;
  reg  [   BIN_BITS-1:0] write_bin_reg;
  reg  [VALUE_WIDTH-1:0] write_value_reg;
  reg                    clear_enable_reg;
  reg  [  PAIR_BITS-1:0] clear_pair_reg;

  // Look up the copy of the hit's bin. The table lookup is a wide multiplexer,
  // so it takes a clock of its own and the RAM read follows in the next one.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      l_valid_reg <= 1'b0;
    end else begin
      l_valid_reg <= hit_valid;
    end
  end

  always @(posedge clk) begin
    l_bin_reg <= hit_bin;
  end

  // Read the bin. A host read comes only while no hit is in flight, so no
  // write-back competes with it and it reads both copies.
  assign ram_lookup_bin = hit_valid ? hit_bin : read_bin;
  assign ram_read       = l_valid_reg || read_request;
  assign ram_read_both  = !l_valid_reg;
  assign ram_read_bin   = l_valid_reg ? l_bin_reg : read_bin;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid_reg <= 1'b0;
      r_host_reg  <= 1'b0;
    end else begin
      r_valid_reg <= l_valid_reg;
      r_host_reg  <= read_request && !l_valid_reg;
    end
  end

  always @(posedge clk) begin
    r_bin_reg <= ram_read_bin;
  end

  // Register the read bin, and match the bin against the three results that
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

  // Flag the all-ones low parts of every value held for the count, so that
  // each part of the count carries in from a register and not from a chain
  // through the parts below.
  genvar part;
  generate
    for (part = 0; part < PARTS - 1; part = part + 1) begin : g_ones
      assign ram_rd_ones[part] = &ram_rd_data[(part+1)*PART_WIDTH-1:0];
      if ((part + 1) * PART_WIDTH > 1) begin : g_wide
        assign m_next_ones[part] = m_full || (&m_current[(part+1)*PART_WIDTH-1:1] && !m_current[0]);
      end else begin : g_bit
        assign m_next_ones[part] = m_full || !m_current[0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    m_bin_reg     <= r_bin_reg;
    m_value_reg   <= ram_rd_data;
    m_ones_reg    <= ram_rd_ones;
    m_match_1_reg <= m_valid_reg && (m_bin_reg == r_bin_reg);
    m_match_2_reg <= w1_valid_reg && (w1_bin_reg == r_bin_reg);
    m_match_3_reg <= w2_valid_reg && (w2_bin_reg == r_bin_reg);
  end

  // Take the newest value of the bin and count it up, stopping at the top
  assign m_stored = m_value_reg;
  assign m_current = m_match_1_reg ? w1_value_reg :
                     m_match_2_reg ? w2_value_reg :
                     m_match_3_reg ? w3_value_reg : m_stored;
  assign m_current_ones = m_match_1_reg ? w1_ones_reg :
                          m_match_2_reg ? w2_ones_reg :
                          m_match_3_reg ? w3_ones_reg : m_ones_reg;
  assign m_full = m_current_ones[PARTS-2] && (&m_current[VALUE_WIDTH-1:VALUE_WIDTH-PART_WIDTH]);

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_count
      wire carry;
      wire [PART_WIDTH-1:0] value;
      wire [PART_WIDTH-1:0] counted;

      if (part == 0) begin : g_first
        assign carry = 1'b1;
      end else begin : g_upper
        assign carry = m_current_ones[part-1];
      end

      assign value = m_current[part*PART_WIDTH+:PART_WIDTH];
      assign counted = carry ? value + PART_ONE : value;
      assign m_next[part*PART_WIDTH+:PART_WIDTH] = m_full ? value : counted;
    end
  endgenerate

  assign hit = m_valid_reg && !m_full;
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
    w1_ones_reg  <= m_next_ones;
    w2_ones_reg  <= w1_ones_reg;
    w3_ones_reg  <= w2_ones_reg;
  end

  // Count the clear down from the last pair of bins. It starts on request and
  // with reset, where the extra count makes it last BINS / 2 clocks after
  // reset. The bank holds no hits while it runs.
  always @(*) begin
    if (!rst_n) begin
      clear_left_next = PAIR_COUNT + ONE_PAIR;
    end else if (clear_start) begin
      clear_left_next = PAIR_COUNT;
    end else if (clear_left_reg != {(PAIR_BITS + 1) {1'b0}}) begin
      clear_left_next = clear_left_reg - ONE_PAIR;
    end else begin
      clear_left_next = clear_left_reg;
    end
  end

  always @(posedge clk) begin
    clear_left_reg <= clear_left_next;
  end

  assign clearing = (clear_left_reg != {(PAIR_BITS + 1) {1'b0}});
  assign clear_done = (clear_left_reg == ONE_PAIR);

  // Load the write of the next clock: the hit's bin, or a cleared pair of bins
  assign clearing_next = (clear_left_next != {(PAIR_BITS + 1) {1'b0}});
  assign clear_pair_next = clear_left_next - ONE_PAIR;

  always @(posedge clk) begin
    clear_enable_reg <= clearing_next;
    clear_pair_reg   <= clear_pair_next[PAIR_BITS-1:0];
    write_enable_reg <= !clearing_next && rst_n && !flush && m_valid_reg;
    write_bin_reg    <= m_bin_reg;
    write_value_reg  <= m_next;
  end

  hl_ram_count #(
      .BINS     (BINS),
      .WIDTH    (VALUE_WIDTH),
      .LOOKAHEAD(1)
  ) u_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_bin  (ram_lookup_bin),
      .read_enable (ram_read),
      .read_both   (ram_read_both),
      .read_bin    (ram_read_bin),
      .write_enable(write_enable_reg),
      .write_bin   (write_bin_reg),
      .write_data  (write_value_reg),
      .clear_enable(clear_enable_reg),
      .clear_pair  (clear_pair_reg),
      .rd_data     (ram_rd_data)
  );

  assign read_done = m_host_reg;
  assign read_data = m_stored;
  assign busy = l_valid_reg || r_valid_reg || m_valid_reg || w1_valid_reg;

  wire unused_clear_pair = clear_pair_next[PAIR_BITS];

endmodule
