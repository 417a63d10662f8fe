// Bank bin pipeline and read-modify-write

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_bin #(
    parameter integer BINS = 16384,
    parameter integer BIN_BITS = $clog2(BINS)
) (
    input                                clk,
    input                                rst_n,
    input                                flush,
    input                                clear_start,
    input  [  `HL_HST_OFFSET_WIDTH-1:0]  offset,
    input  [   `HL_HST_SHIFT_WIDTH-1:0]  shift,
    input                                pair_valid,
    input  [        `HL_TIME_WIDTH-1:0]  pair_stop,
    input  [        `HL_TIME_WIDTH-1:0]  pair_start,
    input                                pair_no_start,
    input                                pair_tainted,
    input                                read_request,
    input  [              BIN_BITS-1:0]  read_bin,
    output                               read_done,
    output [     `HL_HST_BIN_WIDTH-1:0]  read_data,
    output                               hit,
    output                               underflow,
    output                               overflow,
    output                               saturated,
    output                               tainted,
    output                               no_start,
    output                               clearing,
    output                               clear_done,
    output                               busy
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer HALF = TIME_WIDTH / 2;
  localparam integer OFFSET_WIDTH = `HL_HST_OFFSET_WIDTH;
  localparam integer TOP_OFFSET_WIDTH = OFFSET_WIDTH - HALF;
  localparam integer PARTS = 4;

  // Difference by parts, each part apart
  reg                     d_valid_reg;
  reg                     d_no_start_reg;
  reg                     d_tainted_reg;
  reg  [  TIME_WIDTH-1:0] d_part_reg;
  reg  [       PARTS-2:0] d_below_reg;
  reg  [       PARTS-2:0] d_equal_reg;
  wire [  TIME_WIDTH-1:0] d_part;
  wire [       PARTS-2:0] d_below;
  wire [       PARTS-2:0] d_equal;

  // Difference borrows taken, and the offset's low half subtracted by parts
  reg                     e_valid_reg;
  reg                     e_no_start_reg;
  reg                     e_tainted_reg;
  reg  [  TIME_WIDTH-1:0] e_part_reg;
  reg  [             1:0] e_below_reg;
  reg                     e_equal_reg;
  wire [       PARTS-1:0] e_borrow;
  wire [  TIME_WIDTH-1:0] e_part;
  wire [             1:0] e_below;
  wire [             1:0] e_equal;

  // Offset's high part subtracted, and the offset borrows taken
  reg                     f_valid_reg;
  reg                     f_no_start_reg;
  reg                     f_tainted_reg;
  reg                     f_negative_reg;
  reg  [  TIME_WIDTH-1:0] f_value_reg;
  wire [       PARTS-1:1] f_borrow;
  wire [  TIME_WIDTH-1:0] f_value;
  wire [TOP_OFFSET_WIDTH-1:0] f_offset;
  wire                    f_top_zero;

  // Shift and range
  reg                     q_valid_reg;
  reg                     q_no_start_reg;
  reg                     q_tainted_reg;
  reg                     q_negative_reg;
  reg                     q_over_reg;
  reg  [    BIN_BITS-1:0] q_bin_reg;
  reg                     q_hit_reg;
  wire [  TIME_WIDTH-1:0] q_value;
  wire                    q_over;

  // Read-modify-write
  wire                    rmw_busy;

  // Take the 58-bit modular difference and then the offset by parts, each of
  // at most 15 bits. Each half is split in two parts. A part is subtracted
  // alone in one clock, and the borrows into the parts are found in the next
  // clock from each part's borrow and equality, because synthesis builds every
  // subtract as one ripple chain. The offset's low half is taken with the
  // difference borrows and its high part a clock later, as the halves are.
  generate
    genvar part;
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      localparam integer LSB = (part % 2) * (HALF / 2 + 1) + (part / 2) * HALF;
      localparam integer WIDTH = (part % 2 == 0) ? HALF / 2 + 1 : (part / 2 + 1) * HALF - LSB;

      // Subtract the start part from the stop part
      if (part < PARTS - 1) begin : g_borrowing

        wire [WIDTH:0] difference;

        assign difference = {1'b0, pair_stop[LSB+:WIDTH]} - {1'b0, pair_start[LSB+:WIDTH]};
        assign d_part[LSB+:WIDTH] = difference[WIDTH-1:0];
        assign d_below[part] = difference[WIDTH];
        assign d_equal[part] = (pair_stop[LSB+:WIDTH] == pair_start[LSB+:WIDTH]);

      end else begin : g_top

        assign d_part[LSB+:WIDTH] = pair_stop[LSB+:WIDTH] - pair_start[LSB+:WIDTH];

      end

      // Pass each difference borrow to the part above
      if (part == 0) begin : g_first
        assign e_borrow[part] = 1'b0;
      end else begin : g_next
        assign e_borrow[part] = d_below_reg[part-1] || (d_equal_reg[part-1] && e_borrow[part-1]);
      end

      if (part < 2) begin : g_low

        wire [WIDTH:0] remainder;

        // Take the difference borrow and subtract the offset part. A part of
        // zero that takes a borrow wraps to all ones, which never borrows.
        assign remainder = {1'b0, d_part_reg[LSB+:WIDTH]} - {1'b0, offset[LSB+:WIDTH]} -
                           {{WIDTH{1'b0}}, e_borrow[part]};
        assign e_part[LSB+:WIDTH] = remainder[WIDTH-1:0];
        assign e_below[part] = remainder[WIDTH] && !(e_borrow[part] && d_equal_reg[part]);
        assign e_equal[part] = (remainder[WIDTH-1:0] == {WIDTH{1'b0}});

      end else begin : g_high

        // Take the difference borrow
        assign e_part[LSB+:WIDTH] = d_part_reg[LSB+:WIDTH] - {{(WIDTH - 1) {1'b0}}, e_borrow[part]};

      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= pair_valid;
    end
  end

  always @(posedge clk) begin
    d_no_start_reg <= pair_no_start;
    d_tainted_reg  <= pair_tainted;
    d_part_reg     <= d_part;
    d_below_reg    <= d_below;
    d_equal_reg    <= d_equal;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    e_no_start_reg <= d_no_start_reg;
    e_tainted_reg  <= d_tainted_reg;
    e_part_reg     <= e_part;
    e_below_reg    <= e_below;
    e_equal_reg    <= e_equal[1];
  end

  // Take the offset borrows of the low half
  assign f_borrow[1] = e_below_reg[0];
  assign f_borrow[2] = e_below_reg[1] || (e_equal_reg && e_below_reg[0]);
  assign f_value[HALF-1:0] = {e_part_reg[HALF-1:HALF/2+1] - {{(HALF / 2 - 1) {1'b0}}, f_borrow[1]},
                              e_part_reg[HALF/2:0]};

  // Subtract the offset's high part from the third part. It borrows from the
  // top part only when the bits above the offset are all zero, which is
  // found apart from the subtract.
  assign f_offset = offset[OFFSET_WIDTH-1:HALF];
  assign f_top_zero = (e_part_reg[HALF+HALF/2:HALF+TOP_OFFSET_WIDTH] == {(HALF / 2 + 1 - TOP_OFFSET_WIDTH) {1'b0}});
  assign f_borrow[3] = f_top_zero && ((e_part_reg[HALF+TOP_OFFSET_WIDTH-1:HALF] < f_offset) ||
                                      ((e_part_reg[HALF+TOP_OFFSET_WIDTH-1:HALF] == f_offset) && f_borrow[2]));
  assign f_value[HALF+HALF/2:HALF] = e_part_reg[HALF+HALF/2:HALF] -
                                     {{(HALF / 2 + 1 - TOP_OFFSET_WIDTH) {1'b0}}, f_offset} -
                                     {{(HALF / 2) {1'b0}}, f_borrow[2]};
  assign f_value[TIME_WIDTH-1:HALF+HALF/2+1] = e_part_reg[TIME_WIDTH-1:HALF+HALF/2+1] -
                                               {{(TIME_WIDTH - HALF - HALF / 2 - 2) {1'b0}}, f_borrow[3]};

  // The value is negative when the top part borrows
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg;
    end
  end

  always @(posedge clk) begin
    f_no_start_reg <= e_no_start_reg;
    f_tainted_reg  <= e_tainted_reg;
    f_negative_reg <= f_borrow[3] && (e_part_reg[TIME_WIDTH-1:HALF+HALF/2+1] == {(TIME_WIDTH - HALF - HALF / 2 - 1) {1'b0}});
    f_value_reg    <= f_value;
  end

  // Shift to the bin width and check the range
  assign q_value = f_value_reg >> shift;
  assign q_over  = |q_value[TIME_WIDTH-1:BIN_BITS];

  // Sort a bin hit a clock ahead too, because it selects the bin of the table
  // lookup in the RAM stage, a wide multiplexer
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      q_valid_reg <= 1'b0;
      q_hit_reg   <= 1'b0;
    end else begin
      q_valid_reg <= f_valid_reg;
      q_hit_reg   <= f_valid_reg && !f_tainted_reg && !f_no_start_reg && !f_negative_reg && !q_over;
    end
  end

  always @(posedge clk) begin
    q_no_start_reg <= f_no_start_reg;
    q_tainted_reg  <= f_tainted_reg;
    q_negative_reg <= f_negative_reg;
    q_over_reg     <= q_over;
    q_bin_reg      <= q_value[BIN_BITS-1:0];
  end

  // Sort the result; only a bin hit goes on to the RAM
  assign tainted   = q_valid_reg && q_tainted_reg;
  assign no_start  = q_valid_reg && !q_tainted_reg && q_no_start_reg;
  assign underflow = q_valid_reg && !q_tainted_reg && !q_no_start_reg && q_negative_reg;
  assign overflow  = q_valid_reg && !q_tainted_reg && !q_no_start_reg && !q_negative_reg && q_over_reg;

  hl_hst_rmw #(
      .BINS(BINS)
  ) u_rmw (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .clear_start (clear_start),
      .hit_valid   (q_hit_reg),
      .hit_bin     (q_bin_reg),
      .read_request(read_request),
      .read_bin    (read_bin),
      .read_done   (read_done),
      .read_data   (read_data),
      .hit         (hit),
      .saturated   (saturated),
      .clearing    (clearing),
      .clear_done  (clear_done),
      .busy        (rmw_busy)
  );

  assign busy = d_valid_reg || e_valid_reg || f_valid_reg || q_valid_reg || rmw_busy;

  wire unused_low_equal = e_equal[0];

endmodule
