// Queue storage proof harness

module fifo_harness #(
    parameter int DEPTH = 16,
    parameter int GATHER = 4,
    parameter int LANES = 1,
    localparam int WIDTH = 6,
    localparam int LEVEL_WIDTH = $clog2(DEPTH) + 1,
    localparam int LANE_COUNT_WIDTH = $clog2(LANES + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic [LANE_COUNT_WIDTH-1:0] push_count,
    input logic [LANE_COUNT_WIDTH-1:0] pop_count
);

  localparam int HEAD = GATHER + 2 * LANES - 1;
  localparam int WORDS = DEPTH / GATHER;

  typedef logic [WIDTH-1:0] serial_t;

  logic    [ LANES*WIDTH-1:0] push_data;
  logic    [ LANES*WIDTH-1:0] pop_data;
  logic    [ LEVEL_WIDTH-1:0] level;

  serial_t                    pushed;
  serial_t                    popped;
  logic                       check_reg;
  logic    [LANE_COUNT_WIDTH-1:0] check_count_reg;
  serial_t                    check_serial_reg;

  hl_ram_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .GATHER(GATHER),
      .LANES (LANES)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_count(push_count),
      .push_data (push_data),
      .pop_count (pop_count),
      .pop_data  (pop_data),
      .level     (level)
  );

  // Reset in the first step only
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_step);
  end

  // Keep the contract: pop only what was pushed before this clock, push only into room
  always_comb begin
    assume (pop_count <= LANES);
    assume (push_count <= LANES);
    assume (LEVEL_WIDTH'(pop_count) <= level);
    assume (level + LEVEL_WIDTH'(push_count) - LEVEL_WIDTH'(pop_count) <= LEVEL_WIDTH'(DEPTH));
  end

  // Number every pushed entry
  for (genvar lane = 0; lane < LANES; lane++) begin : g_push
    assign push_data[lane*WIDTH+:WIDTH] = pushed + serial_t'(lane);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
      check_reg <= 1'b0;
    end else begin
      pushed <= pushed + serial_t'(push_count);
      popped <= clear ? pushed + serial_t'(push_count) : popped + serial_t'(pop_count);
      check_reg <= !clear && pop_count != '0;
      check_count_reg <= pop_count;
      check_serial_reg <= popped;
    end
  end

  // Every entry leaves once, in push order, in the clock after its pop
  always_comb begin
    if (!first_step && check_reg) begin
      assert (pop_data[0+:WIDTH] == check_serial_reg);
      for (int lane = 1; lane < LANES; lane++) begin
        if (check_count_reg > lane) assert (pop_data[lane*WIDTH+:WIDTH] == check_serial_reg + serial_t'(lane));
      end
    end
  end

  // Port schedule and holding: a held word waits at most one clock
  logic [$clog2(WORDS):0] ram_words;
  logic                   waited_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waited_reg <= 1'b0;
    end else begin
      waited_reg <= u_fifo.hold_valid_reg && !u_fifo.hold_leave;
    end
  end

  assign ram_words = u_fifo.write_word_reg - u_fifo.read_word_reg;

  always_comb begin
    if (!first_step) begin
      assert (!(u_fifo.ram_read && u_fifo.ram_write));
      assert (!(u_fifo.word_complete && u_fifo.hold_valid_reg && !u_fifo.hold_leave));
      assert (u_fifo.remaining + u_fifo.source_count <= HEAD);
      assert (ram_words <= WORDS);
      assert (!waited_reg || u_fifo.hold_leave);
      assert (!waited_reg || u_fifo.hold_valid_reg);
      assert (!(waited_reg && u_fifo.read_pending_reg && u_fifo.ram_read));
      assert (!(u_fifo.ram_write && ram_words == WORDS));
      assert (u_fifo.head_count_reg >= ((level < LANES) ? level : LANES));
      assert (level == u_fifo.head_count_reg + u_fifo.gather_count_reg +
              GATHER * (u_fifo.hold_valid_reg + ram_words + u_fifo.read_pending_reg));
    end
  end

  // Lemmas for induction: the head, the word in flight, the RAM words, the
  // held words and the gathered entries run on from the next one to pop
  localparam int WORD_ADDR_WIDTH = $clog2(WORDS);

  always_comb begin
    serial_t next;
    logic [WORD_ADDR_WIDTH-1:0] address;
    if (!first_step) begin
      assert (u_fifo.head_count_reg <= HEAD);
      assert (u_fifo.gather_count_reg < GATHER);
      assert (level <= DEPTH);
      assert (serial_t'(level) == pushed - popped);
      next = popped;
      for (int slot = 0; slot < HEAD; slot++) begin
        if (slot < u_fifo.head_count_reg) assert (u_fifo.head_reg[slot] == next + serial_t'(slot));
      end
      next = next + serial_t'(u_fifo.head_count_reg);
      if (u_fifo.read_pending_reg) begin
        for (int entry = 0; entry < GATHER; entry++) begin
          assert (u_fifo.read_word[entry*WIDTH+:WIDTH] == next + serial_t'(entry));
        end
        next = next + serial_t'(GATHER);
      end
      for (int word = 0; word < WORDS; word++) begin
        address = u_fifo.read_word_reg[WORD_ADDR_WIDTH-1:0] + WORD_ADDR_WIDTH'(word);
        if (word < ram_words) begin
          for (int entry = 0; entry < GATHER; entry++) begin
            assert (u_fifo.u_ram.g_flops.memory[address][entry*WIDTH+:WIDTH] ==
                    next + serial_t'(word * GATHER + entry));
          end
        end
      end
      next = next + serial_t'(ram_words * GATHER);
      if (u_fifo.hold_valid_reg) begin
        for (int entry = 0; entry < GATHER; entry++) begin
          assert (u_fifo.hold_reg[entry*WIDTH+:WIDTH] == next + serial_t'(entry));
        end
        next = next + serial_t'(GATHER);
      end
      for (int entry = 0; entry < GATHER - 1; entry++) begin
        if (entry < u_fifo.gather_count_reg) assert (u_fifo.gather_reg[entry] == next + serial_t'(entry));
      end
    end
  end

  // Reach the RAM path, the bypass of a held word and a contended port
`ifdef FIFO_COVER
  always_comb begin
    if (!first_step && !clear) begin
      cover (u_fifo.ram_write);
      cover (u_fifo.read_pending_reg && pop_count == LANE_COUNT_WIDTH'(LANES));
      cover (u_fifo.hold_to_head);
      cover (u_fifo.word_complete && u_fifo.hold_valid_reg);
      cover (u_fifo.ram_read && u_fifo.hold_valid_reg);
      cover (u_fifo.word_complete && u_fifo.ram_write);
    end
  end
`endif

endmodule
