// Compression coding step

`include "hl_defs.vh"

module hl_cmp_step #(
    parameter integer BLOCK_BITS = 5
) (
    input      [                    1:0] held_count,
    input      [`HL_CMP_ENTRY_WIDTH-1:0] held_0,
    input                                held_0_short,
    input      [`HL_CMP_ENTRY_WIDTH-1:0] held_1,
    input                                anchor,
    input      [         BLOCK_BITS-1:0] number,
    input                                event_valid,
    input                                event_release,
    input                                event_tag,
    input      [   `HL_RECORD_WIDTH-1:0] event_record,
    input                                event_short,
    input                                event_long,
    input      [`HL_CMP_ENTRY_WIDTH-1:0] event_entry,
    output reg [                    1:0] held_count_next,
    output reg [`HL_CMP_ENTRY_WIDTH-1:0] held_0_next,
    output reg                           held_0_short_next,
    output reg [`HL_CMP_ENTRY_WIDTH-1:0] held_1_next,
    output reg                           anchor_next,
    output     [         BLOCK_BITS-1:0] number_next,
    output reg [                    1:0] out_count,
    output reg [   `HL_RECORD_WIDTH-1:0] out_0,
    output reg [                    1:0] saved,
    output reg                           hold
);

  localparam integer RECORD_WIDTH = `HL_RECORD_WIDTH;
  localparam integer ENTRY_WIDTH = `HL_CMP_ENTRY_WIDTH;
  localparam integer SMALL_WIDTH = `HL_CMP_SMALL_WIDTH;
  localparam integer DELTA_WIDTH = `HL_CMP_DELTA_WIDTH;
  localparam integer SMALL_DELTA_WIDTH = `HL_CMP_SMALL_DELTA_WIDTH;
  localparam [1:0] HELD_NONE = 2'd0;
  localparam [1:0] HELD_ONE = 2'd1;
  localparam [1:0] HELD_TWO = 2'd2;
  localparam [BLOCK_BITS-1:0] LAST_SLOT = {BLOCK_BITS{1'b1}};
  localparam [BLOCK_BITS-1:0] SECOND_LAST_SLOT = {{(BLOCK_BITS - 1) {1'b1}}, 1'b0};

  wire [ SMALL_WIDTH-1:0] small_held_0;
  wire [ SMALL_WIDTH-1:0] small_held_1;
  wire [ SMALL_WIDTH-1:0] small_event;
  wire [RECORD_WIDTH-1:0] release_record;
  wire [RECORD_WIDTH-1:0] pair_with_event;
  wire [RECORD_WIDTH-1:0] triple_with_event;
  wire                    event_wide;
  wire                    first_wraps;
  wire                    second_wraps;
  reg                     first_full;
  reg                     second_full;

  // Narrow the entries to the triple's layout
  assign small_held_0 = {held_0[ENTRY_WIDTH-1:DELTA_WIDTH], held_0[SMALL_DELTA_WIDTH-1:0]};
  assign small_held_1 = {held_1[ENTRY_WIDTH-1:DELTA_WIDTH], held_1[SMALL_DELTA_WIDTH-1:0]};
  assign small_event = {event_entry[ENTRY_WIDTH-1:DELTA_WIDTH], event_entry[SMALL_DELTA_WIDTH-1:0]};

  // Build the coded records
  assign release_record = (held_count == HELD_TWO) ? {1'b1, `HL_KIND_PAIR, held_1, held_0} :
                                                      {1'b1, `HL_KIND_SINGLE, {ENTRY_WIDTH{1'b0}}, held_0};
  assign pair_with_event = {1'b1, `HL_KIND_PAIR, event_entry, held_0};
  assign triple_with_event = {1'b1, `HL_KIND_TRIPLE, small_event, small_held_1, small_held_0};
  assign event_wide = !event_short && !event_long;

  // Find the writes that reach a block start
  assign first_wraps = number == LAST_SLOT;
  assign second_wraps = number == SECOND_LAST_SLOT;
  assign number_next = number + {{(BLOCK_BITS - 2) {1'b0}}, out_count};

  // Apply the coding rules to one record or release
  always @* begin
    held_count_next = held_count;
    held_0_next = held_0;
    held_0_short_next = held_0_short;
    held_1_next = held_1;
    out_count = 2'd0;
    out_0 = event_record;
    first_full = 1'b0;
    second_full = 1'b0;
    saved = 2'd0;
    hold = 1'b0;

    if (event_valid && event_release) begin
      if (held_count != HELD_NONE) begin
        out_count = 2'd1;
        out_0 = release_record;
        saved = (held_count == HELD_TWO) ? 2'd1 : 2'd0;
        held_count_next = HELD_NONE;
      end
    end else if (event_valid && !event_tag) begin
      if (held_count != HELD_NONE) begin
        out_count = 2'd2;
        out_0 = release_record;
        saved = (held_count == HELD_TWO) ? 2'd1 : 2'd0;
        held_count_next = HELD_NONE;
      end else begin
        out_count = 2'd1;
      end
    end else if (event_valid && (anchor || event_wide)) begin
      if (held_count != HELD_NONE) begin
        out_count = 2'd2;
        out_0 = release_record;
        second_full = 1'b1;
        saved = (held_count == HELD_TWO) ? 2'd1 : 2'd0;
        held_count_next = HELD_NONE;
      end else begin
        out_count  = 2'd1;
        first_full = 1'b1;
      end
    end else if (event_valid && held_count == HELD_NONE) begin
      held_count_next = HELD_ONE;
      held_0_next = event_entry;
      held_0_short_next = event_short;
      hold = 1'b1;
    end else if (event_valid && held_count == HELD_ONE) begin
      if (held_0_short && event_short) begin
        held_count_next = HELD_TWO;
        held_1_next = event_entry;
      end else begin
        out_count = 2'd1;
        out_0 = pair_with_event;
        saved = 2'd1;
        held_count_next = HELD_NONE;
      end
    end else if (event_valid && event_short) begin
      out_count = 2'd1;
      out_0 = triple_with_event;
      saved = 2'd2;
      held_count_next = HELD_NONE;
    end else if (event_valid) begin
      // The pair can fill a block's last slot, and then the new tag goes out in full at once
      out_0 = release_record;
      saved = 2'd1;
      if (first_wraps) begin
        out_count = 2'd2;
        second_full = 1'b1;
        held_count_next = HELD_NONE;
      end else begin
        out_count = 2'd1;
        held_count_next = HELD_ONE;
        held_0_next = event_entry;
        held_0_short_next = event_short;
        hold = 1'b1;
      end
    end
  end

  // Clear the anchor on a full tag and set it at each block start
  always @* begin
    anchor_next = anchor;
    if (out_count != 2'd0) begin
      anchor_next = first_wraps ? 1'b1 : (first_full ? 1'b0 : anchor);
    end
    if (out_count == 2'd2) begin
      anchor_next = second_wraps ? 1'b1 : (second_full ? 1'b0 : anchor_next);
    end
  end

endmodule
