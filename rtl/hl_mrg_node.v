// Merge tree node

`include "hl_defs.vh"

module hl_mrg_node (
    input                         clk,
    input                         rst_n,
    input                         flush,
    input                         s_a_valid,
    output                        s_a_ready,
    input  [  `HL_MREC_WIDTH-1:0] s_a_record,
    input  [`HL_SOURCE_WIDTH-1:0] s_a_source,
    input  [  `HL_TIME_WIDTH-1:0] s_a_time,
    input                         s_b_valid,
    output                        s_b_ready,
    input  [  `HL_MREC_WIDTH-1:0] s_b_record,
    input  [`HL_SOURCE_WIDTH-1:0] s_b_source,
    input  [  `HL_TIME_WIDTH-1:0] s_b_time,
    output                        m_valid,
    input                         m_ready,
    output [  `HL_MREC_WIDTH-1:0] m_record,
    output [`HL_SOURCE_WIDTH-1:0] m_source,
    output [  `HL_TIME_WIDTH-1:0] m_time
);

  localparam integer MREC_WIDTH = `HL_MREC_WIDTH;
  localparam integer SOURCE_WIDTH = `HL_SOURCE_WIDTH;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer KEY_WIDTH = TIME_WIDTH + SOURCE_WIDTH;
  localparam integer SIGN_WIDTH = KEY_WIDTH;
  localparam integer SIGN_PART_WIDTH = 16;
  localparam integer SIGN_LOW_PARTS = 3;
  localparam [1:0] COUNT_EMPTY = 2'd0;
  localparam [1:0] COUNT_ONE = 2'd1;
  localparam [1:0] COUNT_FULL = 2'd2;

  `include "hl_sign.vh"

  // Output FIFO: the head is always in head_record_reg, and the key registers
  // hold the head's key, or the watermark while the FIFO is empty.
  reg  [             1:0] count_reg;
  reg  [             1:0] count_next;
  reg  [  MREC_WIDTH-1:0] head_record_reg;
  reg  [  MREC_WIDTH-1:0] tail_record_reg;
  reg  [SOURCE_WIDTH-1:0] tail_source_reg;
  reg  [  TIME_WIDTH-1:0] key_time_reg;
  reg  [SOURCE_WIDTH-1:0] key_source_reg;

  wire [   KEY_WIDTH-1:0] a_key;
  wire [   KEY_WIDTH-1:0] b_key;
  wire                    a_first;
  wire                    b_ahead;

  wire                    space;
  wire                    pop_a;
  wire                    pop_b;
  wire                    push;
  wire                    take;
  wire                    hold;
  wire                    shift;
  wire [  MREC_WIDTH-1:0] select_record;
  wire [SOURCE_WIDTH-1:0] select_source;
  wire [  TIME_WIDTH-1:0] select_time;
  wire [  TIME_WIDTH-1:0] tail_time;

  // Take a first when {a_time, a_source} - {b_time, b_source} - 1 is negative.
  // The source sits below the time, so equal times fall to the source compare
  // with no equality test. Keys exactly 2^57 apart have no defined order and
  // may go either way. The low 48 key bits are compared in 16-bit parts,
  // because synthesis builds a compare as a ripple chain where it sees time to
  // spare, and the parts keep every such chain short.
  assign a_key = {s_a_time, s_a_source};
  assign b_key = {s_b_time, s_b_source};
  assign a_first = sign_negative(a_key, b_key, 1'b1);

  // Decide the pops from a second compare. b_ahead is the sign of {b} - {a},
  // which equals !a_first for every key pair, but with the operands swapped
  // synthesis keeps it as its own logic. The pops, and behind them the head
  // loads of both inputs, then do not wait for the buffering of the 177-bit
  // select.
  assign b_ahead = sign_negative(b_key, a_key, 1'b0);

  // Pop the first input when its head is valid and the FIFO has room
  assign space = (count_reg != COUNT_FULL);
  assign pop_a = s_a_valid && !b_ahead && space;
  assign pop_b = s_b_valid && b_ahead && space;
  assign push = pop_a || pop_b;

  assign select_record = a_first ? s_a_record : s_b_record;
  assign select_source = a_first ? s_a_source : s_b_source;
  assign select_time = a_first ? s_a_time : s_b_time;

  // Update the FIFO
  assign take = m_valid && m_ready;
  assign hold = (count_reg != COUNT_EMPTY) && !take;
  assign shift = (count_reg == COUNT_FULL) && take;
  assign tail_time = tail_record_reg[`HL_REC_SPECIAL_BIT] ? {TIME_WIDTH{1'b0}} : tail_record_reg[`HL_REC_TIME_MSB:0];

  always @(*) begin
    count_next = count_reg;
    if (flush) begin
      count_next = COUNT_EMPTY;
    end else if (push && !take) begin
      count_next = count_reg + COUNT_ONE;
    end else if (take && !push) begin
      count_next = count_reg - COUNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= COUNT_EMPTY;
    end else begin
      count_reg <= count_next;
    end
  end

  // Load the head from the tail or the chosen input. An empty FIFO loads the
  // smaller key as its watermark, which is why the selection ignores push.
  always @(posedge clk) begin
    if (shift) begin
      head_record_reg <= tail_record_reg;
      key_time_reg <= tail_time;
      key_source_reg <= tail_source_reg;
    end else if (!hold) begin
      head_record_reg <= select_record;
      key_time_reg <= select_time;
      key_source_reg <= select_source;
    end
  end

  always @(posedge clk) begin
    if (space) begin
      tail_record_reg <= select_record;
      tail_source_reg <= select_source;
    end
  end

  assign s_a_ready = pop_a;
  assign s_b_ready = pop_b;
  assign m_valid = (count_reg != COUNT_EMPTY);
  assign m_record = head_record_reg;
  assign m_source = key_source_reg;
  assign m_time = key_time_reg;

endmodule
