// Loss count FIFO

`include "hl_defs.vh"

module hl_chq_count_fifo (
    input                             clk,
    input                             rst_n,
    input                             flush,
    input                             push,
    input                             merge,
    input  [`HL_LOSS_COUNT_WIDTH-1:0] run_count,
    input                             pop,
    output [`HL_LOSS_COUNT_WIDTH-1:0] head_count,
    output                            full,
    output                            empty,
    output                            busy
);

  localparam integer DEPTH = `HL_COUNT_FIFO_DEPTH;
  localparam integer POINTER_WIDTH = $clog2(DEPTH);
  localparam integer LEVEL_WIDTH = POINTER_WIDTH + 1;
  localparam integer WIDTH = `HL_LOSS_COUNT_WIDTH;
  localparam integer LOW_WIDTH = WIDTH / 2;
  localparam integer HIGH_WIDTH = WIDTH - LOW_WIDTH;
  localparam [LEVEL_WIDTH-1:0] LEVEL_FULL = DEPTH[LEVEL_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] LEVEL_ONE = 1;
  localparam [POINTER_WIDTH-1:0] POINTER_ONE = 1;

  reg     [        WIDTH-1:0] count_reg          [0:DEPTH-1];
  reg     [POINTER_WIDTH-1:0] write_pointer_reg;
  reg     [POINTER_WIDTH-1:0] read_pointer_reg;
  reg     [  LEVEL_WIDTH-1:0] level_reg;
  wire    [POINTER_WIDTH-1:0] newest_pointer;
  reg     [        WIDTH-1:0] newest_count_reg;

  reg                         merge_valid_reg;
  reg     [POINTER_WIDTH-1:0] merge_pointer_reg;
  reg     [      LOW_WIDTH:0] merge_low_reg;
  reg     [     HIGH_WIDTH:0] merge_high_reg;
  reg     [     HIGH_WIDTH:0] merge_high_carried_reg;
  wire    [     HIGH_WIDTH:0] merge_high_sum;
  wire    [        WIDTH-1:0] merged_count;

  integer                     index;

  assign newest_pointer = write_pointer_reg - POINTER_ONE;

  // Pointers and level
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      level_reg         <= {LEVEL_WIDTH{1'b0}};
    end else begin
      if (push) begin
        write_pointer_reg <= write_pointer_reg + POINTER_ONE;
      end
      if (pop) begin
        read_pointer_reg <= read_pointer_reg + POINTER_ONE;
      end
      if (push && !pop) begin
        level_reg <= level_reg + LEVEL_ONE;
      end else if (pop && !push) begin
        level_reg <= level_reg - LEVEL_ONE;
      end
    end
  end

  // Add a run to the newest count over two clocks. A pop cannot reach the
  // newest entry in that time, because a merge only happens while the FIFO is
  // full and the older entries leave one per clock at most.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      merge_valid_reg   <= 1'b0;
      merge_pointer_reg <= {POINTER_WIDTH{1'b0}};
    end else begin
      merge_valid_reg <= merge;
      if (merge) begin
        merge_pointer_reg <= newest_pointer;
      end
    end
  end

  // Add both halves in the first clock, the upper half with and without the
  // carry of the lower, so the second clock only picks and saturates
  always @(posedge clk) begin
    if (merge) begin
      merge_low_reg <= {1'b0, newest_count_reg[LOW_WIDTH-1:0]} + {1'b0, run_count[LOW_WIDTH-1:0]};
      merge_high_reg <= {1'b0, newest_count_reg[WIDTH-1:LOW_WIDTH]} + {1'b0, run_count[WIDTH-1:LOW_WIDTH]};
      merge_high_carried_reg <= {1'b0, newest_count_reg[WIDTH-1:LOW_WIDTH]} +
                                {1'b0, run_count[WIDTH-1:LOW_WIDTH]} + {{HIGH_WIDTH{1'b0}}, 1'b1};
    end
  end

  // Saturate on a carry out of the top
  assign merge_high_sum = merge_low_reg[LOW_WIDTH] ? merge_high_carried_reg : merge_high_reg;
  assign merged_count = merge_high_sum[HIGH_WIDTH] ? {WIDTH{1'b1}}
                        : {merge_high_sum[HIGH_WIDTH-1:0], merge_low_reg[LOW_WIDTH-1:0]};

  // Write pushed and merged counts
  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (push && (write_pointer_reg == index[POINTER_WIDTH-1:0])) begin
        count_reg[index] <= run_count;
      end else if (merge_valid_reg && (merge_pointer_reg == index[POINTER_WIDTH-1:0])) begin
        count_reg[index] <= merged_count;
      end
    end
  end

  // Copy the newest count, so a merge adds from a flop instead of through the
  // pointer decrement and the entry mux
  always @(posedge clk) begin
    if (push) begin
      newest_count_reg <= run_count;
    end else if (merge_valid_reg) begin
      newest_count_reg <= merged_count;
    end
  end

  assign head_count = count_reg[read_pointer_reg];
  assign full = (level_reg == LEVEL_FULL);
  assign empty = (level_reg == {LEVEL_WIDTH{1'b0}});
  assign busy = merge_valid_reg;

endmodule
