// Compression encoder proof harness

`include "hl_defs.vh"

module cmp_harness #(
    parameter int TIME_WIDTH  = 10,
    parameter int SHORT_BITS  = 2,
    parameter int LONG_BITS   = 4,
    parameter int BLOCK_BITS  = 2,
    parameter int COUNT_WIDTH = 5
) (
    input logic                   clk,
    input logic                   rst_n,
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
    input logic [COUNT_WIDTH-1:0] chosen
);

  // Build the records the intake can send, with every other bit constant so
  // that the proof carries only the bits that can differ
  function automatic logic [63:0] build_record(input logic special, input logic overflow,
                                               input logic [4:0] source,
                                               input logic [TIME_WIDTH-1:0] time_value);
    if (!special) begin
      return {1'b0, source, {(58 - TIME_WIDTH) {1'b0}}, time_value};
    end
    return {
      1'b1,
      overflow ? `HL_KIND_OVERFLOW : `HL_KIND_ROLLOVER,
      source[3:0],
      {(56 - TIME_WIDTH) {1'b0}},
      time_value
    };
  endfunction

  logic [63:0] in_0_record;
  logic [63:0] in_1_record;

  assign in_0_record = build_record(in_0_special, in_0_overflow, in_0_source, in_0_time);
  assign in_1_record = build_record(in_1_special, in_1_overflow, in_1_source, in_1_time);

  logic        in_ready;
  logic        out_0_valid;
  logic [63:0] out_0_record;
  logic        out_1_valid;
  logic [63:0] out_1_record;
  logic [ 1:0] out_saved;
  logic        released;
  logic [ 1:0] held_count;
  logic        oldest_valid;
  logic        oldest_stamp;
  logic        idle;

  hl_cmp #(
      .TIME_WIDTH (TIME_WIDTH),
      .SHORT_BITS (SHORT_BITS),
      .LONG_BITS  (LONG_BITS),
      .BLOCK_BITS (BLOCK_BITS),
      .STAMP_WIDTH(1)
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
      .in_time     ((in_1_valid && !in_1_special) ? in_1_time : in_0_time),
      .in_stamp    (1'b0),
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

  always @* begin
    assume (rst_n == !first_step);
  end

  // Two records in a clock are an overflow record and its flagged tag
  always @* begin
    assume (!in_1_valid || (in_0_valid && in_0_special && in_0_overflow && !in_1_special));
  end

  // Number the records taken since the last clear, and keep the one the proof follows
  logic [COUNT_WIDTH-1:0] chosen_previous_reg;

  always @(posedge clk) begin
    chosen_previous_reg <= chosen;
  end

  always @* begin
    assume (first_step || chosen == chosen_previous_reg);
  end

  logic [COUNT_WIDTH-1:0] taken_reg;
  logic [COUNT_WIDTH-1:0] taken_next;
  logic                   chosen_seen_reg;
  logic [           63:0] chosen_record_reg;
  logic                   chosen_now;
  logic [           63:0] chosen_record_now;
  logic                   take_0;
  logic                   take_1;

  assign take_0 = rst_n && !clear && in_ready && in_0_valid;
  assign take_1 = take_0 && in_1_valid;
  assign taken_next = taken_reg + COUNT_WIDTH'(take_0) + COUNT_WIDTH'(take_1);

  always @* begin
    chosen_now = chosen_seen_reg;
    chosen_record_now = chosen_record_reg;
    if (!chosen_seen_reg && take_0 && taken_reg == chosen) begin
      chosen_now = 1'b1;
      chosen_record_now = in_0_record;
    end else if (!chosen_seen_reg && take_1 && taken_reg + 1'b1 == chosen) begin
      chosen_now = 1'b1;
      chosen_record_now = in_1_record;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      taken_reg <= '0;
      chosen_seen_reg <= 1'b0;
      chosen_record_reg <= '0;
    end else begin
      taken_reg <= taken_next;
      chosen_seen_reg <= chosen_now;
      chosen_record_reg <= chosen_record_now;
    end
  end

  // Stop the count before it wraps
  always @* begin
    assume (taken_reg < COUNT_WIDTH'((1 << COUNT_WIDTH) - 8));
  end

  // Decode the output as a host would

  logic [COUNT_WIDTH-1:0] decoded_reg;
  logic [COUNT_WIDTH-1:0] written_reg;
  logic [ TIME_WIDTH-1:0] reference_reg;
  logic                   reference_known_reg;
  logic [ BLOCK_BITS-1:0] slot_reg;
  logic                   block_full_seen_reg;
  logic                   mode_full_due_reg;
  logic [COUNT_WIDTH-1:0] mode_index_reg;
  logic                   compress_previous_reg;
  logic                   mode_full_due_start;
  logic [COUNT_WIDTH-1:0] mode_index_start;

  logic [COUNT_WIDTH-1:0] decoded_mid;
  logic [COUNT_WIDTH-1:0] written_mid;
  logic [ TIME_WIDTH-1:0] reference_mid;
  logic                   reference_known_mid;
  logic [ BLOCK_BITS-1:0] slot_mid;
  logic                   block_full_seen_mid;
  logic                   mode_full_due_mid;
  logic                   ok_0;

  logic [COUNT_WIDTH-1:0] decoded_next;
  logic [COUNT_WIDTH-1:0] written_next;
  logic [ TIME_WIDTH-1:0] reference_next;
  logic                   reference_known_next;
  logic [ BLOCK_BITS-1:0] slot_next;
  logic                   block_full_seen_next;
  logic                   mode_full_due_next;
  logic                   ok_1;

  assign mode_full_due_start = (compress && !compress_previous_reg) || mode_full_due_reg;
  assign mode_index_start = (compress && !compress_previous_reg) ? taken_reg : mode_index_reg;

  cmp_decode #(
      .TIME_WIDTH (TIME_WIDTH),
      .BLOCK_BITS (BLOCK_BITS),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_decode_0 (
      .valid               (out_0_valid),
      .record              (out_0_record),
      .chosen              (chosen),
      .chosen_now          (chosen_now),
      .chosen_record       (chosen_record_now),
      .mode_index          (mode_index_start),
      .decoded             (decoded_reg),
      .written             (written_reg),
      .reference           (reference_reg),
      .reference_known     (reference_known_reg),
      .slot                (slot_reg),
      .block_full_seen     (block_full_seen_reg),
      .mode_full_due       (mode_full_due_start),
      .decoded_next        (decoded_mid),
      .written_next        (written_mid),
      .reference_next      (reference_mid),
      .reference_known_next(reference_known_mid),
      .slot_next           (slot_mid),
      .block_full_seen_next(block_full_seen_mid),
      .mode_full_due_next  (mode_full_due_mid),
      .ok                  (ok_0)
  );

  cmp_decode #(
      .TIME_WIDTH (TIME_WIDTH),
      .BLOCK_BITS (BLOCK_BITS),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_decode_1 (
      .valid               (out_1_valid),
      .record              (out_1_record),
      .chosen              (chosen),
      .chosen_now          (chosen_now),
      .chosen_record       (chosen_record_now),
      .mode_index          (mode_index_start),
      .decoded             (decoded_mid),
      .written             (written_mid),
      .reference           (reference_mid),
      .reference_known     (reference_known_mid),
      .slot                (slot_mid),
      .block_full_seen     (block_full_seen_mid),
      .mode_full_due       (mode_full_due_mid),
      .decoded_next        (decoded_next),
      .written_next        (written_next),
      .reference_next      (reference_next),
      .reference_known_next(reference_known_next),
      .slot_next           (slot_next),
      .block_full_seen_next(block_full_seen_next),
      .mode_full_due_next  (mode_full_due_next),
      .ok                  (ok_1)
  );

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      decoded_reg <= '0;
      written_reg <= '0;
      reference_reg <= '0;
      reference_known_reg <= 1'b0;
      slot_reg <= '0;
      block_full_seen_reg <= 1'b0;
      mode_full_due_reg <= 1'b0;
      mode_index_reg <= '0;
      compress_previous_reg <= 1'b0;
    end else begin
      decoded_reg <= decoded_next;
      written_reg <= written_next;
      reference_reg <= reference_next;
      reference_known_reg <= reference_known_next;
      slot_reg <= slot_next;
      block_full_seen_reg <= block_full_seen_next;
      mode_full_due_reg <= mode_full_due_next;
      mode_index_reg <= mode_index_start;
      compress_previous_reg <= compress;
    end
  end

  // Properties, each a one-expression assertion

  logic live;

  assign live = rst_n && !clear;

  // Every record decodes to the input record of its place, and anchors hold
  always @(posedge clk) begin
    if (live) begin
      assert (ok_0 && ok_1);
    end
  end

  // No more records or tags come out than went in
  always @(posedge clk) begin
    if (live) begin
      assert (decoded_next <= taken_next);
      assert (written_next <= taken_next);
    end
  end

  // An idle encoder has written every record it took
  always @(posedge clk) begin
    if (live && idle) begin
      assert (decoded_reg == taken_reg);
    end
  end

  // Only the later record of a clock is valid with the earlier one
  always @(posedge clk) begin
    if (live) begin
      assert (!out_1_valid || out_0_valid);
      assert (held_count != 2'd3);
    end
  end

`ifdef CMP_COVER
  // Show that the depth reaches the cases the rules single out
  logic [2:0] out_0_kind;
  logic [2:0] out_1_kind;

  assign out_0_kind = out_0_record[63] ? out_0_record[62:60] : 3'd0;
  assign out_1_kind = out_1_record[63] ? out_1_record[62:60] : 3'd0;

  always @(posedge clk) begin
    if (live) begin
      cover (out_0_valid && out_0_kind == `HL_KIND_TRIPLE);
      cover (compress && in_0_valid && !in_ready);
      cover (out_1_valid && out_0_kind == `HL_KIND_PAIR && !out_1_record[63]);
      cover (released && out_0_valid && out_0_kind == `HL_KIND_PAIR);
      cover (out_0_valid && out_0_record[63] && !out_0_kind[2] && out_0_kind != 3'd3 && slot_reg == '0 &&
             out_1_valid && !out_1_record[63] && decoded_reg != '0);
      cover (!compress && compress_previous_reg && held_count != 2'd0);
    end
  end
`endif

endmodule
