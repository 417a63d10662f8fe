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

  // Difference, low half
  reg                     d_valid_reg;
  reg                     d_no_start_reg;
  reg                     d_tainted_reg;
  reg  [        HALF-1:0] d_low_reg;
  reg                     d_borrow_reg;
  reg  [        HALF-1:0] d_stop_high_reg;
  reg  [        HALF-1:0] d_start_high_reg;
  wire [          HALF:0] d_low;

  // Difference, high half, and offset, low half
  reg                     e_valid_reg;
  reg                     e_no_start_reg;
  reg                     e_tainted_reg;
  reg  [        HALF-1:0] e_high_reg;
  reg  [        HALF-1:0] e_low_reg;
  reg                     e_borrow_reg;
  wire [          HALF:0] e_low;

  // Offset, high half
  reg                     f_valid_reg;
  reg                     f_no_start_reg;
  reg                     f_tainted_reg;
  reg                     f_negative_reg;
  reg  [  TIME_WIDTH-1:0] f_value_reg;
  wire [          HALF:0] f_high;

  // Shift and range
  reg                     q_valid_reg;
  reg                     q_no_start_reg;
  reg                     q_tainted_reg;
  reg                     q_negative_reg;
  reg                     q_over_reg;
  reg  [    BIN_BITS-1:0] q_bin_reg;
  wire [  TIME_WIDTH-1:0] q_value;
  wire                    q_hit;

  // Read-modify-write
  wire                    rmw_busy;

  // Take the 58-bit modular difference in two halves
  assign d_low = {1'b0, pair_stop[HALF-1:0]} - {1'b0, pair_start[HALF-1:0]};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= pair_valid;
    end
  end

  always @(posedge clk) begin
    d_no_start_reg   <= pair_no_start;
    d_tainted_reg    <= pair_tainted;
    d_low_reg        <= d_low[HALF-1:0];
    d_borrow_reg     <= d_low[HALF];
    d_stop_high_reg  <= pair_stop[TIME_WIDTH-1:HALF];
    d_start_high_reg <= pair_start[TIME_WIDTH-1:HALF];
  end

  // Finish the difference and subtract the offset's low half
  assign e_low = {1'b0, d_low_reg} - {1'b0, offset[HALF-1:0]};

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
    e_high_reg     <= d_stop_high_reg - d_start_high_reg - {{(HALF - 1) {1'b0}}, d_borrow_reg};
    e_low_reg      <= e_low[HALF-1:0];
    e_borrow_reg   <= e_low[HALF];
  end

  // Subtract the offset's high part; the extra top bit is the sign of e
  assign f_high = {1'b0, e_high_reg} -
                  {{(HALF + 1 - (OFFSET_WIDTH - HALF)) {1'b0}}, offset[OFFSET_WIDTH-1:HALF]} -
                  {{HALF{1'b0}}, e_borrow_reg};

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
    f_negative_reg <= f_high[HALF];
    f_value_reg    <= {f_high[HALF-1:0], e_low_reg};
  end

  // Shift to the bin width and check the range
  assign q_value = f_value_reg >> shift;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= f_valid_reg;
    end
  end

  always @(posedge clk) begin
    q_no_start_reg <= f_no_start_reg;
    q_tainted_reg  <= f_tainted_reg;
    q_negative_reg <= f_negative_reg;
    q_over_reg     <= |q_value[TIME_WIDTH-1:BIN_BITS];
    q_bin_reg      <= q_value[BIN_BITS-1:0];
  end

  // Sort the result; only a bin hit goes on to the RAM
  assign tainted   = q_valid_reg && q_tainted_reg;
  assign no_start  = q_valid_reg && !q_tainted_reg && q_no_start_reg;
  assign underflow = q_valid_reg && !q_tainted_reg && !q_no_start_reg && q_negative_reg;
  assign overflow  = q_valid_reg && !q_tainted_reg && !q_no_start_reg && !q_negative_reg && q_over_reg;
  assign q_hit     = q_valid_reg && !q_tainted_reg && !q_no_start_reg && !q_negative_reg && !q_over_reg;

  hl_hst_rmw #(
      .BINS(BINS)
  ) u_rmw (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .clear_start (clear_start),
      .hit_valid   (q_hit),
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

endmodule
