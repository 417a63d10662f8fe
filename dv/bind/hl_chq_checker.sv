// Channel filter and queue checker

`include "hl_defs.vh"

module hl_chq_checker #(
  parameter int QUEUE_DEPTH = `HL_QUEUE_DEPTH
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic                                flush,
  input logic                                count_load,
  input logic                                queue_valid,
  input logic                                queue_ready,
  input logic [`HL_MREC_WIDTH-1:0]           queue_record,
  input logic [$clog2(`HL_QUEUE_DEPTH):0]    queue_level,
  input logic                                queue_empty,
  input logic                                loss_pending,
  input logic                                lane_valid,
  input logic [`HL_TIME_WIDTH-1:0]           lane_time,
  input logic                                busy,
  input logic                                level_full,
  input logic                                level_half,
  input logic                                write,
  input logic                                drop,
  input logic                                fifo_push,
  input logic                                fifo_merge,
  input logic                                fifo_pop,
  input logic                                fifo_full,
  input logic                                fifo_empty,
  input logic                                fifo_merging,
  input logic [$clog2(`HL_COUNT_FIFO_DEPTH)-1:0] fifo_merge_pointer,
  input logic [$clog2(`HL_COUNT_FIFO_DEPTH)-1:0] fifo_read_pointer,
  input logic [`HL_LOSS_COUNT_WIDTH-1:0]     fifo_newest_count,
  input logic [`HL_LOSS_COUNT_WIDTH-1:0]     fifo_newest_entry,
  input logic                                ram_read,
  input logic                                ram_empty,
  input logic                                head_valid,
  input logic                                next_valid,
  input logic                                read_pending
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1;
  localparam logic [LEVEL_WIDTH-1:0] LEVEL_FULL = LEVEL_WIDTH'(QUEUE_DEPTH);

  logic                  pop;
  logic                  popped_reg;
  logic [TIME_WIDTH-1:0] popped_time_reg;
  logic                  laned_reg;
  logic [TIME_WIDTH-1:0] laned_time_reg;

  function automatic logic earlier(input logic [TIME_WIDTH-1:0] a, input logic [TIME_WIDTH-1:0] b);
    logic [TIME_WIDTH-1:0] difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  assign pop = queue_valid && queue_ready;

  // Pointers wrap at the depth
  initial begin
    a_depth_power_of_two: assert ((QUEUE_DEPTH > 1) && ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0))
    else $error("hl_chq: queue depth %0d is not a power of two", QUEUE_DEPTH);
  end

  // Remember the last time popped and the last time on the lane. An accepted
  // counter load finds the channel idle and restarts time, so both are
  // forgotten.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || count_load) begin
      popped_reg <= 1'b0;
      laned_reg  <= 1'b0;
    end else begin
      if (pop) begin
        popped_reg      <= 1'b1;
        popped_time_reg <= queue_record[`HL_REC_TIME_MSB:0];
      end
      if (lane_valid) begin
        laned_reg      <= 1'b1;
        laned_time_reg <= lane_time;
      end
    end
  end

  // Merge handshake
  a_record_held: assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid && !queue_ready && !flush |=> queue_valid && $stable(queue_record))
    else $error("hl_chq: head record changed or left without a pop");

  a_valid_has_level: assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid |-> (queue_level != '0))
    else $error("hl_chq: queue_valid with an empty queue");

  a_flush_empties: assert property (@(posedge clk) disable iff (!rst_n)
    flush |=> !queue_valid && (queue_level == '0) && !loss_pending)
    else $error("hl_chq: flush left an entry or a loss behind");

  // Level bounds
  a_level_bound: assert property (@(posedge clk) disable iff (!rst_n)
    queue_level <= LEVEL_FULL)
    else $error("hl_chq: level %0d above the depth", queue_level);

  a_empty_flag: assert property (@(posedge clk) disable iff (!rst_n)
    queue_empty == (queue_level == '0))
    else $error("hl_chq: queue_empty disagrees with the level");

  a_level_flags: assert property (@(posedge clk) disable iff (!rst_n)
    level_full == (queue_level == LEVEL_FULL) && level_half == (queue_level <= LEVEL_FULL / 2))
    else $error("hl_chq: level flags disagree with the level");

  a_no_write_full: assert property (@(posedge clk) disable iff (!rst_n)
    write |-> (queue_level < LEVEL_FULL))
    else $error("hl_chq: write into a full queue");

  a_drop_only_full: assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> (queue_level == LEVEL_FULL))
    else $error("hl_chq: tag dropped below a full queue");

  a_busy_with_entries: assert property (@(posedge clk) disable iff (!rst_n)
    (!queue_empty || loss_pending) |-> busy)
    else $error("hl_chq: not busy with entries or a loss pending");

  // Loss flags and the count FIFO
  a_flag_has_count: assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid && queue_record[`HL_MREC_LOSS_BIT] |-> !fifo_empty)
    else $error("hl_chq: loss flag without a count");

  a_tagless_flagged: assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid && queue_record[`HL_MREC_TAGLESS_BIT] |-> queue_record[`HL_MREC_LOSS_BIT])
    else $error("hl_chq: tagless entry without a loss flag");

  a_unflagged_no_count: assert property (@(posedge clk) disable iff (!rst_n)
    queue_valid && !queue_record[`HL_MREC_LOSS_BIT]
      |-> (queue_record[`HL_MREC_COUNT_MSB:`HL_MREC_COUNT_LSB] == '0))
    else $error("hl_chq: count on an entry without a loss flag");

  a_fifo_push: assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push |-> !fifo_full && !fifo_merge)
    else $error("hl_chq: count pushed into a full FIFO");

  a_fifo_merge: assert property (@(posedge clk) disable iff (!rst_n)
    fifo_merge |-> fifo_full)
    else $error("hl_chq: count merged below a full FIFO");

  // The two-clock merge needs its entry left alone until it is written
  a_merge_apart: assert property (@(posedge clk) disable iff (!rst_n)
    fifo_merge |=> !fifo_merge)
    else $error("hl_chq: merges in back-to-back clocks");

  a_merge_not_popped: assert property (@(posedge clk) disable iff (!rst_n)
    fifo_merging && fifo_pop |-> (fifo_merge_pointer != fifo_read_pointer))
    else $error("hl_chq: count popped while a merge into it is in flight");

  a_newest_count: assert property (@(posedge clk) disable iff (!rst_n)
    !fifo_empty |-> (fifo_newest_count == fifo_newest_entry))
    else $error("hl_chq: newest count copy differs from the newest entry");

  a_fifo_pop: assert property (@(posedge clk) disable iff (!rst_n)
    fifo_pop |-> !fifo_empty)
    else $error("hl_chq: count popped from an empty FIFO");

  // Prefetch
  a_read_has_data: assert property (@(posedge clk) disable iff (!rst_n)
    ram_read |-> !ram_empty)
    else $error("hl_chq: RAM read past the last write");

  a_slots_in_order: assert property (@(posedge clk) disable iff (!rst_n)
    next_valid |-> head_valid)
    else $error("hl_chq: second slot filled before the head");

  a_slots_bound: assert property (@(posedge clk) disable iff (!rst_n)
    !(next_valid && read_pending && !pop))
    else $error("hl_chq: read returns into two full slots");

  // Per-channel order
  a_queue_order: assert property (@(posedge clk) disable iff (!rst_n)
    pop && popped_reg |-> !earlier(queue_record[`HL_REC_TIME_MSB:0], popped_time_reg))
    else $error("hl_chq: queue output time %h before %h", queue_record[`HL_REC_TIME_MSB:0],
                popped_time_reg);

  a_lane_order: assert property (@(posedge clk) disable iff (!rst_n)
    lane_valid && laned_reg |-> !earlier(lane_time, laned_time_reg))
    else $error("hl_chq: lane time %h before %h", lane_time, laned_time_reg);

endmodule

bind hl_chq hl_chq_checker #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_hl_chq_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .count_load  (count_load),
  .queue_valid (queue_valid),
  .queue_ready (queue_ready),
  .queue_record(queue_record),
  .queue_level (queue_level),
  .queue_empty (queue_empty),
  .loss_pending(loss_pending),
  .lane_valid  (lane_valid),
  .lane_time   (lane_time),
  .busy        (busy),
  .level_full  (u_queue.level_full_reg),
  .level_half  (u_queue.level_half_reg),
  .write       (u_queue.write),
  .drop        (u_queue.drop),
  .fifo_push   (u_queue.flag),
  .fifo_merge  (u_queue.report && u_queue.fifo_full),
  .fifo_pop    (u_queue.pop && u_queue.head_loss),
  .fifo_full   (u_queue.fifo_full),
  .fifo_empty  (u_queue.fifo_empty),
  .fifo_merging(u_queue.u_count_fifo.merge_valid_reg),
  .fifo_merge_pointer(u_queue.u_count_fifo.merge_pointer_reg),
  .fifo_read_pointer(u_queue.u_count_fifo.read_pointer_reg),
  .fifo_newest_count(u_queue.u_count_fifo.newest_count_reg),
  .fifo_newest_entry(u_queue.u_count_fifo.count_reg[u_queue.u_count_fifo.newest_pointer]),
  .ram_read    (u_queue.read),
  .ram_empty   (u_queue.ram_empty),
  .head_valid  (u_queue.head_valid_reg),
  .next_valid  (u_queue.next_valid_reg),
  .read_pending(u_queue.read_pending_reg)
);
