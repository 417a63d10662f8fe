// Host decode of one output record

`include "hl_defs.vh"

module track_decode #(
    parameter int TIME_WIDTH = 10,
    parameter int SHORT_BITS = 2,
    parameter int LONG_BITS  = 4
) (
    input  logic [          63:0] record,
    input  logic [TIME_WIDTH-1:0] reference,
    output logic [           1:0] count,
    output logic                  full,
    output logic                  coded,
    output logic [          63:0] tag_0,
    output logic [          63:0] tag_1,
    output logic [          63:0] tag_2,
    output logic [TIME_WIDTH-1:0] reference_next,
    output logic                  well_formed
);

  logic [ 2:0] kind;
  logic        special;
  logic        triple;
  logic        pair;
  logic        single;
  logic [29:0] entry_0;
  logic [29:0] entry_1;
  logic [29:0] entry_2;

  assign kind = record[62:60];
  assign full = !record[63];
  assign special = record[63] && (kind == `HL_KIND_ROLLOVER || kind == `HL_KIND_OVERFLOW);
  assign triple = record[63] && kind == `HL_KIND_TRIPLE;
  assign pair = record[63] && kind == `HL_KIND_PAIR;
  assign single = record[63] && kind == `HL_KIND_SINGLE;
  assign coded = triple || pair || single;
  assign count = triple ? 2'd3 : pair ? 2'd2 : 2'd1;

  // Widen the triple's entries to the pair layout
  assign entry_0 = triple ? {record[19:14], 10'd0, record[13:0]} : record[29:0];
  assign entry_1 = triple ? {record[39:34], 10'd0, record[33:20]} : record[59:30];
  assign entry_2 = {record[59:54], 10'd0, record[53:40]};

  // Chain the deltas from the reference
  logic [TIME_WIDTH-1:0] time_0;
  logic [TIME_WIDTH-1:0] time_1;
  logic [TIME_WIDTH-1:0] time_2;

  assign time_0 = reference + entry_0[TIME_WIDTH-1:0];
  assign time_1 = time_0 + entry_1[TIME_WIDTH-1:0];
  assign time_2 = time_1 + entry_2[TIME_WIDTH-1:0];

  function automatic logic [63:0] entry_tag(input logic [29:0] entry, input logic [TIME_WIDTH-1:0] time_value);
    return {1'b0, entry[29], entry[27:24], {(58 - TIME_WIDTH) {1'b0}}, time_value};
  endfunction

  always_comb begin
    tag_0 = record;
    tag_1 = record;
    tag_2 = record;
    reference_next = reference;
    if (full) begin
      reference_next = record[TIME_WIDTH-1:0];
    end else if (coded) begin
      tag_0 = entry_tag(entry_0, time_0);
      tag_1 = entry_tag(entry_1, time_1);
      tag_2 = entry_tag(entry_2, time_2);
      reference_next = triple ? time_2 : pair ? time_1 : time_0;
    end
  end

  // Check the layout, and each delta against its class at the reduced size
  logic delta_0_fits;
  logic delta_1_fits;
  logic delta_2_fits;

  assign delta_0_fits = triple ? entry_0[23:SHORT_BITS] == '0 : entry_0[23:LONG_BITS] == '0;
  assign delta_1_fits = triple ? entry_1[23:SHORT_BITS] == '0 : entry_1[23:LONG_BITS] == '0;
  assign delta_2_fits = entry_2[23:SHORT_BITS] == '0;

  always_comb begin
    well_formed = 1'b1;
    if (full) begin
      well_formed = record[57:TIME_WIDTH] == '0;
    end else if (triple) begin
      well_formed = !entry_0[28] && !entry_1[28] && !entry_2[28] && delta_0_fits && delta_1_fits && delta_2_fits;
    end else if (pair) begin
      well_formed = !entry_0[28] && !entry_1[28] && delta_0_fits && delta_1_fits;
    end else if (single) begin
      well_formed = !entry_0[28] && delta_0_fits && record[59:30] == '0;
    end else begin
      well_formed = special;
    end
  end

endmodule
