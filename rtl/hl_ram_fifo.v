// First-in first-out RAM wrapper

module hl_ram_fifo #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 1024,
    parameter integer GATHER = 4,
    parameter integer LANES = 1,
    parameter integer LEVEL_WIDTH = $clog2(DEPTH) + 1,
    parameter integer LANE_COUNT_WIDTH = $clog2(LANES + 1)
) (
    input                         clk,
    input                         rst_n,
    input                         clear,
    input  [LANE_COUNT_WIDTH-1:0] push_count,
    input  [     LANES*WIDTH-1:0] push_data,
    input  [LANE_COUNT_WIDTH-1:0] pop_count,
    output [     LANES*WIDTH-1:0] pop_data,
    output [     LEVEL_WIDTH-1:0] level
);

  // Sizes
  localparam integer WORD_WIDTH = GATHER * WIDTH;
  localparam integer WORDS = DEPTH / GATHER;
  localparam integer WORD_ADDR_WIDTH = $clog2(WORDS);
  localparam integer WORD_POINTER_WIDTH = WORD_ADDR_WIDTH + 1;
  localparam integer HEAD = GATHER + 2 * LANES - 1;
  localparam integer COMBINED = GATHER - 1 + LANES;
  localparam integer HEAD_COUNT_WIDTH = $clog2(HEAD + 1);
  localparam integer GATHER_COUNT_WIDTH = HEAD_COUNT_WIDTH;
  localparam integer SUM_WIDTH = HEAD_COUNT_WIDTH + 1;
  localparam [SUM_WIDTH-1:0] HEAD_FULL = HEAD[SUM_WIDTH-1:0];
  localparam [HEAD_COUNT_WIDTH-1:0] HEAD_WORD = GATHER[HEAD_COUNT_WIDTH-1:0];
  localparam [GATHER_COUNT_WIDTH-1:0] GATHER_WORD = GATHER[GATHER_COUNT_WIDTH-1:0];
  localparam [WORD_POINTER_WIDTH-1:0] WORD_ONE = 1;

  // Head, write side and RAM state
  reg     [             WIDTH-1:0] head_reg         [    0:HEAD-1];
  reg     [  HEAD_COUNT_WIDTH-1:0] head_count_reg;
  reg     [             WIDTH-1:0] gather_reg       [  0:GATHER-2];
  reg     [GATHER_COUNT_WIDTH-1:0] gather_count_reg;
  reg     [        WORD_WIDTH-1:0] hold_reg;
  reg                              hold_valid_reg;
  reg     [WORD_POINTER_WIDTH-1:0] write_word_reg;
  reg     [WORD_POINTER_WIDTH-1:0] read_word_reg;
  reg                              read_pending_reg;
  reg     [       LEVEL_WIDTH-1:0] level_reg;
  reg     [       LANES*WIDTH-1:0] pop_data_reg;

  // Next state
  reg     [             WIDTH-1:0] combined         [0:COMBINED-1];
  reg     [             WIDTH-1:0] source           [0:COMBINED-1];
  reg     [  HEAD_COUNT_WIDTH-1:0] source_count;
  reg     [             WIDTH-1:0] head_next        [    0:HEAD-1];
  wire    [  HEAD_COUNT_WIDTH-1:0] remaining;
  wire    [  HEAD_COUNT_WIDTH-1:0] in_flight;
  wire    [         SUM_WIDTH-1:0] remaining_sum;
  wire    [         SUM_WIDTH-1:0] read_room;
  wire    [         SUM_WIDTH-1:0] word_room;
  wire    [         SUM_WIDTH-1:0] combined_room;
  wire    [GATHER_COUNT_WIDTH-1:0] combined_count;
  wire                             ram_empty;
  wire                             older_empty;
  wire                             hold_to_head;
  wire                             bypass;
  wire                             ram_read;
  wire                             ram_write;
  wire                             hold_leave;
  wire                             word_complete;
  wire    [        WORD_WIDTH-1:0] word_in;
  wire    [        WORD_WIDTH-1:0] read_word;
  wire    [   WORD_ADDR_WIDTH-1:0] ram_address;

  integer                          slot;
  integer                          entry;
  integer                          start;

  // Join the gathered entries and the pushed ones
  assign combined_count = gather_count_reg + {{(GATHER_COUNT_WIDTH - LANE_COUNT_WIDTH) {1'b0}}, push_count};

  always @* begin
    for (entry = 0; entry < COMBINED; entry = entry + 1) begin
      combined[entry] = {WIDTH{1'b0}};
      for (start = 0; start < GATHER; start = start + 1) begin
        if (gather_count_reg == start[GATHER_COUNT_WIDTH-1:0]) begin
          if (entry < start) begin
            combined[entry] = gather_reg[entry];
          end else if (entry - start < LANES) begin
            combined[entry] = push_data[(entry-start)*WIDTH+:WIDTH];
          end
        end
      end
    end
  end

  // Decide the port. A read is taken while the head has room for its word
  // after this clock's pop and the word already on its way, and it wins the
  // port, so the head never runs dry. A held word is written in any other clock.
  assign remaining = head_count_reg - {{(HEAD_COUNT_WIDTH - LANE_COUNT_WIDTH) {1'b0}}, pop_count};
  assign in_flight = read_pending_reg ? HEAD_WORD : {HEAD_COUNT_WIDTH{1'b0}};
  assign ram_empty = (write_word_reg == read_word_reg);
  assign older_empty = ram_empty && !read_pending_reg;
  assign remaining_sum = {1'b0, remaining};
  assign word_room = remaining_sum + {1'b0, HEAD_WORD};
  assign read_room = word_room + {1'b0, in_flight};
  assign combined_room = remaining_sum + {1'b0, combined_count};
  assign ram_read = !ram_empty && (read_room <= HEAD_FULL);

  // Skip the RAM while it holds nothing older
  assign hold_to_head = older_empty && hold_valid_reg && (word_room <= HEAD_FULL);
  assign bypass = older_empty && !hold_valid_reg && (combined_room <= HEAD_FULL);

  assign ram_write = hold_valid_reg && !hold_to_head && !ram_read;
  assign hold_leave = hold_to_head || ram_write;
  assign word_complete = !bypass && (combined_count >= GATHER_WORD);

  // Pick the entries that join the head: the word read in the last clock,
  // then a held word, then the gathered and pushed entries
  always @* begin
    for (entry = 0; entry < COMBINED; entry = entry + 1) begin
      source[entry] = combined[entry];
      if (entry < GATHER) begin
        if (read_pending_reg) begin
          source[entry] = read_word[entry*WIDTH+:WIDTH];
        end else if (hold_to_head) begin
          source[entry] = hold_reg[entry*WIDTH+:WIDTH];
        end
      end
    end
    if (read_pending_reg || hold_to_head) begin
      source_count = HEAD_WORD;
    end else if (bypass) begin
      source_count = combined_count;
    end else begin
      source_count = {HEAD_COUNT_WIDTH{1'b0}};
    end
  end

  // Move the head up by the pop and append the new entries behind it
  always @* begin
    for (slot = 0; slot < HEAD; slot = slot + 1) begin
      head_next[slot] = {WIDTH{1'b0}};
      for (start = 0; start <= LANES; start = start + 1) begin
        if (pop_count == start[LANE_COUNT_WIDTH-1:0] && slot < remaining && slot + start < HEAD) begin
          head_next[slot] = head_reg[slot+start];
        end
      end
      for (start = 0; start < HEAD; start = start + 1) begin
        if (remaining == start[HEAD_COUNT_WIDTH-1:0] && slot >= start && slot - start < COMBINED) begin
          head_next[slot] = source[slot-start];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < HEAD; slot = slot + 1) begin
      head_reg[slot] <= head_next[slot];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_count_reg <= {HEAD_COUNT_WIDTH{1'b0}};
    end else begin
      head_count_reg <= remaining + source_count;
    end
  end

  // Keep the entries past a completed word for the next one
  always @(posedge clk) begin
    for (entry = 0; entry < GATHER - 1; entry = entry + 1) begin
      if (word_complete) begin
        if (entry + GATHER < COMBINED) begin
          gather_reg[entry] <= combined[entry+GATHER];
        end
      end else begin
        gather_reg[entry] <= combined[entry];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      gather_count_reg <= {GATHER_COUNT_WIDTH{1'b0}};
    end else if (bypass) begin
      gather_count_reg <= {GATHER_COUNT_WIDTH{1'b0}};
    end else if (word_complete) begin
      gather_count_reg <= combined_count - GATHER_WORD;
    end else begin
      gather_count_reg <= combined_count;
    end
  end

  // Hold a completed word until the port is free. Reads never fall in
  // consecutive clocks, and with GATHER at least twice LANES a word takes two
  // clocks to fill, so the held word leaves by the clock the next one completes.
  genvar lane;
  generate
    for (lane = 0; lane < GATHER; lane = lane + 1) begin : g_word_in
      assign word_in[lane*WIDTH+:WIDTH] = combined[lane];
    end
  endgenerate

  always @(posedge clk) begin
    if (word_complete) begin
      hold_reg <= word_in;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hold_valid_reg <= 1'b0;
    end else if (word_complete) begin
      hold_valid_reg <= 1'b1;
    end else if (hold_leave) begin
      hold_valid_reg <= 1'b0;
    end
  end

  // Word pointers and the read in flight
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_word_reg   <= {WORD_POINTER_WIDTH{1'b0}};
      read_word_reg    <= {WORD_POINTER_WIDTH{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (ram_write) begin
        write_word_reg <= write_word_reg + WORD_ONE;
      end
      if (ram_read) begin
        read_word_reg <= read_word_reg + WORD_ONE;
      end
      read_pending_reg <= ram_read;
    end
  end

  assign ram_address = ram_read ? read_word_reg[WORD_ADDR_WIDTH-1:0] : write_word_reg[WORD_ADDR_WIDTH-1:0];

  hl_ram_1p #(
      .DEPTH(WORDS),
      .WIDTH(WORD_WIDTH)
  ) u_ram (
      .clk    (clk),
      .enable (ram_read || ram_write),
      .write  (ram_write),
      .addr   (ram_address),
      .wr_data(hold_reg),
      .rd_data(read_word)
  );

  // Register the popped entries, oldest in lane 0
  always @(posedge clk) begin
    if (pop_count != {LANE_COUNT_WIDTH{1'b0}}) begin
      for (entry = 0; entry < LANES; entry = entry + 1) begin
        pop_data_reg[entry*WIDTH+:WIDTH] <= head_reg[entry];
      end
    end
  end

  // Count the entries pushed before this clock and not yet popped
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      level_reg <= {LEVEL_WIDTH{1'b0}};
    end else begin
      level_reg <= level_reg + {{(LEVEL_WIDTH - LANE_COUNT_WIDTH) {1'b0}}, push_count} -
          {{(LEVEL_WIDTH - LANE_COUNT_WIDTH) {1'b0}}, pop_count};
    end
  end

  assign pop_data = pop_data_reg;
  assign level = level_reg;

endmodule
