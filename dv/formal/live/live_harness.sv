// Live-value table proof harness

module live_harness #(
  parameter int BINS = 8,
  parameter int WIDTH = 2,
  parameter int LOOKAHEAD = 1
) (
  input logic                    clk,
  input logic [$clog2(BINS)-1:0] lookup_bin,
  input logic                    read_enable,
  input logic                    read_both,
  input logic [$clog2(BINS)-1:0] read_bin,
  input logic                    write_enable,
  input logic [$clog2(BINS)-1:0] write_bin,
  input logic [WIDTH-1:0]        write_data,
  input logic                    clear_enable,
  input logic [$clog2(BINS)-2:0] clear_pair,
  input logic [$clog2(BINS)-1:0] watch
);

  localparam int BIN_BITS = $clog2(BINS);

  logic [WIDTH-1:0] rd_data;
  logic             first_step = 1'b1;
  logic             rst_n;

  // Reset in the first step only
  assign rst_n = !first_step;

  hl_ram_count #(
    .BINS     (BINS),
    .WIDTH    (WIDTH),
    .LOOKAHEAD(LOOKAHEAD)
  ) u_count (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_bin  (lookup_bin),
    .read_enable (read_enable),
    .read_both   (read_both),
    .read_bin    (read_bin),
    .write_enable(write_enable),
    .write_bin   (write_bin),
    .write_data  (write_data),
    .clear_enable(clear_enable),
    .clear_pair  (clear_pair),
    .rd_data     (rd_data)
  );

  // Hold the watched bin from the first step
  logic [BIN_BITS-1:0] watch_reg;
  logic [BIN_BITS-1:0] lookup_reg;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
    watch_reg  <= watch;
    lookup_reg <= lookup_bin;
  end

  // Use the wrapper as the bank and the calibration histogram do: a read of
  // both copies has the port to itself, a clear takes the clock alone, and
  // with the lookahead a single read comes for the bin looked up a clock
  // before, and a read of both copies looks up its own bin
  always_comb begin
    if (!first_step) begin
      assume (watch == watch_reg);
    end
    if (read_enable && read_both) begin
      assume (!write_enable && !clear_enable);
    end
    if (clear_enable) begin
      assume (!read_enable && !write_enable);
    end
    if (LOOKAHEAD != 0 && read_enable && !read_both) begin
      assume (!first_step && read_bin == lookup_reg);
    end
    if (LOOKAHEAD != 0 && read_enable && read_both) begin
      assume (lookup_bin == read_bin);
    end
  end

  // Shadow of the watched bin: written yet, the copy written last at the
  // copies' own ports, and the value
  logic             written_reg = 1'b0;
  logic             copy_reg;
  logic [WIDTH-1:0] value_reg;
  logic             expect_valid_reg = 1'b0;
  logic [WIDTH-1:0] expect_value_reg;

  always_ff @(posedge clk) begin
    if (u_count.copy_0_write && u_count.copy_0_addr == watch) begin
      written_reg <= 1'b1;
      copy_reg    <= 1'b0;
      value_reg   <= clear_enable ? '0 : write_data;
    end else if (u_count.copy_1_write && u_count.copy_1_addr == watch) begin
      written_reg <= 1'b1;
      copy_reg    <= 1'b1;
      value_reg   <= clear_enable ? '0 : write_data;
    end
    expect_valid_reg <= written_reg && read_enable && read_bin == watch;
    expect_value_reg <= value_reg;
  end

  // The table names the copy that took the bin's last write, a read returns
  // that write, and a write never lands in both copies
  always_comb begin
    if (!first_step) begin
      if (written_reg) begin
        assert (u_count.live_reg[watch] == copy_reg);
      end
      if (expect_valid_reg) begin
        assert (rd_data == expect_value_reg);
      end
      if (!clear_enable) begin
        assert (!(u_count.copy_0_write && u_count.copy_1_write));
      end
    end
  end

endmodule
