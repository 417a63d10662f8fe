// Host decode of one output record

`include "hl_defs.vh"

module cmp_decode #(
    parameter int TIME_WIDTH  = 12,
    parameter int BLOCK_BITS  = 2,
    parameter int COUNT_WIDTH = 6
) (
    input  logic                   valid,
    input  logic [           63:0] record,
    input  logic [COUNT_WIDTH-1:0] chosen,
    input  logic                   chosen_now,
    input  logic [           63:0] chosen_record,
    input  logic [COUNT_WIDTH-1:0] mode_index,
    input  logic [COUNT_WIDTH-1:0] decoded,
    input  logic [COUNT_WIDTH-1:0] written,
    input  logic [ TIME_WIDTH-1:0] reference,
    input  logic                   reference_known,
    input  logic [ BLOCK_BITS-1:0] slot,
    input  logic                   block_full_seen,
    input  logic                   mode_full_due,
    output logic [COUNT_WIDTH-1:0] decoded_next,
    output logic [COUNT_WIDTH-1:0] written_next,
    output logic [ TIME_WIDTH-1:0] reference_next,
    output logic                   reference_known_next,
    output logic [ BLOCK_BITS-1:0] slot_next,
    output logic                   block_full_seen_next,
    output logic                   mode_full_due_next,
    output logic                   ok
);

  logic [            2:0] kind;
  logic                   is_tag;
  logic                   is_special;
  logic                   is_triple;
  logic                   is_pair;
  logic                   is_single;
  logic [            1:0] count;
  logic [           29:0] entry_0;
  logic [           29:0] entry_1;
  logic [           29:0] entry_2;
  logic [ TIME_WIDTH-1:0] time_0;
  logic [ TIME_WIDTH-1:0] time_1;
  logic [ TIME_WIDTH-1:0] time_2;
  logic [COUNT_WIDTH-1:0] index_1;
  logic [COUNT_WIDTH-1:0] index_2;
  logic                   entry_ok_0;
  logic                   entry_ok_1;
  logic                   entry_ok_2;
  logic                   coded_ok;
  logic                   block_start_next;

  assign kind = record[62:60];
  assign is_tag = !record[63];
  assign is_special = record[63] && (kind == `HL_KIND_ROLLOVER || kind == `HL_KIND_OVERFLOW);
  assign is_triple = record[63] && kind == `HL_KIND_TRIPLE;
  assign is_pair = record[63] && kind == `HL_KIND_PAIR;
  assign is_single = record[63] && kind == `HL_KIND_SINGLE;
  assign count = is_triple ? 2'd3 : is_pair ? 2'd2 : is_single ? 2'd1 : 2'd0;

  assign entry_0 = is_triple ? {record[19:14], 10'd0, record[13:0]} : record[29:0];
  assign entry_1 = is_triple ? {record[39:34], 10'd0, record[33:20]} : record[59:30];
  assign entry_2 = {record[59:54], 10'd0, record[53:40]};
  assign time_0 = reference + entry_0[TIME_WIDTH-1:0];
  assign time_1 = time_0 + entry_1[TIME_WIDTH-1:0];
  assign time_2 = time_1 + entry_2[TIME_WIDTH-1:0];
  assign index_1 = decoded + 1'b1;
  assign index_2 = decoded + 2'd2;

  // Check each entry's fields and anchor, and its tag against the chosen input
  logic [63:0] tag_0;
  logic [63:0] tag_1;
  logic [63:0] tag_2;
  logic        record_match;

  assign tag_0 = {1'b0, entry_0[29], entry_0[27:24], {(58 - TIME_WIDTH) {1'b0}}, time_0};
  assign tag_1 = {1'b0, entry_1[29], entry_1[27:24], {(58 - TIME_WIDTH) {1'b0}}, time_1};
  assign tag_2 = {1'b0, entry_2[29], entry_2[27:24], {(58 - TIME_WIDTH) {1'b0}}, time_2};
  assign record_match = (decoded != chosen) || (chosen_now && record == chosen_record);

  assign entry_ok_0 = !entry_0[28] && (entry_0[23:TIME_WIDTH] == '0) && !(mode_full_due && decoded >= mode_index) &&
                      ((decoded != chosen) || (chosen_now && tag_0 == chosen_record));
  assign entry_ok_1 = (count < 2'd2) ||
                      (!entry_1[28] && (entry_1[23:TIME_WIDTH] == '0) && !(mode_full_due && index_1 >= mode_index) &&
                       ((index_1 != chosen) || (chosen_now && tag_1 == chosen_record)));
  assign entry_ok_2 = (count < 2'd3) ||
                      (!entry_2[28] && (entry_2[23:TIME_WIDTH] == '0) && !(mode_full_due && index_2 >= mode_index) &&
                       ((index_2 != chosen) || (chosen_now && tag_2 == chosen_record)));
  assign coded_ok = reference_known && block_full_seen && entry_ok_0 && entry_ok_1 && entry_ok_2 &&
                    (!is_single || record[59:30] == '0);

  assign slot_next = valid ? slot + 1'b1 : slot;
  assign block_start_next = valid && slot_next == '0;
  assign written_next = valid ? written + 1'b1 : written;

  always_comb begin
    decoded_next = decoded;
    reference_next = reference;
    reference_known_next = reference_known;
    block_full_seen_next = block_full_seen;
    mode_full_due_next = mode_full_due;
    ok = 1'b1;
    if (valid && is_tag) begin
      ok = record_match;
      decoded_next = index_1;
      reference_next = record[TIME_WIDTH-1:0];
      reference_known_next = 1'b1;
      block_full_seen_next = 1'b1;
      mode_full_due_next = mode_full_due && decoded < mode_index;
    end else if (valid && is_special) begin
      ok = record_match;
      decoded_next = index_1;
    end else if (valid) begin
      ok = coded_ok && (count != 2'd0);
      decoded_next = decoded + count;
      reference_next = (count == 2'd3) ? time_2 : (count == 2'd2) ? time_1 : time_0;
    end
    if (block_start_next) begin
      block_full_seen_next = 1'b0;
    end
  end

endmodule
