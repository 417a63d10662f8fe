// Counting RAM wrapper

module hl_ram_count #(
    parameter integer BINS = 16384,
    parameter integer WIDTH = 32,
    parameter integer LOOKAHEAD = 1,
    parameter integer BIN_BITS = $clog2(BINS)
) (
    input                 clk,
    input                 rst_n,
    input  [BIN_BITS-1:0] lookup_bin,
    input                 read_enable,
    input                 read_both,
    input  [BIN_BITS-1:0] read_bin,
    input                 write_enable,
    input  [BIN_BITS-1:0] write_bin,
    input  [   WIDTH-1:0] write_data,
    input                 clear_enable,
    input  [BIN_BITS-2:0] clear_pair,
    output [   WIDTH-1:0] rd_data
);

  localparam COPY_0 = 1'b0;
  localparam COPY_1 = 1'b1;
  localparam integer SPAN = 1 << BIN_BITS;

  // Live-value table, one bit per bin naming the copy with its latest value.
  // It is read and written in every clock, so it stays in flip-flops at every
  // size, 16,384 bits in a bank, as the one exception to the 4,096-bit limit.
  reg  [    BINS-1:0] live_reg;
  wire [    SPAN-1:0] live_span;

  wire                read_copy;
  wire                read_select;
  wire                write_copy;

  wire                copy_0_write;
  wire                copy_0_enable;
  wire [BIN_BITS-1:0] copy_0_addr;
  wire [   WIDTH-1:0] copy_0_rd_data;
  wire                copy_1_write;
  wire                copy_1_enable;
  wire [BIN_BITS-1:0] copy_1_addr;
  wire [   WIDTH-1:0] copy_1_rd_data;
  wire [   WIDTH-1:0] copy_wr_data;

  // Read the table over the whole address span, so that no lookup passes its end
  generate
    if (SPAN > BINS) begin : g_pad
      assign live_span = {{(SPAN - BINS) {COPY_0}}, live_reg};
    end else begin : g_full
      assign live_span = live_reg;
    end
  endgenerate

  // Pick the copies. A read takes the copy that holds its bin, and a write
  // in the same clock goes to the other one, whichever bin it is for.
  generate
    if (LOOKAHEAD != 0) begin : g_lookahead

      wire lookup_copy_next;
      reg  lookup_copy_reg;

      // Look up the bin of the next clock's read. The table changes only at
      // the end of the clock, so this clock's write is bypassed into it.
      assign lookup_copy_next = (clear_enable && (clear_pair == lookup_bin[BIN_BITS-1:1])) ? lookup_bin[0] :
                                (!clear_enable && write_enable && (write_bin == lookup_bin)) ? write_copy :
                                live_span[lookup_bin];

      always @(posedge clk) begin
        lookup_copy_reg <= lookup_copy_next;
      end

      assign read_copy = lookup_copy_reg;

    end else begin : g_direct

      assign read_copy = live_span[read_bin];

      wire unused_lookup = ^lookup_bin;

    end
  endgenerate

  assign write_copy = read_enable ? !read_copy : COPY_0;

  // Drive the two ports; a clear writes one bin of the pair into each copy
  assign copy_0_write = clear_enable || (write_enable && (write_copy == COPY_0));
  assign copy_1_write = clear_enable || (write_enable && (write_copy == COPY_1));
  assign copy_0_enable = copy_0_write || (read_enable && (read_both || (read_copy == COPY_0)));
  assign copy_1_enable = copy_1_write || (read_enable && (read_both || (read_copy == COPY_1)));
  assign copy_0_addr = clear_enable ? {clear_pair, COPY_0} : copy_0_write ? write_bin : read_bin;
  assign copy_1_addr = clear_enable ? {clear_pair, COPY_1} : copy_1_write ? write_bin : read_bin;
  assign copy_wr_data = clear_enable ? {WIDTH{1'b0}} : write_data;

  hl_ram_1p #(
      .DEPTH(BINS),
      .WIDTH(WIDTH)
  ) u_copy_0 (
      .clk    (clk),
      .enable (copy_0_enable),
      .write  (copy_0_write),
      .addr   (copy_0_addr),
      .wr_data(copy_wr_data),
      .rd_data(copy_0_rd_data)
  );

  hl_ram_1p #(
      .DEPTH(BINS),
      .WIDTH(WIDTH)
  ) u_copy_1 (
      .clk    (clk),
      .enable (copy_1_enable),
      .write  (copy_1_write),
      .addr   (copy_1_addr),
      .wr_data(copy_wr_data),
      .rd_data(copy_1_rd_data)
  );

  // Name the copy written for each bin
  always @(posedge clk) begin
    if (clear_enable) begin
      live_reg[{clear_pair, COPY_0}] <= COPY_0;
      live_reg[{clear_pair, COPY_1}] <= COPY_1;
    end else if (write_enable) begin
      live_reg[write_bin] <= write_copy;
    end
  end

  // Return the copy read
  generate
    if (LOOKAHEAD != 0) begin : g_select_lookahead

      reg select_reg;
      reg both_read_reg;

      // A read of both copies is selected by the lookup made in its own
      // clock, which the caller points at the read bin. That lookup is the
      // lookup register in the next clock, so it is taken from there and
      // held from the clock after, and the table read stays off this path.
      always @(posedge clk) begin
        if (!rst_n) begin
          select_reg    <= COPY_0;
          both_read_reg <= 1'b0;
        end else begin
          both_read_reg <= read_enable && read_both;
          if ((read_enable && !read_both) || both_read_reg) begin
            select_reg <= read_copy;
          end
        end
      end

      assign read_select = both_read_reg ? read_copy : select_reg;

    end else begin : g_select_direct

      reg select_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          select_reg <= COPY_0;
        end else if (read_enable) begin
          select_reg <= read_copy;
        end
      end

      assign read_select = select_reg;

    end
  endgenerate

  assign rd_data = read_select ? copy_1_rd_data : copy_0_rd_data;

endmodule
