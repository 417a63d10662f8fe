// Histogram bin proof harness

module bin_harness #(
  parameter int BINS = 8,
  parameter int VALUE_WIDTH = 2
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        flush,
  input logic                        clear_start,
  input logic                        hit_valid,
  input logic [$clog2(BINS)-1:0]     hit_bin,
  input logic                        read_request,
  input logic [$clog2(BINS)-1:0]     read_bin,
  input logic [$clog2(BINS)-1:0]     watch
);

  localparam int BIN_BITS = $clog2(BINS);
  localparam logic [VALUE_WIDTH-1:0] TOP = '1;

  logic                   read_done;
  logic [VALUE_WIDTH-1:0] read_data;
  logic                   hit;
  logic                   saturated;
  logic                   clearing;
  logic                   clear_done;
  logic                   busy;

  hl_hst_rmw #(
    .BINS       (BINS),
    .VALUE_WIDTH(VALUE_WIDTH)
  ) u_rmw (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .clear_start (clear_start),
    .hit_valid   (hit_valid),
    .hit_bin     (hit_bin),
    .read_request(read_request),
    .read_bin    (read_bin),
    .read_done   (read_done),
    .read_data   (read_data),
    .hit         (hit),
    .saturated   (saturated),
    .clearing    (clearing),
    .clear_done  (clear_done),
    .busy        (busy)
  );

  // Reset in the first step only, and hold the watched bin
  logic                first_step = 1'b1;
  logic [BIN_BITS-1:0] watch_reg;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
    watch_reg <= watch;
  end

  // Drive the unit as the bank does: no hit while it clears, a host read only
  // with nothing in flight and no hit until it returns, and a clear command
  // only when idle. The soft reset (flush) may come at any time and always
  // starts a clear.
  always_comb begin
    assume (rst_n == !first_step);
    if (!first_step) begin
      assume (watch == watch_reg);
    end
    if (flush) begin
      assume (clear_start);
    end
    if (clear_start && !flush) begin
      assume (!busy && !clearing && !hit_valid && !read_request && !u_rmw.r_host_reg);
    end
    if (clearing) begin
      assume (!hit_valid && !read_request);
    end
    if (read_request) begin
      assume (!busy && !hit_valid);
    end
    if (u_rmw.r_host_reg) begin
      assume (!hit_valid);
    end
  end

  // Follow the counting RAM at its ports: the last write of the watched bin,
  // and the lookup that a read of the next clock relies on
  logic                   lookup_valid_reg = 1'b0;
  logic [BIN_BITS-1:0]    lookup_reg;
  logic                   ram_written_reg = 1'b0;
  logic [VALUE_WIDTH-1:0] ram_value_reg;
  logic                   ram_expect_reg = 1'b0;
  logic [VALUE_WIDTH-1:0] ram_expect_value_reg;

  always_ff @(posedge clk) begin
    lookup_valid_reg <= rst_n;
    lookup_reg       <= u_rmw.u_ram.lookup_bin;
    if (u_rmw.u_ram.copy_0_write && u_rmw.u_ram.copy_0_addr == watch) begin
      ram_written_reg <= 1'b1;
      ram_value_reg   <= u_rmw.u_ram.copy_wr_data;
    end else if (u_rmw.u_ram.copy_1_write && u_rmw.u_ram.copy_1_addr == watch) begin
      ram_written_reg <= 1'b1;
      ram_value_reg   <= u_rmw.u_ram.copy_wr_data;
    end
    ram_expect_reg       <= ram_written_reg && u_rmw.u_ram.read_enable && u_rmw.u_ram.read_bin == watch;
    ram_expect_value_reg <= ram_value_reg;
  end

  // The RAM keeps its rules: a read of both copies and a clear each have the
  // clock to themselves, and a single read comes for the bin looked up a
  // clock before. The lookup names the copy that the table names for the
  // read, the copy that the table names holds the watched bin's last write,
  // and a read of it returns that write.
  always_comb begin
    if (!first_step) begin
      if (u_rmw.u_ram.read_enable && u_rmw.u_ram.read_both) begin
        assert (!u_rmw.u_ram.write_enable && !u_rmw.u_ram.clear_enable);
        assert (u_rmw.u_ram.lookup_bin == u_rmw.u_ram.read_bin);
      end
      if (u_rmw.u_ram.clear_enable) begin
        assert (!u_rmw.u_ram.read_enable && !u_rmw.u_ram.write_enable);
      end
      if (u_rmw.u_ram.read_enable && !u_rmw.u_ram.read_both) begin
        assert (lookup_valid_reg && u_rmw.u_ram.read_bin == lookup_reg);
      end
      if (ram_expect_reg) begin
        assert (u_rmw.u_ram.rd_data == ram_expect_value_reg);
      end
      if (u_rmw.u_ram.read_enable && !u_rmw.u_ram.read_both) begin
        assert (u_rmw.u_ram.g_lookahead.lookup_copy_reg == u_rmw.u_ram.live_reg[u_rmw.u_ram.read_bin]);
      end
      if (ram_written_reg) begin
        assert ((u_rmw.u_ram.live_reg[watch] ? u_rmw.u_ram.u_copy_1.g_flops.memory[watch]
                                             : u_rmw.u_ram.u_copy_0.g_flops.memory[watch]) == ram_value_reg);
      end
    end
  end

  // Count the hits of the watched bin since the last clear, stopping at the top
  logic                   watched;
  logic [VALUE_WIDTH-1:0] count_reg;
  logic [VALUE_WIDTH-1:0] count_next;
  logic [3:0]             expect_valid_reg;
  logic [VALUE_WIDTH-1:0] expect_0_reg;
  logic [VALUE_WIDTH-1:0] expect_1_reg;
  logic [VALUE_WIDTH-1:0] expect_2_reg;
  logic [VALUE_WIDTH-1:0] expect_3_reg;

  assign watched = hit_valid && (hit_bin == watch);
  assign count_next = (count_reg == TOP) ? count_reg : count_reg + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || clear_start) begin
      count_reg <= '0;
      expect_valid_reg <= '0;
    end else begin
      if (watched) begin
        count_reg <= count_next;
      end
      expect_valid_reg <= {expect_valid_reg[2:0], watched};
      expect_0_reg <= count_next;
      expect_1_reg <= expect_0_reg;
      expect_2_reg <= expect_1_reg;
      expect_3_reg <= expect_2_reg;
    end
  end

  // Each bin count equals its hits. Every write of the watched bin carries
  // its count so far, forwarding included, and a read of it returns the count.
  always_comb begin
    if (rst_n) begin
      if (expect_valid_reg[3]) begin
        assert (u_rmw.w1_valid_reg && u_rmw.w1_bin_reg == watch && u_rmw.w1_value_reg == expect_3_reg);
      end
      if (u_rmw.w1_valid_reg && u_rmw.w1_bin_reg == watch) begin
        assert (expect_valid_reg[3]);
      end
      if (read_done && u_rmw.m_bin_reg == watch) begin
        assert (read_data == count_reg);
      end
    end
  end

  // Check the all-ones flags of the low parts of the values that a count can
  // start from, where the value may be taken
  localparam int PARTS = (VALUE_WIDTH % 4 == 0) ? 4 : 2;
  localparam int PART_WIDTH = VALUE_WIDTH / PARTS;
  logic w3_taken_reg = 1'b0;

  function automatic logic [PARTS-2:0] ones_of(input logic [VALUE_WIDTH-1:0] value);
    logic [VALUE_WIDTH-1:0] mask;
    for (int part = 0; part < PARTS - 1; part++) begin
      mask = (VALUE_WIDTH'(1) << ((part + 1) * PART_WIDTH)) - VALUE_WIDTH'(1);
      ones_of[part] = ((value & mask) == mask);
    end
  endfunction

  always_ff @(posedge clk) begin
    w3_taken_reg <= rst_n && u_rmw.w2_valid_reg;
  end

  always_comb begin
    if (!first_step) begin
      assert (u_rmw.m_ones_reg == ones_of(u_rmw.m_value_reg));
      if (u_rmw.w1_valid_reg) begin
        assert (u_rmw.w1_ones_reg == ones_of(u_rmw.w1_value_reg));
      end
      if (u_rmw.w2_valid_reg) begin
        assert (u_rmw.w2_ones_reg == ones_of(u_rmw.w2_value_reg));
      end
      if (w3_taken_reg) begin
        assert (u_rmw.w3_ones_reg == ones_of(u_rmw.w3_value_reg));
      end
    end
  end

  // Strengthen the induction: the value of the watched bin's last finished
  // write-back, the progress of the clear, and the count against the hits in
  // flight
  localparam int PAIRS = BINS / 2;
  logic [VALUE_WIDTH-1:0] stored_reg;
  logic [2:0]             flight;
  logic [VALUE_WIDTH+2:0] flight_sum;
  logic [VALUE_WIDTH-1:0] flight_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || clear_start) begin
      stored_reg <= '0;
    end else if (expect_valid_reg[3]) begin
      stored_reg <= expect_3_reg;
    end
  end

  assign flight = 3'(expect_valid_reg[0]) + 3'(expect_valid_reg[1]) + 3'(expect_valid_reg[2]) +
                  3'(expect_valid_reg[3]);
  assign flight_sum = (VALUE_WIDTH + 3)'(stored_reg) + (VALUE_WIDTH + 3)'(flight);
  assign flight_count = (flight_sum > (VALUE_WIDTH + 3)'(TOP)) ? TOP : flight_sum[VALUE_WIDTH-1:0];

  always_comb begin
    if (!first_step) begin
      assert (u_rmw.clear_left_reg <= PAIRS + 1);
      assert (count_reg == flight_count);
      if (u_rmw.clearing) begin
        assert (count_reg == '0 && stored_reg == '0 && expect_valid_reg == '0);
        if (u_rmw.clear_left_reg <= PAIRS && (watch >> 1) >= u_rmw.clear_left_reg) begin
          assert (ram_written_reg && ram_value_reg == '0);
        end
      end else begin
        assert (ram_written_reg && ram_value_reg == stored_reg);
      end
    end
  end

endmodule
