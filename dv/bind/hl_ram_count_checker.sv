// Counting RAM checker

module hl_ram_count_checker #(
  parameter int BINS = 16384,
  parameter int WIDTH = 32,
  parameter int BIN_BITS = $clog2(BINS)
) (
  input logic                clk,
  input logic                rst_n,
  input logic                read_enable,
  input logic                read_both,
  input logic [BIN_BITS-1:0] read_bin,
  input logic                write_enable,
  input logic [BIN_BITS-1:0] write_bin,
  input logic [WIDTH-1:0]    write_data,
  input logic                clear_enable,
  input logic [BIN_BITS-2:0] clear_pair,
  input logic [BINS-1:0]     live,
  input logic                copy_0_enable,
  input logic                copy_0_write,
  input logic [BIN_BITS-1:0] copy_0_addr,
  input logic                copy_1_enable,
  input logic                copy_1_write,
  input logic [BIN_BITS-1:0] copy_1_addr,
  input logic [WIDTH-1:0]    rd_data
);

  // Shadow of every bin, from the writes seen at the copies' ports: the copy
  // written last and the value. A bin counts once it has been written after
  // rst_n, because the checker starts from random values like the design.
  bit                 known_mem [BINS];
  bit                 copy_mem  [BINS];
  logic [WIDTH-1:0]   value_mem [BINS];

  logic               copy_0_read;
  logic               copy_1_read;
  logic               read_copy;
  logic               read_known;
  logic               read_single;
  logic               expect_valid_reg;
  logic [WIDTH-1:0]   expect_value_reg;
  logic [BIN_BITS-1:0] expect_bin_reg;
  logic [BIN_BITS-1:0] sweep_reg = '0;
  logic               sweep_known;

  assign copy_0_read = copy_0_enable && !copy_0_write;
  assign copy_1_read = copy_1_enable && !copy_1_write;
  assign read_copy   = copy_1_read;
  assign read_single = read_enable && !read_both;
  assign read_known  = read_enable && known_mem[read_bin];
  assign sweep_known = known_mem[sweep_reg];

  // Follow the writes at the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (known_mem[bin]) known_mem[bin] <= 1'b0;
    end else begin
      if (copy_0_write) begin
        known_mem[copy_0_addr] <= 1'b1;
        copy_mem[copy_0_addr]  <= 1'b0;
        value_mem[copy_0_addr] <= clear_enable ? '0 : write_data;
      end
      if (copy_1_write) begin
        known_mem[copy_1_addr] <= 1'b1;
        copy_mem[copy_1_addr]  <= 1'b1;
        value_mem[copy_1_addr] <= clear_enable ? '0 : write_data;
      end
    end
  end

  // Expect the value of the last write before the read, in the next clock
  always_ff @(posedge clk) begin
    expect_valid_reg <= rst_n && read_known;
    expect_value_reg <= value_mem[read_bin];
    expect_bin_reg   <= read_bin;
    sweep_reg        <= sweep_reg + 1'b1;
  end

  // Each copy has one port, so a read and a write of one clock use both copies
  a_read_one_copy: assert property (@(posedge clk) disable iff (!rst_n)
    read_single |-> (copy_0_read != copy_1_read) && ((copy_0_read ? copy_0_addr : copy_1_addr) == read_bin))
  else $error("hl_ram_count: read of bin %0d does not take exactly one copy", $sampled(read_bin));

  a_read_both_alone: assert property (@(posedge clk) disable iff (!rst_n)
    read_enable && read_both |-> copy_0_read && copy_1_read && !write_enable && !clear_enable)
  else $error("hl_ram_count: read of both copies with a write in its clock");

  a_write_lands: assert property (@(posedge clk) disable iff (!rst_n)
    write_enable && !clear_enable |-> (copy_0_write != copy_1_write) &&
                                      ((copy_0_write ? copy_0_addr : copy_1_addr) == write_bin))
  else $error("hl_ram_count: write of bin %0d does not take exactly one copy", $sampled(write_bin));

  a_clear_pair: assert property (@(posedge clk) disable iff (!rst_n)
    clear_enable |-> copy_0_write && copy_1_write && copy_0_addr == {clear_pair, 1'b0} &&
                     copy_1_addr == {clear_pair, 1'b1})
  else $error("hl_ram_count: clear of pair %0d does not write one bin into each copy", $sampled(clear_pair));

  // The table names the copy that holds the bin's last write
  a_table_names_last_write: assert property (@(posedge clk) disable iff (!rst_n)
    read_known |-> live[read_bin] == copy_mem[read_bin])
  else $error("hl_ram_count: table names copy %0d for bin %0d, last written into copy %0d", $sampled(live[read_bin]),
              $sampled(read_bin), $sampled(copy_mem[read_bin]));

  a_table_sweep: assert property (@(posedge clk) disable iff (!rst_n)
    sweep_known |-> live[sweep_reg] == copy_mem[sweep_reg])
  else $error("hl_ram_count: table names copy %0d for bin %0d, last written into copy %0d", $sampled(live[sweep_reg]),
              $sampled(sweep_reg), $sampled(copy_mem[sweep_reg]));

  a_read_takes_last_write: assert property (@(posedge clk) disable iff (!rst_n)
    read_known && read_single |-> read_copy == copy_mem[read_bin])
  else $error("hl_ram_count: bin %0d read from copy %0d, last written into copy %0d", $sampled(read_bin),
              $sampled(read_copy), $sampled(copy_mem[read_bin]));

  a_read_value: assert property (@(posedge clk) disable iff (!rst_n)
    expect_valid_reg |-> rd_data == expect_value_reg)
  else $error("hl_ram_count: bin %0d read as %0h, last written as %0h", $sampled(expect_bin_reg), $sampled(rd_data),
              $sampled(expect_value_reg));

endmodule
