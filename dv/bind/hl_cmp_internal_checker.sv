// Compression encoder checker

`include "hl_defs.vh"

module hl_cmp_internal_checker #(
    parameter int TIME_WIDTH = 58,
    parameter int BLOCK_BITS  = 5,
    parameter int STAMP_WIDTH = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        compress,
    input logic        in_ready,
    input logic        in_0_valid,
    input logic [63:0] in_0_record,
    input logic        in_1_valid,
    input logic [63:0] in_1_record,
    input logic [TIME_WIDTH-1:0] in_time,
    input logic [STAMP_WIDTH-1:0] in_stamp,
    input logic        out_0_valid,
    input logic [63:0] out_0_record,
    input logic        out_1_valid,
    input logic [63:0] out_1_record,
    input logic [ 1:0] held_count,
    input logic [ 1:0] step_count_0,
    input logic [ 1:0] step_count_1,
    input logic [ 1:0] step_count_2,
    input logic        accept_1,
    input logic        accept_2,
    input logic        pair_tag_out,
    input logic        rest_valid,
    input logic        tail_valid,
    input logic        oldest_valid,
    input logic [STAMP_WIDTH-1:0] oldest_stamp,
    input logic        idle
);

  logic [63:0] expected[$];
  logic [STAMP_WIDTH-1:0] stamps[$];
  longint unsigned taken;
  longint unsigned decoded;
  longint unsigned written;
  logic [TIME_WIDTH-1:0] reference;
  bit reference_known;
  bit block_full_seen;
  bit mode_full_due;
  longint unsigned mode_index;
  bit compress_previous;
  bit decode_error;
  bit anchor_error;
  bit count_error;
  bit idle_error;
  bit stamp_error;

  // Compare one decoded tag or record with the oldest input not yet seen
  function automatic bit next_matches(input logic [63:0] value);
    logic [63:0] wanted;
    if (expected.size() == 0) return 1'b0;
    wanted = expected.pop_front();
    void'(stamps.pop_front());
    decoded++;
    return wanted == value;
  endfunction

  // Decode one output record as a host would
  task automatic decode(input logic [63:0] record);
    logic [29:0] entries[3];
    int count;
    count = 0;
    if (!record[63]) begin
      if (!next_matches(record)) decode_error = 1'b1;
      reference = record[TIME_WIDTH-1:0];
      reference_known = 1'b1;
      block_full_seen = 1'b1;
      if (mode_full_due && decoded > mode_index) mode_full_due = 1'b0;
    end else if (record[62:60] == `HL_KIND_ROLLOVER || record[62:60] == `HL_KIND_OVERFLOW) begin
      if (!next_matches(record)) decode_error = 1'b1;
    end else begin
      case (record[62:60])
        `HL_KIND_TRIPLE: begin
          count = 3;
          entries[0] = {record[19:14], 10'd0, record[13:0]};
          entries[1] = {record[39:34], 10'd0, record[33:20]};
          entries[2] = {record[59:54], 10'd0, record[53:40]};
        end
        `HL_KIND_PAIR: begin
          count = 2;
          entries[0] = record[29:0];
          entries[1] = record[59:30];
        end
        `HL_KIND_SINGLE: begin
          count = 1;
          entries[0] = record[29:0];
        end
        default: decode_error = 1'b1;
      endcase
      if (!reference_known || !block_full_seen) anchor_error = 1'b1;
      for (int index = 0; index < count; index++) begin
        if (mode_full_due && decoded >= mode_index) anchor_error = 1'b1;
        reference = reference + TIME_WIDTH'(entries[index][23:0]);
        if (!next_matches({1'b0, entries[index][29], entries[index][27:24], {(58 - TIME_WIDTH) {1'b0}}, reference})) begin
          decode_error = 1'b1;
        end
      end
    end
    written++;
    if (written % (1 << BLOCK_BITS) == 0) block_full_seen = 1'b0;
  endtask

  // Follow the records in and out
  always @(posedge clk) begin
    decode_error = 1'b0;
    anchor_error = 1'b0;
    count_error = 1'b0;
    idle_error = 1'b0;
    stamp_error = 1'b0;
    if (!rst_n || clear) begin
      expected.delete();
      stamps.delete();
      taken = 0;
      decoded = 0;
      written = 0;
      reference_known = 1'b0;
      block_full_seen = 1'b0;
      mode_full_due = 1'b0;
      compress_previous = 1'b0;
    end else begin
      idle_error = idle && expected.size() != 0;

      // Every record inside carries the arrival of the oldest of them, so no record is timed late
      if ((held_count != 2'd0 && !oldest_valid) || (stamps.size() != 0 && !oldest_valid) ||
          (oldest_valid && (stamps.size() == 0 || oldest_stamp != stamps[0])))
        stamp_error = 1'b1;
      if (compress && !compress_previous) begin
        mode_full_due = 1'b1;
        mode_index = taken;
      end
      compress_previous = compress;
      if (in_ready && in_0_valid) begin
        expected.push_back(in_0_record);
        stamps.push_back(in_stamp);
        taken++;
        if (in_1_valid) begin
          expected.push_back(in_1_record);
          stamps.push_back(in_stamp);
          taken++;
        end
      end
      if (out_0_valid) decode(out_0_record);
      if (out_1_valid) decode(out_1_record);
      count_error = decoded > taken || written > taken;
    end
  end

  // Every record decodes to the input of its place
  a_decode :
  assert property (@(posedge clk) disable iff (!rst_n) !decode_error)
  else $error("hl_cmp: output record %0d does not decode to its input", written);

  // Every coded record follows a full tag of its block, and of the mode
  a_anchor :
  assert property (@(posedge clk) disable iff (!rst_n) !anchor_error)
  else $error("hl_cmp: coded record %0d without a full tag before it", written);

  // No more records or tags come out than went in
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !count_error)
  else $error("hl_cmp: %0d tags and %0d records out for %0d in", decoded, written, taken);

  // An idle encoder has written every record it took
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_error)
  else $error("hl_cmp: idle with %0d records not written", expected.size());

  // The stream writer times held tags and coded records from this stamp
  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) !stamp_error)
  else $error("hl_cmp: oldest stamp %0d (valid %0b), oldest record inside taken at %0d", oldest_stamp, oldest_valid,
              stamps.size() != 0 ? stamps[0] : '0);

  // The time port carries the time of the clock's tag
  a_time :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    in_ready && in_0_valid |->
      (in_1_valid && !in_1_record[63]) ? in_time == in_1_record[TIME_WIDTH-1:0] :
      (in_0_record[63] || in_time == in_0_record[TIME_WIDTH-1:0]))
  else $error("hl_cmp: in_time %0h is not the time of the clock's tag", in_time);

  // The early rest decision accepts exactly the steps whose records fit two slots
  logic [2:0] first_two;
  assign first_two = 3'(step_count_0) + 3'(step_count_1);

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    accept_1 == (first_two <= 3'd2) && accept_2 == (first_two <= 3'd2 && first_two + 3'(step_count_2) <= 3'd2))
  else $error("hl_cmp: steps of %0d, %0d and %0d records accepted as %0b%0b", $sampled(step_count_0),
              $sampled(step_count_1), $sampled(step_count_2), $sampled(accept_1), $sampled(accept_2));

  // The output selects, decided from registers, agree with the steps. The second step writes
  // only behind a first step that writes, and its flagged tag goes out alone.
  a_select :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    pair_tag_out == (accept_1 && step_count_1 != 2'd0) && (step_count_1 == 2'd0 || step_count_0 != 2'd0) &&
    step_count_1 != 2'd2)
  else $error("hl_cmp: output select %0b for steps of %0d and %0d records", $sampled(pair_tag_out),
              $sampled(step_count_0), $sampled(step_count_1));

  // No entry waits in the tail while the head's flagged tag takes a second clock
  a_tail_moves :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(tail_valid && rest_valid));

  // Two records in a clock are an overflow record and its flagged tag
  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    in_0_valid && in_1_valid |-> in_0_record[63] && in_0_record[62:60] == `HL_KIND_OVERFLOW && !in_1_record[63])
  else $error("hl_cmp: two records in a clock that are not an overflow record and its tag");

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_1_valid |-> out_0_valid);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear) held_count != 2'd3);

endmodule
