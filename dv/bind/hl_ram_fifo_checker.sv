// First-in first-out RAM wrapper checker

module hl_ram_fifo_checker #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 1024,
  parameter int GATHER = 4,
  parameter int LANES = 1,
  parameter int LEVEL_WIDTH = $clog2(DEPTH) + 1,
  parameter int LANE_COUNT_WIDTH = $clog2(LANES + 1),
  parameter int HEAD_COUNT_WIDTH = 3,
  parameter int GATHER_COUNT_WIDTH = 3,
  parameter int WORD_POINTER_WIDTH = 9
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          clear,
  input logic [LANE_COUNT_WIDTH-1:0]   push_count,
  input logic [LANES*WIDTH-1:0]        push_data,
  input logic [LANE_COUNT_WIDTH-1:0]   pop_count,
  input logic [LANES*WIDTH-1:0]        pop_data,
  input logic [LEVEL_WIDTH-1:0]        level,
  input logic [HEAD_COUNT_WIDTH-1:0]   head_count,
  input logic [HEAD_COUNT_WIDTH-1:0]   remaining,
  input logic [HEAD_COUNT_WIDTH-1:0]   source_count,
  input logic [GATHER_COUNT_WIDTH-1:0] gather_count,
  input logic                          hold_valid,
  input logic [WORD_POINTER_WIDTH-1:0] write_word,
  input logic [WORD_POINTER_WIDTH-1:0] read_word,
  input logic                          read_pending,
  input logic                          ram_read,
  input logic                          ram_write,
  input logic                          hold_to_head,
  input logic                          word_complete,
  input logic                          hold_leave
);

  localparam int HEAD = GATHER + 2 * LANES - 1;
  localparam int WORDS = DEPTH / GATHER;

  logic [WORD_POINTER_WIDTH-1:0] ram_words;
  int                            head_needed;
  int                            stored;

  assign ram_words = write_word - read_word;
  assign head_needed = (int'(level) < LANES) ? int'(level) : LANES;
  assign stored = int'(head_count) + int'(gather_count) +
      GATHER * (int'(hold_valid) + int'(ram_words) + int'(read_pending));

  // Contract of the user: pop only entries pushed before this clock, and
  // never hold more than the depth
  a_pop_stored: assert property (@(posedge clk) disable iff (!rst_n)
    pop_count <= LANES && int'(pop_count) <= int'(level))
    else $error("hl_ram_fifo: pop of %0d with %0d stored", pop_count, level);

  a_push_room: assert property (@(posedge clk) disable iff (!rst_n || clear)
    push_count <= LANES && int'(level) + int'(push_count) - int'(pop_count) <= DEPTH)
    else $error("hl_ram_fifo: push of %0d with %0d stored", push_count, level);

  // The head always holds the oldest entries that a pop can take
  a_head_ready: assert property (@(posedge clk) disable iff (!rst_n)
    int'(head_count) >= head_needed)
    else $error("hl_ram_fifo: head holds %0d of %0d stored", head_count, level);

  a_head_room: assert property (@(posedge clk) disable iff (!rst_n || clear)
    int'(remaining) + int'(source_count) <= HEAD)
    else $error("hl_ram_fifo: %0d entries join a head of %0d", source_count, remaining);

  a_stored: assert property (@(posedge clk) disable iff (!rst_n)
    stored == int'(level))
    else $error("hl_ram_fifo: %0d entries in the parts, level %0d", stored, level);

  // Port schedule: one access a clock, the read wins, and a held word waits
  // at most one clock
  a_one_access: assert property (@(posedge clk) disable iff (!rst_n)
    !(ram_read && ram_write))
    else $error("hl_ram_fifo: read and write in one clock");

  a_hold_room: assert property (@(posedge clk) disable iff (!rst_n || clear)
    word_complete && hold_valid |-> hold_leave)
    else $error("hl_ram_fifo: completed word with the holding register full");

  a_hold_wait: assert property (@(posedge clk) disable iff (!rst_n || clear)
    hold_valid && !hold_leave |=> hold_leave)
    else $error("hl_ram_fifo: held word waits a second clock");

  a_read_stored: assert property (@(posedge clk) disable iff (!rst_n)
    ram_read |-> ram_words != '0)
    else $error("hl_ram_fifo: read of an empty RAM");

  a_write_room: assert property (@(posedge clk) disable iff (!rst_n)
    ram_words <= WORDS && (!ram_write || ram_words < WORDS))
    else $error("hl_ram_fifo: write into a full RAM");

  a_bypass_order: assert property (@(posedge clk) disable iff (!rst_n)
    hold_to_head |-> ram_words == '0 && !read_pending)
    else $error("hl_ram_fifo: held word skips an older word in the RAM");

  // Delivery: every pushed entry leaves once, in push order, in the clock after its pop
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] expected_reg[LANES];
  logic [LANE_COUNT_WIDTH-1:0] check_count_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      model.delete();
      check_count_reg <= '0;
    end else begin
      check_count_reg <= pop_count;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < int'(pop_count) && model.size() != 0) begin
          expected_reg[lane] <= model.pop_front();
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < int'(push_count)) begin
          model.push_back(push_data[lane*WIDTH+:WIDTH]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < int'(check_count_reg) && pop_data[lane*WIDTH+:WIDTH] !== expected_reg[lane]) begin
          $error("hl_ram_fifo: lane %0d delivers %h, expected %h", lane, pop_data[lane*WIDTH+:WIDTH],
                 expected_reg[lane]);
        end
      end
    end
  end

endmodule

bind hl_ram_fifo hl_ram_fifo_checker #(
  .WIDTH             (WIDTH),
  .DEPTH             (DEPTH),
  .GATHER            (GATHER),
  .LANES             (LANES),
  .LEVEL_WIDTH       (LEVEL_WIDTH),
  .LANE_COUNT_WIDTH  (LANE_COUNT_WIDTH),
  .HEAD_COUNT_WIDTH  (HEAD_COUNT_WIDTH),
  .GATHER_COUNT_WIDTH(GATHER_COUNT_WIDTH),
  .WORD_POINTER_WIDTH(WORD_POINTER_WIDTH)
) u_hl_ram_fifo_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .clear        (clear),
  .push_count   (push_count),
  .push_data    (push_data),
  .pop_count    (pop_count),
  .pop_data     (pop_data),
  .level        (level),
  .head_count   (head_count_reg),
  .remaining    (remaining),
  .source_count (source_count),
  .gather_count (gather_count_reg),
  .hold_valid   (hold_valid_reg),
  .write_word   (write_word_reg),
  .read_word    (read_word_reg),
  .read_pending (read_pending_reg),
  .ram_read     (ram_read),
  .ram_write    (ram_write),
  .hold_to_head (hold_to_head),
  .word_complete(word_complete),
  .hold_leave   (hold_leave)
);
