// Stream compression cover points

`include "hl_defs.vh"

module hl_cmp_cover #(
    parameter int BLOCK_BITS = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        compress,
    input logic                        in_ready,
    input logic                        in_0_valid,
    input logic [`HL_RECORD_WIDTH-1:0] in_0_record,
    input logic                        in_1_valid,
    input logic [`HL_RECORD_WIDTH-1:0] in_1_record,
    input logic                        out_0_valid,
    input logic [`HL_RECORD_WIDTH-1:0] out_0_record,
    input logic                        out_1_valid,
    input logic [`HL_RECORD_WIDTH-1:0] out_1_record,
    input logic                        released,
    input logic [                 1:0] held_count,
    input logic                        rest_valid,
    input logic                        take
);

  typedef enum logic [1:0] {
    FIRST_OTHER,
    FIRST_ROLLOVER,
    FIRST_OVERFLOW
  } first_slot_t;

  // Mode of every tag taken and not yet written
  bit                    tag_compressed    [ $];
  longint unsigned       tags_taken;
  longint unsigned       tags_written;
  longint unsigned       slot;
  first_slot_t           block_first;
  bit                    block_tag_seen;
  bit                    reset_due;
  bit                    mode_on_due;
  longint unsigned       mode_on_index;
  bit                    compress_previous;
  logic            [1:0] held_previous;

  bit                    triple_written;
  bit                    pair_written;
  bit                    single_written;
  bit                    anchor_overflow;
  bit                    anchor_rollover;
  bit                    anchor_reset;
  bit                    anchor_mode_on;
  bit                    flush_one_held;
  bit                    flush_two_held;
  bit                    off_held;
  bit                    queued_behind_rest;
  int unsigned           hits              [11];

  function automatic bit is_kind(input logic [`HL_RECORD_WIDTH-1:0] record, input logic [2:0] kind);
    return record[`HL_REC_SPECIAL_BIT] && record[`HL_REC_KIND_MSB:`HL_REC_KIND_LSB] == kind;
  endfunction

  function automatic longint unsigned tags_in(input logic [`HL_RECORD_WIDTH-1:0] record);
    if (!record[`HL_REC_SPECIAL_BIT]) return 1;
    case (record[`HL_REC_KIND_MSB:`HL_REC_KIND_LSB])
      `HL_KIND_TRIPLE: return 3;
      `HL_KIND_PAIR:   return 2;
      `HL_KIND_SINGLE: return 1;
      default:         return 0;
    endcase
  endfunction

  // Place one written record in its block and match its tags to their intake
  task automatic write_record(input logic [`HL_RECORD_WIDTH-1:0] record);
    longint unsigned count;
    bit compressed;
    count = tags_in(record);

    if (slot % (1 << BLOCK_BITS) == 0) begin
      block_first = is_kind(record, `HL_KIND_OVERFLOW) ? FIRST_OVERFLOW :
          is_kind(record, `HL_KIND_ROLLOVER) ? FIRST_ROLLOVER : FIRST_OTHER;
      block_tag_seen = 1'b0;
    end

    // Judge the anchors on a full tag
    if (!record[`HL_REC_SPECIAL_BIT]) begin
      compressed = tag_compressed.size() != 0 && tag_compressed[0];
      if (compressed && !block_tag_seen && block_first == FIRST_OVERFLOW) anchor_overflow = 1'b1;
      if (compressed && !block_tag_seen && block_first == FIRST_ROLLOVER) anchor_rollover = 1'b1;
      if (compressed && reset_due && tags_written == 0) anchor_reset = 1'b1;
      if (compressed && mode_on_due && tags_written == mode_on_index && block_tag_seen) anchor_mode_on = 1'b1;
    end

    if (is_kind(record, `HL_KIND_TRIPLE)) triple_written = 1'b1;
    if (is_kind(record, `HL_KIND_PAIR)) pair_written = 1'b1;
    if (is_kind(record, `HL_KIND_SINGLE)) single_written = 1'b1;

    for (longint unsigned index = 0; index < count; index++) begin
      if (tag_compressed.size() != 0) void'(tag_compressed.pop_front());
    end
    if (count != 0) begin
      block_tag_seen = 1'b1;
      reset_due = 1'b0;
      if (mode_on_due && tags_written + count > mode_on_index) mode_on_due = 1'b0;
    end
    tags_written += count;
    slot++;
  endtask

  always @(posedge clk) begin
    logic [`HL_RECORD_WIDTH-1:0] last;
    triple_written = 1'b0;
    pair_written = 1'b0;
    single_written = 1'b0;
    anchor_overflow = 1'b0;
    anchor_rollover = 1'b0;
    anchor_reset = 1'b0;
    anchor_mode_on = 1'b0;
    flush_one_held = 1'b0;
    flush_two_held = 1'b0;
    off_held = 1'b0;
    queued_behind_rest = 1'b0;

    if (!rst_n || clear) begin
      // Only a DMA soft reset that finds compression on and tags taken arms the reset anchor
      reset_due = rst_n && compress && tags_taken != 0;
      tag_compressed.delete();
      tags_taken = 0;
      tags_written = 0;
      slot = 0;
      block_first = FIRST_OTHER;
      block_tag_seen = 1'b0;
      mode_on_due = 1'b0;
    end else begin
      // Mark the first tag of the new mode
      if (compress && !compress_previous) begin
        mode_on_due   = 1'b1;
        mode_on_index = tags_taken;
      end
      off_held = compress_previous && !compress && held_count != 2'd0;
      queued_behind_rest = rest_valid && take;

      // Take the intake
      if (in_ready && in_0_valid) begin
        if (!in_0_record[`HL_REC_SPECIAL_BIT]) begin
          tag_compressed.push_back(compress);
          tags_taken++;
        end
        if (in_1_valid && !in_1_record[`HL_REC_SPECIAL_BIT]) begin
          tag_compressed.push_back(compress);
          tags_taken++;
        end
      end

      // Follow the written records
      if (out_0_valid) write_record(out_0_record);
      if (out_1_valid) write_record(out_1_record);

      // Only a release leaves a single as the last record of a clock, and only a release
      // leaves a pair there after two held tags
      last = out_1_valid ? out_1_record : out_0_record;
      flush_one_held = released && out_0_valid && is_kind(last, `HL_KIND_SINGLE);
      flush_two_held = released && out_0_valid && is_kind(last, `HL_KIND_PAIR) && held_previous == 2'd2;
    end

    compress_previous = rst_n && compress;
    held_previous = rst_n ? held_count : 2'd0;
  end

  cover_triple :
  cover property (@(posedge clk) disable iff (!rst_n) triple_written) hits[0]++;
  cover_pair :
  cover property (@(posedge clk) disable iff (!rst_n) pair_written) hits[1]++;
  cover_single :
  cover property (@(posedge clk) disable iff (!rst_n) single_written) hits[2]++;
  cover_anchor_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) anchor_overflow) hits[3]++;
  cover_anchor_rollover :
  cover property (@(posedge clk) disable iff (!rst_n) anchor_rollover) hits[4]++;
  cover_anchor_reset :
  cover property (@(posedge clk) disable iff (!rst_n) anchor_reset) hits[5]++;
  cover_anchor_mode_on :
  cover property (@(posedge clk) disable iff (!rst_n) anchor_mode_on) hits[6]++;
  cover_flush_one_held :
  cover property (@(posedge clk) disable iff (!rst_n) flush_one_held) hits[7]++;
  cover_flush_two_held :
  cover property (@(posedge clk) disable iff (!rst_n) flush_two_held) hits[8]++;
  cover_off_held :
  cover property (@(posedge clk) disable iff (!rst_n) off_held) hits[9]++;
  cover_queued_behind_rest :
  cover property (@(posedge clk) disable iff (!rst_n) queued_behind_rest) hits[10]++;

  final begin
    hl_cover_pkg::record("cmp-triple", hits[0]);
    hl_cover_pkg::record("cmp-pair", hits[1]);
    hl_cover_pkg::record("cmp-single", hits[2]);
    hl_cover_pkg::record("cmp-anchor-overflow", hits[3]);
    hl_cover_pkg::record("cmp-anchor-rollover", hits[4]);
    hl_cover_pkg::record("cmp-anchor-reset", hits[5]);
    hl_cover_pkg::record("cmp-anchor-mode-on", hits[6]);
    hl_cover_pkg::record("cmp-flush-one-held", hits[7]);
    hl_cover_pkg::record("cmp-flush-two-held", hits[8]);
    hl_cover_pkg::record("cmp-off-held", hits[9]);
    hl_cover_pkg::record("cmp-queued-behind-tag", hits[10]);
  end

endmodule

bind hl_cmp hl_cmp_cover #(
    .BLOCK_BITS(BLOCK_BITS)
) u_hl_cmp_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .compress    (compress),
    .in_ready    (in_ready),
    .in_0_valid  (in_0_valid),
    .in_0_record (in_0_record),
    .in_1_valid  (in_1_valid),
    .in_1_record (in_1_record),
    .out_0_valid (out_0_valid),
    .out_0_record(out_0_record),
    .out_1_valid (out_1_valid),
    .out_1_record(out_1_record),
    .released    (released),
    .held_count  (held_count),
    .rest_valid  (rest_valid),
    .take        (take)
);
