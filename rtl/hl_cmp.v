// Stream compression encoder

`include "hl_defs.vh"

module hl_cmp #(
    parameter integer TIME_WIDTH  = 58,
    parameter integer SHORT_BITS  = 14,
    parameter integer LONG_BITS   = 24,
    parameter integer BLOCK_BITS  = 5,
    parameter integer STAMP_WIDTH = 32
) (
    input                         clk,
    input                         rst_n,
    input                         clear,
    input                         compress,
    input                         release_held,
    input                         in_0_valid,
    input  [`HL_RECORD_WIDTH-1:0] in_0_record,
    input                         in_1_valid,
    input  [`HL_RECORD_WIDTH-1:0] in_1_record,
    input  [      TIME_WIDTH-1:0] in_time,
    input  [     STAMP_WIDTH-1:0] in_stamp,
    output                        in_ready,
    output                        out_0_valid,
    output [`HL_RECORD_WIDTH-1:0] out_0_record,
    output                        out_1_valid,
    output [`HL_RECORD_WIDTH-1:0] out_1_record,
    output [                 1:0] out_saved,
    output                        released,
    output [                 1:0] held_count,
    output                        oldest_valid,
    output [     STAMP_WIDTH-1:0] oldest_stamp,
    output                        idle
);

  localparam integer RECORD_WIDTH = `HL_RECORD_WIDTH;
  localparam integer ENTRY_WIDTH = `HL_CMP_ENTRY_WIDTH;
  localparam integer DELTA_WIDTH = `HL_CMP_DELTA_WIDTH;
  localparam integer LOW_WIDTH = (TIME_WIDTH + 1) / 2;
  localparam integer HIGH_WIDTH = TIME_WIDTH - LOW_WIDTH;
  localparam integer LOW_SPLIT = LOW_WIDTH / 2;
  localparam integer UPPER_WIDTH = LOW_WIDTH - LOW_SPLIT;
  localparam integer CHANNEL_PAD_WIDTH = `HL_CMP_CHANNEL_WIDTH - (`HL_REC_CHANNEL_MSB - `HL_REC_CHANNEL_LSB + 1);
  localparam [1:0] HELD_NONE = 2'd0;
  localparam [1:0] HELD_TWO = 2'd2;

  // Intake and delta halves

  reg  [  LOW_WIDTH-1:0] reference_low_reg;
  reg  [ HIGH_WIDTH-1:0] reference_high_reg;
  reg  [ HIGH_WIDTH-1:0] reference_high_next_reg;
  reg                    compress_previous_reg;
  reg  [            1:0] slot_count_reg;
  reg                    idle_reg;
  wire                   in_tag_0;
  wire                   in_tag_1;
  wire                   in_tag;
  wire [  LOW_WIDTH-1:0] in_time_low;
  wire [ HIGH_WIDTH-1:0] in_time_high;
  wire [    LOW_SPLIT:0] in_lower_difference;
  wire [  UPPER_WIDTH:0] in_upper_difference;
  wire [  UPPER_WIDTH:0] in_upper_borrowed;
  wire                   in_high_equal;
  wire                   in_high_next;
  wire                   in_short_plain;
  wire                   in_short_borrowed;
  wire                   in_long_plain;
  wire                   in_long_borrowed;
  wire                   in_short;
  wire                   in_long;
  wire [DELTA_WIDTH-1:0] in_delta;
  wire                   plain_pass;
  wire                   take;
  wire                   mode_off;
  wire                   mode_on;
  wire                   first_on;
  reg                    mode_on_reg;
  wire                   release_request;

  assign in_tag_0 = in_0_valid && !in_0_record[`HL_REC_SPECIAL_BIT];
  assign in_tag_1 = in_1_valid && !in_1_record[`HL_REC_SPECIAL_BIT];
  assign in_tag = in_tag_0 || in_tag_1;
  assign in_time_low = in_time[LOW_WIDTH-1:0];
  assign in_time_high = in_time[TIME_WIDTH-1:LOW_WIDTH];

  // Split the delta: the low half subtracts, the high half only compares. The low half
  // subtracts in two parts, the upper formed for both borrows of the lower, so no carry
  // chain is longer than 15 bits. The tag's time comes on a port of its own, so no record
  // select sits ahead of the chains.
  assign in_lower_difference = {1'b0, in_time_low[LOW_SPLIT-1:0]} - {1'b0, reference_low_reg[LOW_SPLIT-1:0]};
  assign in_upper_difference = {1'b0, in_time_low[LOW_WIDTH-1:LOW_SPLIT]} -
                               {1'b0, reference_low_reg[LOW_WIDTH-1:LOW_SPLIT]};
  assign in_upper_borrowed = {1'b0, in_time_low[LOW_WIDTH-1:LOW_SPLIT]} +
                             {1'b0, ~reference_low_reg[LOW_WIDTH-1:LOW_SPLIT]};

  // Compare the high halves
  assign in_high_equal = in_time_high == reference_high_reg;
  assign in_high_next = in_time_high == reference_high_next_reg;

  // Class the tag for both upper parts, then pick by the lower borrow. The high half of the
  // delta is zero when the high halves differ by the borrow. The class bounds lie in the upper
  // part (SHORT_BITS and LONG_BITS at least LOW_SPLIT).
  assign in_short_plain = (in_upper_difference[UPPER_WIDTH] ? in_high_next : in_high_equal) &&
                          (in_upper_difference[UPPER_WIDTH-1:SHORT_BITS-LOW_SPLIT] == {(LOW_WIDTH - SHORT_BITS) {1'b0}});
  assign in_short_borrowed = (in_upper_borrowed[UPPER_WIDTH] ? in_high_equal : in_high_next) &&
                             (in_upper_borrowed[UPPER_WIDTH-1:SHORT_BITS-LOW_SPLIT] == {(LOW_WIDTH - SHORT_BITS) {1'b0}});
  assign in_long_plain = (in_upper_difference[UPPER_WIDTH] ? in_high_next : in_high_equal) &&
                         (in_upper_difference[UPPER_WIDTH-1:LONG_BITS-LOW_SPLIT] == {(LOW_WIDTH - LONG_BITS) {1'b0}});
  assign in_long_borrowed = (in_upper_borrowed[UPPER_WIDTH] ? in_high_equal : in_high_next) &&
                            (in_upper_borrowed[UPPER_WIDTH-1:LONG_BITS-LOW_SPLIT] == {(LOW_WIDTH - LONG_BITS) {1'b0}});
  assign in_short = in_lower_difference[LOW_SPLIT] ? in_short_borrowed : in_short_plain;
  assign in_long = in_lower_difference[LOW_SPLIT] ? in_long_borrowed : in_long_plain;

  // Pick the delta's upper bits by the lower borrow. The sum with the inverted reference is
  // the difference less one.
  assign in_delta = {
    {(DELTA_WIDTH - LONG_BITS) {1'b0}},
    in_lower_difference[LOW_SPLIT] ? in_upper_borrowed[LONG_BITS-LOW_SPLIT-1:0]
                                   : in_upper_difference[LONG_BITS-LOW_SPLIT-1:0],
    in_lower_difference[LOW_SPLIT-1:0]
  };

  // A DMA soft reset drops what it finds, the records of its own clocks included
  assign plain_pass = !compress && idle_reg && !clear;
  assign in_ready = clear || (compress ? (slot_count_reg != 2'd2) : idle_reg);
  assign take = compress && !clear && in_0_valid && (slot_count_reg != 2'd2);
  assign mode_off = compress_previous_reg && !compress;
  assign mode_on = compress && !compress_previous_reg;
  assign first_on = mode_on || mode_on_reg;
  assign release_request = release_held || mode_off;

  // Move the reference to each tag taken
  always @(posedge clk) begin
    if (in_tag && (take || plain_pass)) begin
      reference_low_reg <= in_time_low;
      reference_high_reg <= in_time_high;
      reference_high_next_reg <= in_time_high + 1'b1;
    end
  end

  // Queue of two intake entries

  reg                     head_valid_reg;
  reg                     head_record_0_valid_reg;
  reg                     head_record_1_valid_reg;
  reg                     head_tag_0_reg;
  reg                     head_tag_1_reg;
  reg  [RECORD_WIDTH-1:0] head_record_0_reg;
  reg  [RECORD_WIDTH-1:0] head_record_1_reg;
  reg  [ DELTA_WIDTH-1:0] head_delta_reg;
  reg                     head_short_reg;
  reg                     head_long_reg;
  reg                     head_release_reg;
  reg                     head_report_reg;
  reg                     head_first_on_reg;
  reg  [ STAMP_WIDTH-1:0] head_stamp_reg;
  reg                     tail_valid_reg;
  reg                     tail_record_1_valid_reg;
  reg                     tail_tag_0_reg;
  reg                     tail_tag_1_reg;
  reg  [RECORD_WIDTH-1:0] tail_record_0_reg;
  reg  [RECORD_WIDTH-1:0] tail_record_1_reg;
  reg  [ DELTA_WIDTH-1:0] tail_delta_reg;
  reg                     tail_short_reg;
  reg                     tail_long_reg;
  reg                     tail_release_reg;
  reg                     tail_report_reg;
  reg                     tail_first_on_reg;
  reg  [ STAMP_WIDTH-1:0] tail_stamp_reg;

  // Coder state

  reg  [             1:0] held_count_reg;
  reg  [ ENTRY_WIDTH-1:0] held_0_reg;
  reg                     held_0_short_reg;
  reg  [ ENTRY_WIDTH-1:0] held_1_reg;
  reg                     anchor_reg;
  reg  [  BLOCK_BITS-1:0] number_reg;
  reg  [ STAMP_WIDTH-1:0] held_stamp_reg;

  // Form the head entry's coded fields
  wire [ ENTRY_WIDTH-1:0] head_entry_0;
  wire [ ENTRY_WIDTH-1:0] head_entry_1;
  wire [ DELTA_WIDTH-1:0] head_delta;
  wire                    head_release;
  wire                    head_report;

  assign head_delta = head_delta_reg;
  assign head_entry_0 = {
    head_record_0_reg[`HL_REC_EDGE_BIT],
    {CHANNEL_PAD_WIDTH{1'b0}},
    head_record_0_reg[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB],
    head_delta
  };
  assign head_entry_1 = {
    head_record_1_reg[`HL_REC_EDGE_BIT],
    {CHANNEL_PAD_WIDTH{1'b0}},
    head_record_1_reg[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB],
    head_delta
  };

  // A release with no newer record inside goes with the head, else with the tail
  assign head_release = (head_valid_reg && head_release_reg) || (release_request && !take && !tail_valid_reg);
  assign head_report = (head_valid_reg && head_report_reg) || (release_held && !take && !tail_valid_reg);

  // Run the head's records and its release through three coding steps

  wire [             1:0] step_held_count  [0:3];
  wire [ ENTRY_WIDTH-1:0] step_held_0      [0:3];
  wire                    step_held_0_short[0:3];
  wire [ ENTRY_WIDTH-1:0] step_held_1      [0:3];
  wire                    step_anchor      [0:3];
  wire [  BLOCK_BITS-1:0] step_number      [0:3];
  wire [             1:0] step_count       [0:2];
  wire [RECORD_WIDTH-1:0] step_out_0       [0:2];
  wire [             1:0] step_saved       [0:2];
  wire                    step_valid       [0:2];
  wire                    step_release     [0:2];
  wire                    step_tag         [0:2];
  wire [RECORD_WIDTH-1:0] step_record      [0:2];
  wire [ ENTRY_WIDTH-1:0] step_entry       [0:2];
  wire                    step_hold        [0:2];

  assign step_held_count[0] = held_count_reg;
  assign step_held_0[0] = held_0_reg;
  assign step_held_0_short[0] = held_0_short_reg;
  assign step_held_1[0] = held_1_reg;
  assign step_anchor[0] = anchor_reg || (head_valid_reg && head_first_on_reg);
  assign step_number[0] = number_reg;

  assign step_valid[0] = head_valid_reg && head_record_0_valid_reg;
  assign step_release[0] = 1'b0;
  assign step_tag[0] = head_tag_0_reg;
  assign step_record[0] = head_record_0_reg;
  assign step_entry[0] = head_entry_0;
  assign step_valid[1] = head_valid_reg && head_record_1_valid_reg;
  assign step_release[1] = 1'b0;
  assign step_tag[1] = head_tag_1_reg;
  assign step_record[1] = head_record_1_reg;
  assign step_entry[1] = head_entry_1;
  assign step_valid[2] = head_release;
  assign step_release[2] = 1'b1;
  assign step_tag[2] = 1'b0;
  assign step_record[2] = head_record_1_reg;
  assign step_entry[2] = head_entry_1;

  genvar step;

  generate
    for (step = 0; step < 3; step = step + 1) begin : g_step
      hl_cmp_step #(
          .BLOCK_BITS(BLOCK_BITS)
      ) u_step (
          .held_count       (step_held_count[step]),
          .held_0           (step_held_0[step]),
          .held_0_short     (step_held_0_short[step]),
          .held_1           (step_held_1[step]),
          .anchor           (step_anchor[step]),
          .number           (step_number[step]),
          .event_valid      (step_valid[step]),
          .event_release    (step_release[step]),
          .event_tag        (step_tag[step]),
          .event_record     (step_record[step]),
          .event_short      (head_short_reg),
          .event_long       (head_long_reg),
          .event_entry      (step_entry[step]),
          .held_count_next  (step_held_count[step+1]),
          .held_0_next      (step_held_0[step+1]),
          .held_0_short_next(step_held_0_short[step+1]),
          .held_1_next      (step_held_1[step+1]),
          .anchor_next      (step_anchor[step+1]),
          .number_next      (step_number[step+1]),
          .out_count        (step_count[step]),
          .out_0            (step_out_0[step]),
          .saved            (step_saved[step]),
          .hold             (step_hold[step])
      );
    end
  endgenerate

  // Tell from registered state whether the head needs a second clock, so the queue loads wait
  // for no step. A lone record that writes two leaves no tag held, so only an overflow record
  // writing the held tags and itself can need a third, when its flagged tag goes out full (the
  // anchor set before or by the two writes, or a wide tag) or a release follows it.
  wire head_pair;
  wire pair_tag_full;
  wire rest_valid;
  wire rest_queued;
  wire rest_record_0_valid;

  assign head_pair = head_valid_reg && head_record_0_valid_reg && head_record_1_valid_reg;
  assign pair_tag_full = step_anchor[0] || (number_reg[BLOCK_BITS-1:1] == {(BLOCK_BITS - 1) {1'b1}}) ||
                         (!head_short_reg && !head_long_reg);

  // What is left of the head: its flagged tag when that did not fit, and its release
  assign rest_valid = head_pair && (held_count_reg != HELD_NONE) && (pair_tag_full || head_release);
  assign rest_record_0_valid = pair_tag_full;

  // A new release request reaches the head only in a clock that takes nothing and has no tail,
  // when no queue load can happen. The loads therefore test the rest without it, which keeps
  // the DMA's release off their wide enables.
  assign rest_queued = head_pair && (held_count_reg != HELD_NONE) &&
                       (pair_tag_full || (head_valid_reg && head_release_reg));

  // Take the longest run of steps whose records fit the two output slots, as the rest
  // decision gives it
  wire                    accept_1;
  wire                    accept_2;
  wire [             1:0] count_1;
  wire [             1:0] count_2;
  wire [             1:0] out_count;
  wire [             1:0] saved_total;
  reg  [RECORD_WIDTH-1:0] coded_0;
  reg  [RECORD_WIDTH-1:0] coded_1;

  assign accept_1 = !(rest_valid && pair_tag_full);
  assign accept_2 = !rest_valid;
  assign count_1 = accept_1 ? step_count[1] : 2'd0;
  assign count_2 = accept_2 ? step_count[2] : 2'd0;
  assign out_count = step_count[0] + count_1 + count_2;
  assign saved_total = step_saved[0] + (accept_1 ? step_saved[1] : 2'd0) + (accept_2 ? step_saved[2] : 2'd0);

  // Pick the output records from registers, so no select waits for a later step. A pair's
  // overflow record always writes, so the first step writes whenever the second does. With no
  // tag held the overflow record writes alone, and its flagged tag goes out full when the
  // anchor is set before or by that write, or the tag is wide. Any other record of a clock
  // comes from the release, which writes what the first step left held: the tags held before
  // the head when the head has no record, the head's tag alone or beside one held tag when the
  // first step writes nothing, and the head's tag alone when the first step writes one.
  wire                    pair_tag_out;
  wire [ ENTRY_WIDTH-1:0] head_tag_entry;
  wire [RECORD_WIDTH-1:0] held_release_record;
  wire [RECORD_WIDTH-1:0] head_tag_single;
  wire [RECORD_WIDTH-1:0] head_tag_pair;

  assign pair_tag_out = head_pair && (held_count_reg == HELD_NONE) &&
                        (step_anchor[0] || (number_reg == {BLOCK_BITS{1'b1}}) || (!head_short_reg && !head_long_reg));
  assign head_tag_entry = head_record_1_valid_reg ? head_entry_1 : head_entry_0;
  assign held_release_record = (held_count_reg == HELD_TWO) ? {1'b1, `HL_KIND_PAIR, held_1_reg, held_0_reg} :
                                                               {1'b1, `HL_KIND_SINGLE, {ENTRY_WIDTH{1'b0}}, held_0_reg};
  assign head_tag_single = {1'b1, `HL_KIND_SINGLE, {ENTRY_WIDTH{1'b0}}, head_tag_entry};
  assign head_tag_pair = {1'b1, `HL_KIND_PAIR, head_entry_0, held_0_reg};

  always @* begin
    if (step_count[0] != 2'd0) begin
      coded_0 = step_out_0[0];
    end else if (!step_valid[0]) begin
      coded_0 = held_release_record;
    end else if (held_count_reg == HELD_NONE) begin
      coded_0 = head_tag_single;
    end else begin
      coded_0 = head_tag_pair;
    end

    if (step_count[0] == 2'd2) begin
      coded_1 = head_record_0_reg;
    end else if (pair_tag_out) begin
      coded_1 = head_record_1_reg;
    end else begin
      coded_1 = head_tag_single;
    end
  end

  // Queue update

  wire                    rest_tag_0;
  wire [RECORD_WIDTH-1:0] rest_record_0;
  wire                    tail_release;
  wire                    tail_report;
  wire                    to_head_from_rest;
  wire                    to_head_from_tail;
  wire                    to_head_from_input;
  wire                    to_tail_from_input;
  wire [             1:0] slot_count_next;

  assign rest_tag_0 = head_tag_1_reg;
  assign rest_record_0 = head_record_1_reg;
  assign tail_release = tail_release_reg || (release_request && !take);
  assign tail_report = tail_report_reg || (release_held && !take);

  assign to_head_from_rest = rest_valid;
  assign to_head_from_tail = !rest_queued && tail_valid_reg;
  assign to_head_from_input = !rest_queued && !tail_valid_reg && take;
  assign to_tail_from_input = take && (rest_queued || tail_valid_reg);
  assign slot_count_next = {1'b0, rest_valid} + {1'b0, tail_valid_reg} + {1'b0, take};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_valid_reg <= 1'b0;
      head_record_0_valid_reg <= 1'b0;
      head_record_1_valid_reg <= 1'b0;
      head_release_reg <= 1'b0;
      head_report_reg <= 1'b0;
      head_first_on_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
      tail_record_1_valid_reg <= 1'b0;
      tail_release_reg <= 1'b0;
      tail_report_reg <= 1'b0;
      tail_first_on_reg <= 1'b0;
      slot_count_reg <= 2'd0;
      mode_on_reg <= 1'b0;
    end else begin
      mode_on_reg <= first_on && !take;
      slot_count_reg <= slot_count_next;
      head_valid_reg <= to_head_from_rest || to_head_from_tail || to_head_from_input;
      if (to_head_from_rest) begin
        head_record_0_valid_reg <= rest_record_0_valid;
        head_record_1_valid_reg <= 1'b0;
        head_release_reg <= head_release;
        head_report_reg <= head_report;
        head_first_on_reg <= 1'b0;
      end else if (to_head_from_tail) begin
        head_record_0_valid_reg <= 1'b1;
        head_record_1_valid_reg <= tail_record_1_valid_reg;
        head_release_reg <= tail_release;
        head_report_reg <= tail_report;
        head_first_on_reg <= tail_first_on_reg;
      end else begin
        head_record_0_valid_reg <= 1'b1;
        head_record_1_valid_reg <= in_1_valid;
        head_release_reg <= release_request;
        head_report_reg <= release_held;
        head_first_on_reg <= first_on;
      end
      // Load the tail from the intake only. A rest entry is never a pair, so an entry queued
      // behind it moves up in the next clock and the tail never has to wait in place.
      tail_valid_reg <= to_tail_from_input;
      tail_record_1_valid_reg <= in_1_valid;
      tail_release_reg <= release_request;
      tail_report_reg <= release_held;
      tail_first_on_reg <= first_on;
    end
  end

  // Only the first record moves up from the rest, so only it waits for the release
  always @(posedge clk) begin
    if (to_head_from_rest) begin
      head_record_0_reg <= rest_record_0;
      head_tag_0_reg <= rest_tag_0;
    end else if (to_head_from_tail) begin
      head_record_0_reg <= tail_record_0_reg;
      head_tag_0_reg <= tail_tag_0_reg;
    end else if (to_head_from_input) begin
      head_record_0_reg <= in_0_record;
      head_tag_0_reg <= in_tag_0;
    end
  end

  always @(posedge clk) begin
    if (to_head_from_tail) begin
      head_record_1_reg <= tail_record_1_reg;
      head_tag_1_reg <= tail_tag_1_reg;
      head_delta_reg <= tail_delta_reg;
      head_short_reg <= tail_short_reg;
      head_long_reg <= tail_long_reg;
      head_stamp_reg <= tail_stamp_reg;
    end else if (to_head_from_input) begin
      head_record_1_reg <= in_1_record;
      head_tag_1_reg <= in_tag_1;
      head_delta_reg <= in_delta;
      head_short_reg <= in_short;
      head_long_reg <= in_long;
      head_stamp_reg <= in_stamp;
    end
  end

  // Load the tail with every record taken, which is harmless when the record goes to the
  // head instead, and keeps the coding steps off the load enable
  always @(posedge clk) begin
    if (take) begin
      tail_record_0_reg <= in_0_record;
      tail_record_1_reg <= in_1_record;
      tail_tag_0_reg <= in_tag_0;
      tail_tag_1_reg <= in_tag_1;
      tail_delta_reg <= in_delta;
      tail_short_reg <= in_short;
      tail_long_reg <= in_long;
      tail_stamp_reg <= in_stamp;
    end
  end

  // Coder state and output registers

  reg                     out_0_valid_reg;
  reg                     out_1_valid_reg;
  reg  [RECORD_WIDTH-1:0] out_0_record_reg;
  reg  [RECORD_WIDTH-1:0] out_1_record_reg;
  reg  [             1:0] out_saved_reg;
  reg  [ STAMP_WIDTH-1:0] out_stamp_reg;
  reg                     released_reg;
  wire [             1:0] held_count_next;
  wire [             1:0] plain_count;
  wire                    hold_new;

  assign held_count_next = accept_2 ? step_held_count[3] : accept_1 ? step_held_count[2] : step_held_count[1];
  assign plain_count = plain_pass ? ({1'b0, in_0_valid} + {1'b0, in_1_valid}) : 2'd0;
  // A step that holds writes nothing, so the second step is then always accepted
  assign hold_new = step_hold[0] || step_hold[1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      held_count_reg <= HELD_NONE;
      anchor_reg <= 1'b1;
      number_reg <= {BLOCK_BITS{1'b0}};
      out_0_valid_reg <= 1'b0;
      out_1_valid_reg <= 1'b0;
      out_saved_reg <= 2'd0;
      released_reg <= 1'b0;
      compress_previous_reg <= 1'b0;
      idle_reg <= 1'b1;
    end else begin
      held_count_reg <= held_count_next;
      if (accept_2) begin
        anchor_reg <= step_anchor[3];
        number_reg <= step_number[3];
      end else if (accept_1) begin
        anchor_reg <= step_anchor[2];
        number_reg <= step_number[2];
      end else begin
        anchor_reg <= step_anchor[1];
        number_reg <= step_number[1];
      end

      // Count plain records as the ring does, and keep the anchor set for the mode change
      if (plain_pass) begin
        anchor_reg <= 1'b1;
        number_reg <= number_reg + {{(BLOCK_BITS - 2) {1'b0}}, plain_count};
      end
      out_0_valid_reg <= out_count != 2'd0;
      out_1_valid_reg <= out_count == 2'd2;
      out_saved_reg <= saved_total;
      released_reg <= accept_2 && head_report;
      compress_previous_reg <= compress;
      // Every record of a head entry is written or held, so the encoder is idle next only when
      // no entry is left, none was at the head, and no tag was held to be released
      idle_reg <= (slot_count_next == 2'd0) && !head_valid_reg && (held_count_reg == HELD_NONE);
    end
  end

  always @(posedge clk) begin
    held_0_reg <= accept_2 ? step_held_0[3] : accept_1 ? step_held_0[2] : step_held_0[1];
    held_0_short_reg <= accept_2 ? step_held_0_short[3] : accept_1 ? step_held_0_short[2] : step_held_0_short[1];
    held_1_reg <= accept_2 ? step_held_1[3] : accept_1 ? step_held_1[2] : step_held_1[1];
    out_0_record_reg <= coded_0;
    out_1_record_reg <= coded_1;
  end

  // Stamp the held tags and the output with the arrival of their oldest record. Any record
  // written while tags are held starts with those tags, so the held stamp covers it. The
  // output stamp is loaded in every clock and read only with a valid output.
  always @(posedge clk) begin
    if (hold_new) begin
      held_stamp_reg <= head_stamp_reg;
    end
    out_stamp_reg <= (held_count_reg != HELD_NONE) ? held_stamp_reg : head_stamp_reg;
  end

  // Plain records pass straight through once the coder is empty
  assign out_0_valid = plain_pass ? in_0_valid : out_0_valid_reg;
  assign out_1_valid = plain_pass ? in_1_valid : out_1_valid_reg;
  assign out_0_record = plain_pass ? in_0_record : out_0_record_reg;
  assign out_1_record = plain_pass ? in_1_record : out_1_record_reg;
  assign out_saved = plain_pass ? 2'd0 : out_saved_reg;

  assign released = released_reg;
  assign held_count = held_count_reg;
  assign oldest_valid = out_0_valid_reg || (held_count_reg != HELD_NONE) || (head_valid_reg && head_record_0_valid_reg);
  assign oldest_stamp = out_0_valid_reg ? out_stamp_reg : (held_count_reg != HELD_NONE) ? held_stamp_reg : head_stamp_reg;
  assign idle = idle_reg;

endmodule
