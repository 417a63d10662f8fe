// Histogram bin checker

module hl_hst_bin_checker #(
  parameter int BIN_BITS = 14,
  parameter int VALUE_WIDTH = 32
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   flush,
  input logic                   clear_start,
  input logic                   clearing,
  input logic                   hit_enter,
  input logic [BIN_BITS-1:0]    hit_bin,
  input logic                   write_valid,
  input logic [BIN_BITS-1:0]    write_bin,
  input logic [VALUE_WIDTH-1:0] write_value,
  input logic                   read_done,
  input logic [BIN_BITS-1:0]    read_bin,
  input logic [VALUE_WIDTH-1:0] read_data
);

  localparam int BINS = 1 << BIN_BITS;
  localparam logic [VALUE_WIDTH-1:0] TOP = '1;

  // Shadow count of every bin, valid for the current clear generation only
  logic [VALUE_WIDTH-1:0] count_mem [BINS];
  int                     generation_mem [BINS];
  int                     generation_reg;
  logic [2:0]             expect_valid_reg;
  logic [2:0][BIN_BITS-1:0]    expect_bin_reg;
  logic [2:0][VALUE_WIDTH-1:0] expect_value_reg;
  logic [VALUE_WIDTH-1:0] hit_now;
  logic [VALUE_WIDTH-1:0] hit_next;
  logic [VALUE_WIDTH-1:0] read_now;

  function automatic logic [VALUE_WIDTH-1:0] shadow(input logic [BIN_BITS-1:0] bin);
    return (generation_mem[bin] == generation_reg) ? count_mem[bin] : '0;
  endfunction

  assign hit_now  = shadow(hit_bin);
  assign hit_next = (hit_now == TOP) ? hit_now : hit_now + 1'b1;
  assign read_now = shadow(read_bin);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || clear_start) begin
      generation_reg <= generation_reg + 1;
      expect_valid_reg <= '0;
    end else begin
      if (hit_enter) begin
        count_mem[hit_bin] <= hit_next;
        generation_mem[hit_bin] <= generation_reg;
      end
      expect_valid_reg <= {expect_valid_reg[1:0], hit_enter};
      expect_bin_reg[0] <= hit_bin;
      expect_value_reg[0] <= hit_next;
      for (int stage = 1; stage < 3; stage++) begin
        expect_bin_reg[stage] <= expect_bin_reg[stage-1];
        expect_value_reg[stage] <= expect_value_reg[stage-1];
      end
    end
  end

  // Each bin count equals its hits: every write carries the number of hits
  // of its bin so far, forwarding included, and a read returns it
  a_write_counts_hits: assert property (@(posedge clk) disable iff (!rst_n || flush)
    expect_valid_reg[2] |-> write_valid && write_bin == expect_bin_reg[2] && write_value == expect_value_reg[2])
  else $error("hl_hst_bin: bin %0d written as %0d after %0d hits", $sampled(write_bin), $sampled(write_value),
              $sampled(expect_value_reg[2]));

  a_write_only_hits: assert property (@(posedge clk) disable iff (!rst_n || flush)
    write_valid |-> expect_valid_reg[2])
  else $error("hl_hst_bin: bin %0d written without a hit", write_bin);

  a_read_counts_hits: assert property (@(posedge clk) disable iff (!rst_n || flush)
    read_done |-> read_data == read_now)
  else $error("hl_hst_bin: bin %0d read as %0d after %0d hits", $sampled(read_bin), $sampled(read_data),
              $sampled(read_now));

  // Nothing reaches the RAM while the bank clears
  a_no_hit_while_clearing: assert property (@(posedge clk) disable iff (!rst_n)
    clearing |-> !hit_enter && !write_valid)
  else $error("hl_hst_bin: a hit while the bank clears");

endmodule
