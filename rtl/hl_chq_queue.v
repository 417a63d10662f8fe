// Channel queue with loss reporting

`include "hl_defs.vh"

module hl_chq_queue #(
    parameter integer CHANNEL = 0,
    parameter integer QUEUE_DEPTH = `HL_QUEUE_DEPTH
) (
    input                              clk,
    input                              rst_n,
    input                              flush,
    input                              in_valid,
    input                              in_falling,
    input  [       `HL_TIME_WIDTH-1:0] in_time,
    output                             queue_valid,
    input                              queue_ready,
    output [       `HL_MREC_WIDTH-1:0] queue_record,
    output [$clog2(`HL_QUEUE_DEPTH):0] queue_level,
    output                             queue_empty,
    output                             loss_pending,
    output                             loss_event,
    output                             busy
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer ENTRY_WIDTH = `HL_QE_TAGLESS_BIT + 1;
  localparam integer COUNT_WIDTH = `HL_LOSS_COUNT_WIDTH;
  localparam integer ADDRESS_WIDTH = $clog2(QUEUE_DEPTH);
  localparam integer POINTER_WIDTH = ADDRESS_WIDTH + 1;
  localparam integer QUEUE_GATHER = (QUEUE_DEPTH >= 8) ? 4 : 2;
  localparam integer LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1;
  localparam [LEVEL_WIDTH-1:0] LEVEL_FULL = QUEUE_DEPTH[LEVEL_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] LEVEL_HALF = LEVEL_FULL >> 1;
  localparam [LEVEL_WIDTH-1:0] LEVEL_ONE = 1;
  localparam [`HL_CHANNEL_WIDTH-1:0] CHANNEL_NUMBER = CHANNEL[`HL_CHANNEL_WIDTH-1:0];

  // Decision
  reg  [   LEVEL_WIDTH-1:0] level_reg;
  reg                       level_full_reg;
  reg                       level_half_reg;
  wire                      level_up;
  wire                      level_down;
  wire                      full;
  wire                      drop;
  wire                      tag_write;
  wire                      tagless_due;
  wire                      report;
  wire                      flag;
  wire                      write;
  wire                      pop;

  // Loss run
  reg                       run_pending_reg;
  reg  [    TIME_WIDTH-1:0] run_time_reg;
  reg                       run_falling_reg;
  wire [   COUNT_WIDTH-1:0] run_count;
  wire                      fifo_full;
  wire                      fifo_empty;
  wire                      fifo_busy;
  wire [   COUNT_WIDTH-1:0] head_count;
  reg                       loss_event_reg;

  // RAM write and read
  reg                       write_valid_reg;
  reg  [   ENTRY_WIDTH-1:0] write_entry;
  reg  [   ENTRY_WIDTH-1:0] write_entry_reg;
  reg                       read_pending_reg;
  wire [ POINTER_WIDTH-1:0] stored;
  wire                      ram_empty;
  wire                      read;
  wire [   ENTRY_WIDTH-1:0] read_entry;

  // Prefetch slots
  reg                       head_valid_reg;
  reg  [   ENTRY_WIDTH-1:0] head_slot_reg;
  reg                       next_valid_reg;
  reg  [   ENTRY_WIDTH-1:0] next_slot_reg;
  wire [               1:0] held;
  wire                      shift_valid;
  wire [   ENTRY_WIDTH-1:0] shift_slot;
  wire                      head_loss;
  wire                      head_tagless;
  wire                      head_falling;
  wire [    TIME_WIDTH-1:0] head_time;
  reg  [`HL_MREC_WIDTH-1:0] head_record;

  // Decide on the tag in this clock against the level of the last
  assign full = level_full_reg;
  assign drop = in_valid && full;
  assign tag_write = in_valid && !full;
  assign tagless_due = !in_valid && run_pending_reg && level_half_reg;
  assign report = run_pending_reg && (tag_write || tagless_due);
  assign flag = report && !fifo_full;
  assign write = tag_write || (tagless_due && !fifo_full);
  assign pop = head_valid_reg && queue_ready;

  // Level counts every entry from its decision to its pop
  assign level_up = write && !pop;
  assign level_down = pop && !write;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      level_reg <= {LEVEL_WIDTH{1'b0}};
    end else if (level_up) begin
      level_reg <= level_reg + LEVEL_ONE;
    end else if (level_down) begin
      level_reg <= level_reg - LEVEL_ONE;
    end
  end

  // Keep the full and half-or-below flags of the level in their own
  // registers, compared against the level before the step, so the decision
  // starts from flops
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      level_full_reg <= 1'b0;
      level_half_reg <= 1'b1;
    end else if (level_up) begin
      level_full_reg <= (level_reg == LEVEL_FULL - LEVEL_ONE);
      level_half_reg <= (level_reg < LEVEL_HALF);
    end else if (level_down) begin
      level_full_reg <= 1'b0;
      level_half_reg <= (level_reg <= LEVEL_HALF + LEVEL_ONE);
    end
  end

  // Track the pending run
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      run_pending_reg <= 1'b0;
      loss_event_reg  <= 1'b0;
    end else begin
      loss_event_reg <= drop;
      if (drop) begin
        run_pending_reg <= 1'b1;
      end else if (report) begin
        run_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (drop) begin
      run_time_reg    <= in_time;
      run_falling_reg <= in_falling;
    end
  end

  hl_chq_counter #(
      .SATURATE(1)
  ) u_run_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush || report),
      .increment({1'b0, drop}),
      .value    (run_count)
  );

  hl_chq_count_fifo u_count_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (flag),
      .merge     (report && fifo_full),
      .run_count (run_count),
      .pop       (pop && head_loss),
      .head_count(head_count),
      .full      (fifo_full),
      .empty     (fifo_empty),
      .busy      (fifo_busy)
  );

  // Register the entry for the RAM write
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= write;
    end
  end

  // Store the entry without its spare top bits, which the wrapper pads
  always @* begin
    write_entry = {ENTRY_WIDTH{1'b0}};
    write_entry[TIME_WIDTH-1:0] = tag_write ? in_time : run_time_reg;
    write_entry[`HL_QE_EDGE_BIT] = tag_write ? in_falling : run_falling_reg;
    write_entry[`HL_QE_LOSS_BIT] = flag;
    write_entry[`HL_QE_TAGLESS_BIT] = !tag_write;
  end

  always @(posedge clk) begin
    if (write) begin
      write_entry_reg <= write_entry;
    end
  end

  // Read only entries stored before this clock
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= read;
    end
  end

  // Keep at most two entries in the slots and the read in flight, counting
  // the pop of this clock, so the merge can pop every clock
  assign held = {1'b0, head_valid_reg} + {1'b0, next_valid_reg} + {1'b0, read_pending_reg};
  assign ram_empty = (stored == {POINTER_WIDTH{1'b0}});
  assign read = !ram_empty && ((held < 2'd2) || ((held == 2'd2) && pop));

  // Gather four entries to a RAM word, two at the proof size so that a
  // four-entry queue still spans two words
  hl_ram_fifo #(
      .WIDTH (ENTRY_WIDTH),
      .DEPTH (QUEUE_DEPTH),
      .GATHER(QUEUE_GATHER),
      .LANES (1)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_count(write_valid_reg),
      .push_data (write_entry_reg),
      .pop_count (read),
      .pop_data  (read_entry),
      .level     (stored)
  );

  // Move the slots up on a pop, then fill the first free one from the RAM
  assign shift_valid = pop ? next_valid_reg : head_valid_reg;
  assign shift_slot  = pop ? next_slot_reg : head_slot_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= shift_valid || read_pending_reg;
      next_valid_reg <= (pop ? 1'b0 : next_valid_reg) || (read_pending_reg && shift_valid);
    end
  end

  always @(posedge clk) begin
    if (read_pending_reg && !shift_valid) begin
      head_slot_reg <= read_entry;
    end else begin
      head_slot_reg <= shift_slot;
    end
    if (read_pending_reg && shift_valid) begin
      next_slot_reg <= read_entry;
    end
  end

  // Format the head as a merge record
  assign head_loss = head_slot_reg[`HL_QE_LOSS_BIT];
  assign head_tagless = head_slot_reg[`HL_QE_TAGLESS_BIT];
  assign head_falling = head_slot_reg[`HL_QE_EDGE_BIT];
  assign head_time = head_slot_reg[TIME_WIDTH-1:0];

  always @* begin
    head_record = {`HL_MREC_WIDTH{1'b0}};
    head_record[`HL_MREC_TAGLESS_BIT] = head_tagless;
    head_record[`HL_MREC_LOSS_BIT] = head_loss;
    head_record[`HL_MREC_COUNT_MSB:`HL_MREC_COUNT_LSB] = head_loss ? head_count : {COUNT_WIDTH{1'b0}};
    head_record[`HL_REC_EDGE_BIT] = head_falling;
    head_record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB] = CHANNEL_NUMBER;
    head_record[`HL_REC_TIME_MSB:0] = head_time;
  end

  assign queue_valid = head_valid_reg;
  assign queue_record = head_record;

  assign queue_level = level_reg;
  assign queue_empty = (level_reg == {LEVEL_WIDTH{1'b0}});
  assign loss_pending = run_pending_reg || !fifo_empty;
  assign loss_event = loss_event_reg;
  assign busy = !queue_empty || run_pending_reg || !fifo_empty || fifo_busy;

endmodule
