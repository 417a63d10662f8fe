// Compression encoder unbounded proof harness

`include "hl_defs.vh"

module track_harness #(
    parameter int TIME_WIDTH  = 10,
    parameter int SHORT_BITS  = 2,
    parameter int LONG_BITS   = 4,
    parameter int BLOCK_BITS  = 2,
    parameter int COUNT_WIDTH = 5,
    parameter int STAMP_WIDTH = 2
) (
    input logic                   clk,
    input logic                   clear,
    input logic                   compress,
    input logic                   release_held,
    input logic                   in_0_valid,
    input logic                   in_0_special,
    input logic                   in_0_overflow,
    input logic [            4:0] in_0_source,
    input logic [ TIME_WIDTH-1:0] in_0_time,
    input logic                   in_1_valid,
    input logic                   in_1_special,
    input logic                   in_1_overflow,
    input logic [            4:0] in_1_source,
    input logic [ TIME_WIDTH-1:0] in_1_time,
    input logic [ TIME_WIDTH-1:0] in_time,
    input logic [STAMP_WIDTH-1:0] in_stamp,
    input logic                   pick,
    input logic                   pick_second,
    input logic                   watch
);

  localparam logic [1:0] TRACK_WAIT = 2'd0;
  localparam logic [1:0] TRACK_INSIDE = 2'd1;
  localparam logic [1:0] TRACK_DONE = 2'd2;

  // Build the records the intake can send, every other bit constant
  function automatic logic [63:0] build_record(input logic special, input logic overflow, input logic [4:0] source,
                                               input logic [TIME_WIDTH-1:0] time_value);
    if (!special) begin
      return {1'b0, source, {(58 - TIME_WIDTH) {1'b0}}, time_value};
    end
    return {
      1'b1, overflow ? `HL_KIND_OVERFLOW : `HL_KIND_ROLLOVER, source[3:0], {(56 - TIME_WIDTH) {1'b0}}, time_value
    };
  endfunction

  function automatic logic buildable(input logic [63:0] record);
    return record == build_record(
        record[63],
        record[62:60] == `HL_KIND_OVERFLOW,
        record[63] ? {1'b0, record[59:56]} : record[62:58],
        record[TIME_WIDTH-1:0]
    );
  endfunction

  function automatic logic is_overflow(input logic [63:0] record);
    return record[63] && record[62:60] == `HL_KIND_OVERFLOW;
  endfunction

  function automatic logic [TIME_WIDTH-1:0] time_of(input logic [63:0] record);
    return record[TIME_WIDTH-1:0];
  endfunction

  logic [63:0] in_0_record;
  logic [63:0] in_1_record;

  assign in_0_record = build_record(in_0_special, in_0_overflow, in_0_source, in_0_time);
  assign in_1_record = build_record(in_1_special, in_1_overflow, in_1_source, in_1_time);

  logic                   rst_n;
  logic                   in_ready;
  logic                   out_0_valid;
  logic [           63:0] out_0_record;
  logic                   out_1_valid;
  logic [           63:0] out_1_record;
  logic [            1:0] out_saved;
  logic                   released;
  logic [            1:0] held_count;
  logic                   oldest_valid;
  logic [STAMP_WIDTH-1:0] oldest_stamp;
  logic                   idle;

  hl_cmp #(
      .TIME_WIDTH (TIME_WIDTH),
      .SHORT_BITS (SHORT_BITS),
      .LONG_BITS  (LONG_BITS),
      .BLOCK_BITS (BLOCK_BITS),
      .STAMP_WIDTH(STAMP_WIDTH)
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .compress    (compress),
      .release_held(release_held),
      .in_0_valid  (in_0_valid),
      .in_0_record (in_0_record),
      .in_1_valid  (in_1_valid),
      .in_1_record (in_1_record),
      .in_time     (in_time),
      .in_stamp    (in_stamp),
      .in_ready    (in_ready),
      .out_0_valid (out_0_valid),
      .out_0_record(out_0_record),
      .out_1_valid (out_1_valid),
      .out_1_record(out_1_record),
      .out_saved   (out_saved),
      .released    (released),
      .held_count  (held_count),
      .oldest_valid(oldest_valid),
      .oldest_stamp(oldest_stamp),
      .idle        (idle)
  );

  // Reset in the first step only
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  assign rst_n = !first_step;

  // Take two records in a clock only as an overflow record and its flagged tag. The tag's
  // time also comes on its own port, which is free without a tag.
  always @* begin
    assume (!in_1_valid || (in_0_valid && in_0_special && in_0_overflow && !in_1_special));
    assume (!(in_0_valid && !in_0_special) || in_time == in_0_time);
    assume (!in_1_valid || in_time == in_1_time);
  end

  logic live;
  logic take_0;
  logic take_1;
  logic take_tag;
  logic [TIME_WIDTH-1:0] take_tag_time;
  logic [COUNT_WIDTH-1:0] taken_now;

  assign live = rst_n && !clear;
  assign take_0 = live && in_ready && in_0_valid;
  assign take_1 = take_0 && in_1_valid;
  assign take_tag = (take_0 && !in_0_special) || (take_1 && !in_1_special);
  assign take_tag_time = (take_1 && !in_1_special) ? in_1_time : in_0_time;
  assign taken_now = COUNT_WIDTH'(take_0) + COUNT_WIDTH'(take_1);

  // Decode the outputs as the host would

  logic [COUNT_WIDTH-1:0] in_flight_reg;
  logic [ TIME_WIDTH-1:0] reference_reg;
  logic                   known_reg;
  logic [ BLOCK_BITS-1:0] slot_reg;
  logic                   full_seen_reg;

  logic [            1:0] out_0_count;
  logic                   out_0_full;
  logic                   out_0_coded;
  logic [           63:0] out_0_tag       [0:2];
  logic [ TIME_WIDTH-1:0] out_0_reference;
  logic                   out_0_formed;
  logic [            1:0] out_1_count;
  logic                   out_1_full;
  logic                   out_1_coded;
  logic [           63:0] out_1_tag       [0:2];
  logic [ TIME_WIDTH-1:0] out_1_reference;
  logic                   out_1_formed;
  logic [ TIME_WIDTH-1:0] reference_mid;

  assign reference_mid = out_0_valid ? out_0_reference : reference_reg;

  track_decode #(
      .TIME_WIDTH(TIME_WIDTH),
      .SHORT_BITS(SHORT_BITS),
      .LONG_BITS (LONG_BITS)
  ) u_decode_0 (
      .record        (out_0_record),
      .reference     (reference_reg),
      .count         (out_0_count),
      .full          (out_0_full),
      .coded         (out_0_coded),
      .tag_0         (out_0_tag[0]),
      .tag_1         (out_0_tag[1]),
      .tag_2         (out_0_tag[2]),
      .reference_next(out_0_reference),
      .well_formed   (out_0_formed)
  );

  track_decode #(
      .TIME_WIDTH(TIME_WIDTH),
      .SHORT_BITS(SHORT_BITS),
      .LONG_BITS (LONG_BITS)
  ) u_decode_1 (
      .record        (out_1_record),
      .reference     (reference_mid),
      .count         (out_1_count),
      .full          (out_1_full),
      .coded         (out_1_coded),
      .tag_0         (out_1_tag[0]),
      .tag_1         (out_1_tag[1]),
      .tag_2         (out_1_tag[2]),
      .reference_next(out_1_reference),
      .well_formed   (out_1_formed)
  );

  logic [COUNT_WIDTH-1:0] count_0;
  logic [COUNT_WIDTH-1:0] count_1;
  logic [COUNT_WIDTH-1:0] decoded_now;

  assign count_0 = out_0_valid ? COUNT_WIDTH'(out_0_count) : '0;
  assign count_1 = out_1_valid ? COUNT_WIDTH'(out_1_count) : '0;
  assign decoded_now = count_0 + count_1;

  // Keep the block state of each record written
  logic                  full_seen_0;
  logic                  known_0;
  logic [BLOCK_BITS-1:0] slot_0;
  logic                  full_seen_1;
  logic                  known_1;
  logic [BLOCK_BITS-1:0] slot_1;
  logic                  coded_early_0;
  logic                  coded_early_1;

  always_comb begin
    slot_0 = slot_reg;
    full_seen_0 = full_seen_reg;
    known_0 = known_reg;
    coded_early_0 = out_0_valid && out_0_coded && !(full_seen_reg && known_reg);
    if (out_0_valid) begin
      slot_0 = slot_reg + 1'b1;
      full_seen_0 = (full_seen_reg || out_0_full) && slot_0 != '0;
      known_0 = known_reg || out_0_full || out_0_coded;
    end
    slot_1 = slot_0;
    full_seen_1 = full_seen_0;
    known_1 = known_0;
    coded_early_1 = out_1_valid && out_1_coded && !(full_seen_0 && known_0);
    if (out_1_valid) begin
      slot_1 = slot_0 + 1'b1;
      full_seen_1 = (full_seen_0 || out_1_full) && slot_1 != '0;
      known_1 = known_0 || out_1_full || out_1_coded;
    end
  end

  // Follow one record the solver picks as it is taken. Any record can be picked, so a pass covers
  // every record.
  logic [            1:0] track_state_reg;
  logic [COUNT_WIDTH-1:0] track_ahead_reg;
  logic [           63:0] track_record_reg;
  logic [STAMP_WIDTH-1:0] track_stamp_reg;
  logic                   pick_now;
  logic                   track_now;
  logic [COUNT_WIDTH-1:0] track_index;
  logic [           63:0] track_record;
  logic                   track_out;
  logic [COUNT_WIDTH-1:0] track_index_1;
  logic [           63:0] track_seen;

  assign pick_now = live && track_state_reg == TRACK_WAIT && pick && take_0 && (!pick_second || take_1);
  assign track_now = live && (track_state_reg == TRACK_INSIDE || pick_now);
  assign track_index = pick_now ? in_flight_reg + COUNT_WIDTH'(pick_second) : track_ahead_reg;
  assign track_record = pick_now ? (pick_second ? in_1_record : in_0_record) : track_record_reg;
  assign track_out = track_now && track_index < decoded_now;
  assign track_index_1 = track_index - count_0;

  always_comb begin
    if (track_index < count_0) begin
      track_seen = out_0_tag[track_index[1:0]];
    end else begin
      track_seen = out_1_tag[track_index_1[1:0]];
    end
  end

  // Watch one rise of the mode for its first tag. The solver may skip a rise, so every rise is
  // watched in some trace.
  logic                   compress_previous_reg;
  logic                   watch_reg;
  logic [COUNT_WIDTH-1:0] watch_ahead_reg;
  logic                   rise;
  logic                   watch_start;
  logic                   watch_now;
  logic [COUNT_WIDTH-1:0] watch_ahead;
  logic                   watch_coded_0;
  logic                   watch_mid;
  logic                   watch_coded_1;
  logic                   watch_next;

  assign rise = live && compress && !compress_previous_reg;
  assign watch_start = rise && watch && !watch_reg;
  assign watch_now = live && (watch_reg || watch_start);
  assign watch_ahead = watch_start ? in_flight_reg : watch_ahead_reg;
  assign watch_coded_0 = watch_now && out_0_valid && out_0_coded && watch_ahead < count_0;
  assign watch_mid = watch_now && !(out_0_valid && out_0_full && watch_ahead == '0);
  assign watch_coded_1 = watch_mid && out_1_valid && out_1_coded && watch_ahead < count_0 + count_1;
  assign watch_next = watch_mid && !(out_1_valid && out_1_full && watch_ahead <= count_0);

  // Follow the last tag taken, across clears as the encoder's reference does
  logic                  taken_any_reg;
  logic [TIME_WIDTH-1:0] last_taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_any_reg <= 1'b0;
    end else if (take_tag) begin
      taken_any_reg  <= 1'b1;
      last_taken_reg <= take_tag_time;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_flight_reg <= '0;
      known_reg <= 1'b0;
      slot_reg <= '0;
      full_seen_reg <= 1'b0;
      track_state_reg <= TRACK_WAIT;
      compress_previous_reg <= 1'b0;
      watch_reg <= 1'b0;
    end else begin
      in_flight_reg <= in_flight_reg + taken_now - decoded_now;
      reference_reg <= out_1_valid ? out_1_reference : reference_mid;
      known_reg <= known_1;
      slot_reg <= slot_1;
      full_seen_reg <= full_seen_1;
      compress_previous_reg <= compress;
      if (track_out) begin
        track_state_reg <= TRACK_DONE;
      end else if (track_now) begin
        track_state_reg  <= TRACK_INSIDE;
        track_ahead_reg  <= track_index - decoded_now;
        track_record_reg <= track_record;
        track_stamp_reg  <= pick_now ? in_stamp : track_stamp_reg;
      end
      watch_reg <= watch_next;
      watch_ahead_reg <= (watch_ahead > decoded_now) ? watch_ahead - decoded_now : '0;
    end
  end

  // Properties

  // Check each record's layout, and that no coded record comes before its block's first full tag
  always @(posedge clk) begin
    if (live) begin
      assert (!out_0_valid || out_0_formed);
      assert (!out_1_valid || out_1_formed);
      assert (!out_1_valid || out_0_valid);
      assert (!coded_early_0 && !coded_early_1);
    end
  end

  // Check that the followed record comes out in its place and decodes to itself
  always @(posedge clk) begin
    if (live && track_out) begin
      assert (track_seen == track_record);
    end
  end

  // Check that no more records come out than went in
  always @(posedge clk) begin
    if (live) begin
      assert (decoded_now <= in_flight_reg + taken_now);
    end
  end

  // Check that the saved count is the tags written less the records that carry them
  always @(posedge clk) begin
    if (live) begin
      assert (COUNT_WIDTH'(out_saved) == decoded_now - COUNT_WIDTH'(out_0_valid) - COUNT_WIDTH'(out_1_valid));
    end
  end

  // Check that the first tag after the mode is turned on is full
  always @(posedge clk) begin
    if (live) begin
      assert (!watch_coded_0 && !watch_coded_1);
    end
  end

  // Check that an idle encoder holds nothing
  always @(posedge clk) begin
    if (rst_n && idle) begin
      assert (in_flight_reg == '0);
      assert (u_cmp.held_count_reg == 2'd0);
      assert (!u_cmp.head_valid_reg);
      assert (!u_cmp.out_0_valid_reg);
    end
  end

  // Invariants

  // Decode the output registers alone, to find the state behind them
  logic                   reg_0_valid;
  logic                   reg_1_valid;
  logic [            1:0] reg_0_count;
  logic                   reg_0_full;
  logic                   reg_0_coded;
  logic [ TIME_WIDTH-1:0] reg_0_reference;
  logic                   reg_0_formed;
  logic [            1:0] reg_1_count;
  logic                   reg_1_full;
  logic                   reg_1_coded;
  logic [ TIME_WIDTH-1:0] reg_1_reference;
  logic                   reg_1_formed;
  logic [           63:0] reg_0_tag         [0:2];
  logic [           63:0] reg_1_tag         [0:2];
  logic [ TIME_WIDTH-1:0] reg_reference_mid;
  logic [ TIME_WIDTH-1:0] behind_reference;
  logic                   behind_known;
  logic                   behind_full_seen;
  logic [COUNT_WIDTH-1:0] behind_count;
  logic [COUNT_WIDTH-1:0] reg_count_0;

  assign reg_0_valid = u_cmp.out_0_valid_reg;
  assign reg_1_valid = u_cmp.out_1_valid_reg;
  assign reg_reference_mid = reg_0_valid ? reg_0_reference : reference_reg;

  track_decode #(
      .TIME_WIDTH(TIME_WIDTH),
      .SHORT_BITS(SHORT_BITS),
      .LONG_BITS (LONG_BITS)
  ) u_decode_reg_0 (
      .record        (u_cmp.out_0_record_reg),
      .reference     (reference_reg),
      .count         (reg_0_count),
      .full          (reg_0_full),
      .coded         (reg_0_coded),
      .tag_0         (reg_0_tag[0]),
      .tag_1         (reg_0_tag[1]),
      .tag_2         (reg_0_tag[2]),
      .reference_next(reg_0_reference),
      .well_formed   (reg_0_formed)
  );

  track_decode #(
      .TIME_WIDTH(TIME_WIDTH),
      .SHORT_BITS(SHORT_BITS),
      .LONG_BITS (LONG_BITS)
  ) u_decode_reg_1 (
      .record        (u_cmp.out_1_record_reg),
      .reference     (reg_reference_mid),
      .count         (reg_1_count),
      .full          (reg_1_full),
      .coded         (reg_1_coded),
      .tag_0         (reg_1_tag[0]),
      .tag_1         (reg_1_tag[1]),
      .tag_2         (reg_1_tag[2]),
      .reference_next(reg_1_reference),
      .well_formed   (reg_1_formed)
  );

  assign reg_count_0 = reg_0_valid ? COUNT_WIDTH'(reg_0_count) : '0;
  assign behind_count = reg_count_0 + (reg_1_valid ? COUNT_WIDTH'(reg_1_count) : '0);
  assign behind_reference = reg_1_valid ? reg_1_reference : reg_reference_mid;

  always_comb begin
    behind_known = known_reg;
    behind_full_seen = full_seen_reg;
    if (reg_0_valid) begin
      behind_known = behind_known || reg_0_full || reg_0_coded;
      behind_full_seen = (behind_full_seen || reg_0_full) && slot_reg + 1'b1 != '0;
    end
    if (reg_1_valid) begin
      behind_known = behind_known || reg_1_full || reg_1_coded;
      behind_full_seen = (behind_full_seen || reg_1_full) && slot_reg + 2'd2 != '0;
    end
  end

  // Find the held tags' times from the reference behind the output registers
  logic [           1:0] held;
  logic [          29:0] held_0;
  logic [          29:0] held_1;
  logic [TIME_WIDTH-1:0] held_0_time;
  logic [TIME_WIDTH-1:0] held_1_time;
  logic [TIME_WIDTH-1:0] held_reference;

  assign held = u_cmp.held_count_reg;
  assign held_0 = u_cmp.held_0_reg;
  assign held_1 = u_cmp.held_1_reg;
  assign held_0_time = behind_reference + held_0[TIME_WIDTH-1:0];
  assign held_1_time = held_0_time + held_1[TIME_WIDTH-1:0];
  assign held_reference = (held == 2'd2) ? held_1_time : (held == 2'd1) ? held_0_time : behind_reference;

  // Find the queue's tags and their places
  logic                   head_0;
  logic                   head_1;
  logic                   tail_0;
  logic                   tail_1;
  logic                   head_tag;
  logic                   tail_tag;
  logic [ TIME_WIDTH-1:0] head_time;
  logic [ TIME_WIDTH-1:0] tail_time;
  logic [COUNT_WIDTH-1:0] head_start;
  logic [COUNT_WIDTH-1:0] tail_start;
  logic [COUNT_WIDTH-1:0] queue_end;

  assign head_0 = u_cmp.head_valid_reg && u_cmp.head_record_0_valid_reg;
  assign head_1 = u_cmp.head_valid_reg && u_cmp.head_record_1_valid_reg;
  assign tail_0 = u_cmp.tail_valid_reg;
  assign tail_1 = u_cmp.tail_valid_reg && u_cmp.tail_record_1_valid_reg;
  assign head_tag = (head_0 && u_cmp.head_tag_0_reg) || (head_1 && u_cmp.head_tag_1_reg);
  assign tail_tag = (tail_0 && u_cmp.tail_tag_0_reg) || (tail_1 && u_cmp.tail_tag_1_reg);
  assign head_time = time_of((head_0 && u_cmp.head_tag_0_reg) ? u_cmp.head_record_0_reg : u_cmp.head_record_1_reg);
  assign tail_time = time_of(u_cmp.tail_tag_0_reg ? u_cmp.tail_record_0_reg : u_cmp.tail_record_1_reg);
  assign head_start = behind_count + COUNT_WIDTH'(held);
  assign tail_start = head_start + COUNT_WIDTH'(head_0) + COUNT_WIDTH'(head_1);
  assign queue_end = tail_start + COUNT_WIDTH'(tail_0) + COUNT_WIDTH'(tail_1);

  // Work out the deltas the queue's tags must carry
  logic [TIME_WIDTH-1:0] head_delta;
  logic [TIME_WIDTH-1:0] tail_delta;
  logic                  head_chained;
  logic                  tail_chained;

  assign head_delta   = head_time - held_reference;
  assign tail_delta   = tail_time - (head_tag ? head_time : held_reference);
  assign head_chained = head_tag && behind_known;
  assign tail_chained = tail_tag && (head_tag || behind_known);

  function automatic logic delta_right(input logic [TIME_WIDTH-1:0] delta, input logic [23:0] stored,
                                       input logic short_flag, input logic long_flag);
    return short_flag == (delta[TIME_WIDTH-1:SHORT_BITS] == '0) && long_flag == (delta[TIME_WIDTH-1:LONG_BITS] == '0) &&
        (!long_flag || stored == 24'(delta));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Counts and queue shape
      assert (in_flight_reg == queue_end);
      assert (u_cmp.slot_count_reg == 2'(u_cmp.head_valid_reg) + 2'(u_cmp.tail_valid_reg));
      assert (!u_cmp.tail_valid_reg || u_cmp.head_valid_reg);
      assert (!(u_cmp.tail_valid_reg && u_cmp.rest_valid));
      assert (u_cmp.idle_reg == (u_cmp.slot_count_reg == 2'd0 && held == 2'd0 && !reg_0_valid));
      assert (!reg_1_valid || reg_0_valid);
      assert (held != 2'd3);
      assert (u_cmp.compress_previous_reg == compress_previous_reg);

      // Queue records
      assert (!head_1 || head_0);
      assert (!head_0 || (buildable(u_cmp.head_record_0_reg) && u_cmp.head_tag_0_reg == !u_cmp.head_record_0_reg[63]));
      assert (!head_1 || (buildable(u_cmp.head_record_1_reg) && u_cmp.head_tag_1_reg == !u_cmp.head_record_1_reg[63]));
      assert (!head_1 || (is_overflow(u_cmp.head_record_0_reg) && !u_cmp.head_record_1_reg[63]));
      assert (!tail_0 || (buildable(u_cmp.tail_record_0_reg) && u_cmp.tail_tag_0_reg == !u_cmp.tail_record_0_reg[63]));
      assert (!tail_1 || (buildable(u_cmp.tail_record_1_reg) && u_cmp.tail_tag_1_reg == !u_cmp.tail_record_1_reg[63]));
      assert (!tail_1 || (is_overflow(u_cmp.tail_record_0_reg) && !u_cmp.tail_record_1_reg[63]));
      assert (!u_cmp.head_valid_reg || u_cmp.head_delta_reg[23:LONG_BITS] == '0);
      assert (!tail_0 || u_cmp.tail_delta_reg[23:LONG_BITS] == '0);

      // Output registers
      assert (!reg_0_valid || reg_0_formed);
      assert (!reg_1_valid || reg_1_formed);
      assert (COUNT_WIDTH'(u_cmp.out_saved_reg) == behind_count - COUNT_WIDTH'(reg_0_valid) - COUNT_WIDTH'(reg_1_valid));

      // Held tags
      assert (held == 2'd0 || (!held_0[28] && held_0[23:LONG_BITS] == '0 &&
                               u_cmp.held_0_short_reg == (held_0[23:SHORT_BITS] == '0)));
      assert (held != 2'd2 || (u_cmp.held_0_short_reg && !held_1[28] && held_1[23:SHORT_BITS] == '0));

      // Anchor, block and reference
      assert (u_cmp.number_reg == slot_reg + BLOCK_BITS'(reg_0_valid) + BLOCK_BITS'(reg_1_valid));
      assert (behind_known || (u_cmp.anchor_reg && held == 2'd0));
      assert (held == 2'd0 || !u_cmp.anchor_reg);
      assert (u_cmp.anchor_reg || behind_full_seen);
      assert (!head_chained || delta_right(
          head_delta, u_cmp.head_delta_reg, u_cmp.head_short_reg, u_cmp.head_long_reg
      ));
      assert (!tail_chained || delta_right(
          tail_delta, u_cmp.tail_delta_reg, u_cmp.tail_short_reg, u_cmp.tail_long_reg
      ));
      assert (!taken_any_reg || ({u_cmp.reference_high_reg, u_cmp.reference_low_reg} == last_taken_reg &&
                                 u_cmp.reference_high_next_reg == u_cmp.reference_high_reg + 1'b1));
      assert (!(in_flight_reg == '0 && known_reg) || (taken_any_reg && reference_reg == last_taken_reg));
      assert (!(tail_tag || head_tag || behind_known) ||
              (taken_any_reg && last_taken_reg == (tail_tag ? tail_time : head_tag ? head_time : held_reference)));
    end
  end

  // Check the followed record at its place inside the encoder
  logic [COUNT_WIDTH-1:0] track_ahead;

  assign track_ahead = track_ahead_reg;

  always @(posedge clk) begin
    if (rst_n && track_state_reg == TRACK_INSIDE) begin
      assert (track_ahead < in_flight_reg);
      assert (buildable(track_record_reg));
      if (track_ahead == behind_count && held != 2'd0) begin
        assert (!track_record_reg[63] && held_0[29] == track_record_reg[62] && held_0[27:24] == track_record_reg[61:58] &&
                held_0_time == time_of(track_record_reg));
      end
      if (track_ahead == behind_count + 1'b1 && held == 2'd2) begin
        assert (!track_record_reg[63] && held_1[29] == track_record_reg[62] && held_1[27:24] == track_record_reg[61:58] &&
                held_1_time == time_of(track_record_reg));
      end
      if (track_ahead == behind_count && held != 2'd0) begin
        assert (u_cmp.held_stamp_reg == track_stamp_reg);
      end
      if (track_ahead >= head_start && track_ahead < tail_start) begin
        assert (u_cmp.head_stamp_reg == track_stamp_reg);
      end
      if (track_ahead >= tail_start && track_ahead < queue_end) begin
        assert (u_cmp.tail_stamp_reg == track_stamp_reg);
      end
      if (track_ahead == head_start && head_0) begin
        assert (u_cmp.head_record_0_reg == track_record_reg);
      end
      if (track_ahead == head_start + 1'b1 && head_1) begin
        assert (u_cmp.head_record_1_reg == track_record_reg);
      end
      if (track_ahead == tail_start && tail_0) begin
        assert (u_cmp.tail_record_0_reg == track_record_reg);
      end
      if (track_ahead == tail_start + 1'b1 && tail_1) begin
        assert (u_cmp.tail_record_1_reg == track_record_reg);
      end
      if (track_ahead < reg_count_0) begin
        assert (reg_0_tag[track_ahead[1:0]] == track_record_reg);
      end else if (track_ahead < behind_count) begin
        assert (reg_1_tag[2'(track_ahead-reg_count_0)] == track_record_reg);
      end
    end
  end

  // Check that the oldest stamp is the arrival of the oldest record inside, when that is the followed one
  always @(posedge clk) begin
    if (rst_n && track_state_reg == TRACK_INSIDE && track_ahead_reg == '0) begin
      assert (oldest_valid && oldest_stamp == track_stamp_reg);
    end
  end

  // Check that a watched rise still gets its full tag, seen from behind the output registers
  logic [COUNT_WIDTH-1:0] watch_behind;
  logic                   watch_passed;

  assign watch_behind = (watch_ahead_reg > behind_count) ? watch_ahead_reg - behind_count : '0;
  assign watch_passed = (reg_0_valid && reg_0_full && watch_ahead_reg == '0) ||
                        (reg_1_valid && reg_1_full && watch_ahead_reg <= reg_count_0);

  always @(posedge clk) begin
    if (rst_n && watch_reg) begin
      assert (watch_ahead_reg <= in_flight_reg);
      assert (!(reg_0_valid && reg_0_coded && watch_ahead_reg < reg_count_0));
      assert (!(reg_1_valid && reg_1_coded && watch_ahead_reg < behind_count) || watch_passed);
      if (!watch_passed) begin
        if (watch_behind == '0) begin
          assert (held == 2'd0);
          assert (u_cmp.anchor_reg || (u_cmp.head_valid_reg && u_cmp.head_first_on_reg) ||
                  (!u_cmp.head_valid_reg && u_cmp.mode_on_reg));
        end else begin
          assert ((watch_ahead_reg == head_start && u_cmp.head_valid_reg && u_cmp.head_first_on_reg) ||
                  (watch_ahead_reg == tail_start && u_cmp.tail_valid_reg && u_cmp.tail_first_on_reg) ||
                  (watch_ahead_reg == queue_end && u_cmp.mode_on_reg));
        end
      end
    end
  end

`ifdef TRACK_COVER
  // Reach the places the followed record and the watch can take
  always @(posedge clk) begin
    if (live) begin
      cover (track_out && track_index == 2'd2 && out_0_valid && out_0_record[62:60] == `HL_KIND_TRIPLE && out_0_record[63]);
      cover (track_out && track_index >= count_0 && out_1_coded && track_state_reg == TRACK_INSIDE);
      cover (track_state_reg == TRACK_INSIDE && track_ahead_reg == behind_count + 1'b1 && held == 2'd2);
      cover (track_out && released && out_0_coded);
      cover (watch_reg && out_0_valid && out_0_coded && watch_ahead_reg >= count_0);
      cover (watch_reg && !watch_next && out_1_valid && out_1_full && out_0_valid && !out_0_full);
      cover (out_0_valid && out_0_coded && slot_reg == '1 && out_1_valid && out_1_full);
      cover (track_state_reg == TRACK_DONE && idle && taken_any_reg && in_flight_reg == '0 && !compress);
    end
    if (rst_n) begin
      cover (clear && held == 2'd2 && u_cmp.head_valid_reg);
      cover (track_state_reg == TRACK_INSIDE && track_ahead_reg == '0 && behind_count == '0 && held == 2'd2 &&
             u_cmp.head_valid_reg);
    end
  end
`endif

endmodule
