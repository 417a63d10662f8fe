// Fine-time correction

`include "hl_defs.vh"

module hl_fin (
    input                                           clk,
    input                                           rst_n,
    input                                           flush,
    input                                           table_reset,
    input                                           edge_valid,
    input                                           edge_falling,
    input                                           edge_held,
    input                                           edge_version,
    input  [          `HL_LINES*`HL_CODE_WIDTH-1:0] edge_code,
    input  [                         `HL_LINES-1:0] edge_late,
    input  [                       2*`HL_LINES-1:0] edge_source,
    input                                           edge_missing,
    input                                           token_in,
    input  [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
    input  [                  `HL_OFFSET_WIDTH-1:0] pending_offset,
    input                                           channel_idle,
    input                                           table_write_valid,
    input                                           window_write_valid,
    output                                          table_write_ready,
    input  [                                   1:0] table_write_line,
    input  [                    `HL_CODE_WIDTH-1:0] table_write_code,
    input  [                   `HL_TABLE_WIDTH-1:0] table_write_value,
    input  [                    `HL_CODE_WIDTH-1:0] window_write_window,
    input  [                   `HL_GUARD_WIDTH-1:0] window_write_guard,
    input                                           table_swap,
    output                                          tag_valid,
    output                                          tag_falling,
    output [                    `HL_TIME_WIDTH-1:0] tag_time,
    output                                          tag_missing,
    output                                          token_out,
    output                                          offset_error,
    output [                  `HL_OFFSET_WIDTH-1:0] active_offset,
    output                                          active_version,
    output [          `HL_LINES*`HL_CODE_WIDTH-1:0] active_window,
    output [         `HL_LINES*`HL_GUARD_WIDTH-1:0] active_guard,
    output                                          table_ready,
    output                                          table_busy,
    output                                          busy
);

  localparam integer LINES = `HL_LINES;
  localparam integer CODE_WIDTH = `HL_CODE_WIDTH;
  localparam integer GUARD_WIDTH = `HL_GUARD_WIDTH;
  localparam integer VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam integer LANES = `HL_TABLE_ENTRIES_PER_WORD;
  localparam integer WORD_WIDTH = `HL_TABLE_ADDR_WIDTH - 1;
  localparam integer LANE_SELECT_WIDTH = 2;
  localparam integer OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam integer DRAIN_WIDTH = 5;
  localparam [CODE_WIDTH-1:0] WINDOW_MAX = `HL_CODES;
  localparam [CODE_WIDTH-1:0] WINDOW_ZERO = {CODE_WIDTH{1'b0}};

  // The last edge that latched the old version can leave hl_cap this many
  // clocks after the swap (a held edge of the swap cycle's sample). Past that,
  // the flags in hl_fin_time track it.
  localparam [DRAIN_WIDTH-1:0] CAP_DRAIN = `HL_CAP_LATENCY + 1;

  // A table reset waits for the same edges to leave the time computation as
  // well, a fixed time so that the channel is ready again at a known clock
  localparam [DRAIN_WIDTH-1:0] RESET_DRAIN = `HL_CAP_LATENCY + `HL_FIN_LATENCY + 1;
  localparam [DRAIN_WIDTH-1:0] DRAIN_ONE = {{(DRAIN_WIDTH - 1) {1'b0}}, 1'b1};

  reg  [           OFFSET_WIDTH-1:0] active_offset_reg;
  reg                                offset_error_reg;
  wire                               offset_allowed;
  wire [           OFFSET_WIDTH-1:0] edge_offset;

  wire                               sequence_active;
  wire                               sequence_version;
  wire [             WORD_WIDTH-1:0] sequence_word;
  wire [      LANES*VALUE_WIDTH-1:0] sequence_values;

  reg                                active_version_reg;
  reg  [            DRAIN_WIDTH-1:0] drain_count_reg;
  reg                                reset_wait_reg;
  wire                               reset_start;
  wire                               reset_busy;
  wire [                        1:0] version_busy;
  wire                               freed_busy;
  wire                               write_ready;
  wire                               table_write;
  wire                               window_write;
  wire [             CODE_WIDTH-1:0] window_value;

  wire [                  LINES-1:0] line_write;
  wire [                  LINES-1:0] line_fill;
  wire [                  LINES-1:0] line_bypass;
  wire [      LINES*VALUE_WIDTH-1:0] bypass_values;
  wire                               write_version;
  wire [             WORD_WIDTH-1:0] write_word;
  wire [      LANES*VALUE_WIDTH-1:0] write_values;
  wire [      LINES*VALUE_WIDTH-1:0] table_value;
  wire [LINES*LANES*VALUE_WIDTH-1:0] fill_values;
  wire                               port_free;

  // Entry register
  reg                                entry_valid_reg;
  reg  [                        1:0] entry_line_reg;
  reg                                entry_version_reg;
  reg  [             WORD_WIDTH-1:0] entry_word_reg;
  reg  [      LANE_SELECT_WIDTH-1:0] entry_lane_reg;
  reg  [            VALUE_WIDTH-1:0] entry_value_reg;
  wire [                  LANES-1:0] entry_lanes;
  wire                               entry_match;
  wire                               entry_drain;
  wire                               entry_ready;

  // Gather register
  reg                                gather_valid_reg;
  reg  [                        1:0] gather_line_reg;
  reg                                gather_version_reg;
  reg  [             WORD_WIDTH-1:0] gather_word_reg;
  reg  [                  LANES-1:0] gather_known_reg;
  reg  [      LANES*VALUE_WIDTH-1:0] gather_values_reg;
  wire                               gather_load;
  wire                               gather_move;

  // Holding register
  reg                                hold_valid_reg;
  reg  [                        1:0] hold_line_reg;
  reg                                hold_version_reg;
  reg  [             WORD_WIDTH-1:0] hold_word_reg;
  reg  [                  LANES-1:0] hold_known_reg;
  reg  [      LANES*VALUE_WIDTH-1:0] hold_values_reg;
  reg                                fill_wait_reg;
  wire                               hold_complete;
  wire                               hold_write;
  wire                               hold_fill;
  wire                               hold_free;
  wire [      LANES*VALUE_WIDTH-1:0] hold_fill_values;

  reg  [       LINES*CODE_WIDTH-1:0] window0_reg;
  reg  [       LINES*CODE_WIDTH-1:0] window1_reg;
  reg  [      LINES*GUARD_WIDTH-1:0] guard0_reg;
  reg  [      LINES*GUARD_WIDTH-1:0] guard1_reg;

  // Apply the pending offset only to an idle channel or when it is unchanged
  assign offset_allowed = channel_idle || (pending_offset == active_offset_reg);
  assign edge_offset = (token_in && offset_allowed) ? pending_offset : active_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_offset_reg <= {OFFSET_WIDTH{1'b0}};
      offset_error_reg  <= 1'b0;
    end else begin
      offset_error_reg <= token_in && !offset_allowed;
      if (token_in && offset_allowed) begin
        active_offset_reg <= pending_offset;
      end
    end
  end

  // Hold a table reset until every edge that latched the old tables has left
  // the time computation, so no tag mixes old and reset entries. Capture
  // stops accepting edges from the clock after the request, and the last
  // edge it took then has left after RESET_DRAIN clocks.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_wait_reg <= 1'b0;
    end else if (table_reset) begin
      reset_wait_reg <= 1'b1;
    end else if (reset_start) begin
      reset_wait_reg <= 1'b0;
    end
  end

  assign reset_start = reset_wait_reg && (drain_count_reg == {DRAIN_WIDTH{1'b0}});
  assign reset_busy  = reset_wait_reg || sequence_active;

  // Write the linear table into both versions
  hl_fin_linear u_linear (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (reset_start),
      .active       (sequence_active),
      .write_version(sequence_version),
      .write_word   (sequence_word),
      .write_values (sequence_values)
  );

  // Flip the version between two samples and hold writes to the freed one
  always @(posedge clk) begin
    if (!rst_n || reset_start) begin
      active_version_reg <= 1'b0;
      drain_count_reg <= {DRAIN_WIDTH{1'b0}};
    end else if (table_reset) begin
      drain_count_reg <= RESET_DRAIN;
    end else if (table_swap && !reset_busy) begin
      active_version_reg <= !active_version_reg;
      drain_count_reg <= CAP_DRAIN;
    end else if (drain_count_reg != {DRAIN_WIDTH{1'b0}}) begin
      drain_count_reg <= drain_count_reg - DRAIN_ONE;
    end
  end

  assign freed_busy = (drain_count_reg != {DRAIN_WIDTH{1'b0}}) || version_busy[!active_version_reg];
  assign write_ready = !reset_busy && !freed_busy && entry_ready;
  assign table_write = table_write_valid && write_ready;
  assign window_write = window_write_valid && write_ready;

  // Store windows per version, with 0 and values above 192 taken as 192
  assign window_value = ((window_write_window == WINDOW_ZERO) || (window_write_window > WINDOW_MAX)) ?
      WINDOW_MAX : window_write_window;

  genvar line;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      wire line_window_write;

      assign line_window_write = window_write && (table_write_line == line);

      always @(posedge clk) begin
        if (!rst_n || reset_start) begin
          window0_reg[line*CODE_WIDTH+:CODE_WIDTH]  <= `HL_WINDOW_RESET;
          window1_reg[line*CODE_WIDTH+:CODE_WIDTH]  <= `HL_WINDOW_RESET;
          guard0_reg[line*GUARD_WIDTH+:GUARD_WIDTH] <= `HL_GUARD_DEFAULT;
          guard1_reg[line*GUARD_WIDTH+:GUARD_WIDTH] <= `HL_GUARD_DEFAULT;
        end else if (line_window_write) begin
          if (active_version_reg) begin
            window0_reg[line*CODE_WIDTH+:CODE_WIDTH]  <= window_value;
            guard0_reg[line*GUARD_WIDTH+:GUARD_WIDTH] <= window_write_guard;
          end else begin
            window1_reg[line*CODE_WIDTH+:CODE_WIDTH]  <= window_value;
            guard1_reg[line*GUARD_WIDTH+:GUARD_WIDTH] <= window_write_guard;
          end
        end
      end

      // Give the line's port to the reset sequence or to the holding register
      assign line_write[line] = sequence_active || (hold_write && (hold_line_reg == line));
      assign line_fill[line]  = hold_fill && (hold_line_reg == line);

      // Serve a lookup of a word not yet written from the registers, newest first
      wire [WORD_WIDTH-1:0] lookup_word;
      wire [LANE_SELECT_WIDTH-1:0] lookup_lane;
      wire entry_hit;
      wire gather_hit;
      wire hold_hit;

      assign lookup_word = edge_code[line*CODE_WIDTH+LANE_SELECT_WIDTH+:WORD_WIDTH];
      assign lookup_lane = edge_code[line*CODE_WIDTH+:LANE_SELECT_WIDTH];
      assign entry_hit = entry_valid_reg && (entry_line_reg == line) && (entry_version_reg == edge_version) &&
                         (entry_word_reg == lookup_word) && (entry_lane_reg == lookup_lane);
      assign gather_hit = gather_valid_reg && (gather_line_reg == line) && (gather_version_reg == edge_version) &&
                          (gather_word_reg == lookup_word) && gather_known_reg[lookup_lane];
      assign hold_hit = hold_valid_reg && (hold_line_reg == line) && (hold_version_reg == edge_version) &&
                        (hold_word_reg == lookup_word) && hold_known_reg[lookup_lane];
      assign line_bypass[line] = entry_hit || gather_hit || hold_hit;
      assign bypass_values[line*VALUE_WIDTH+:VALUE_WIDTH] =
          entry_hit ? entry_value_reg :
          gather_hit ? gather_values_reg[lookup_lane*VALUE_WIDTH+:VALUE_WIDTH] :
          hold_values_reg[lookup_lane*VALUE_WIDTH+:VALUE_WIDTH];

      // Look up the edge's code in this line's table
      hl_fin_table u_table (
          .clk          (clk),
          .read_enable  (edge_valid),
          .read_version (edge_version),
          .read_code    (edge_code[line*CODE_WIDTH+:CODE_WIDTH]),
          .read_value   (table_value[line*VALUE_WIDTH+:VALUE_WIDTH]),
          .bypass_enable(line_bypass[line]),
          .bypass_value (bypass_values[line*VALUE_WIDTH+:VALUE_WIDTH]),
          .write_enable (line_write[line]),
          .fill_enable  (line_fill[line]),
          .write_version(write_version),
          .write_word   (write_word),
          .write_values (write_values),
          .fill_values  (fill_values[line*LANES*VALUE_WIDTH+:LANES*VALUE_WIDTH])
      );
    end
  endgenerate

  // The table RAM has one port, and a lookup always has it. A taken entry
  // passes from the entry register to the gather register, where entries of
  // one word collect, as the calibration builder writes a word's four
  // entries in sequence. A word moves on to the holding register when an
  // entry of another word arrives or no entry follows. There a partial word
  // reads the RAM for its other entries in a free clock, and the complete
  // word is written in another free clock. Lookups take the entries of these
  // registers, so an entry is in place from the clock after it is taken, as
  // with a two-port RAM. A table soft reset drops them all, because the
  // sequence rewrites every word.
  assign port_free = !edge_valid && !sequence_active;

  // Take an entry while the entry register is free or empties this clock.
  // The condition uses registers only, so ready never waits on a lookup.
  assign entry_match = gather_valid_reg && (gather_line_reg == entry_line_reg) &&
                       (gather_version_reg == entry_version_reg) && (gather_word_reg == entry_word_reg);
  assign entry_ready = !entry_valid_reg || !gather_valid_reg || entry_match || !hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || reset_start) begin
      entry_valid_reg <= 1'b0;
    end else if (table_write) begin
      entry_valid_reg <= 1'b1;
    end else if (entry_drain) begin
      entry_valid_reg <= 1'b0;
    end
  end

  // The version is captured with the entry, so a swap in the same clock
  // cannot redirect it
  always @(posedge clk) begin
    if (table_write) begin
      entry_line_reg <= table_write_line;
      entry_version_reg <= !active_version_reg;
      entry_word_reg <= table_write_code[CODE_WIDTH-1:LANE_SELECT_WIDTH];
      entry_lane_reg <= table_write_code[LANE_SELECT_WIDTH-1:0];
      entry_value_reg <= table_write_value;
    end
  end

  // Gather entries of one word
  assign hold_free   = !hold_valid_reg || hold_write;
  assign gather_move = gather_valid_reg && hold_free && !(entry_valid_reg && entry_match);
  assign entry_drain = entry_valid_reg && (!gather_valid_reg || entry_match || gather_move);
  assign gather_load = entry_valid_reg && (!gather_valid_reg || gather_move);
  assign entry_lanes = {{(LANES - 1) {1'b0}}, 1'b1} << entry_lane_reg;

  always @(posedge clk) begin
    if (!rst_n || reset_start) begin
      gather_valid_reg <= 1'b0;
      gather_known_reg <= {LANES{1'b0}};
    end else if (gather_load) begin
      gather_valid_reg <= 1'b1;
      gather_known_reg <= entry_lanes;
    end else if (gather_move) begin
      gather_valid_reg <= 1'b0;
    end else if (entry_drain) begin
      gather_known_reg <= gather_known_reg | entry_lanes;
    end
  end

  always @(posedge clk) begin
    if (gather_load) begin
      gather_line_reg <= entry_line_reg;
      gather_version_reg <= entry_version_reg;
      gather_word_reg <= entry_word_reg;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_gather_lane
      always @(posedge clk) begin
        if (entry_drain && entry_lanes[lane]) begin
          gather_values_reg[lane*VALUE_WIDTH+:VALUE_WIDTH] <= entry_value_reg;
        end
      end
    end
  endgenerate

  // Fill a partial word from the RAM, then write the complete word
  assign hold_complete = &hold_known_reg;
  assign hold_write = hold_valid_reg && hold_complete && port_free;
  assign hold_fill = hold_valid_reg && !hold_complete && !fill_wait_reg && port_free;
  assign hold_fill_values = fill_values[hold_line_reg*LANES*VALUE_WIDTH+:LANES*VALUE_WIDTH];

  always @(posedge clk) begin
    if (!rst_n || reset_start) begin
      hold_valid_reg <= 1'b0;
      hold_known_reg <= {LANES{1'b0}};
      fill_wait_reg  <= 1'b0;
    end else begin
      fill_wait_reg <= hold_fill;
      if (gather_move) begin
        hold_valid_reg <= 1'b1;
        hold_known_reg <= gather_known_reg;
      end else if (hold_write) begin
        hold_valid_reg <= 1'b0;
      end else if (fill_wait_reg) begin
        hold_known_reg <= {LANES{1'b1}};
      end
    end
  end

  always @(posedge clk) begin
    if (gather_move) begin
      hold_line_reg <= gather_line_reg;
      hold_version_reg <= gather_version_reg;
      hold_word_reg <= gather_word_reg;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_hold_lane
      always @(posedge clk) begin
        if (gather_move) begin
          hold_values_reg[lane*VALUE_WIDTH+:VALUE_WIDTH] <= gather_values_reg[lane*VALUE_WIDTH+:VALUE_WIDTH];
        end else if (fill_wait_reg && !hold_known_reg[lane]) begin
          hold_values_reg[lane*VALUE_WIDTH+:VALUE_WIDTH] <= hold_fill_values[lane*VALUE_WIDTH+:VALUE_WIDTH];
        end
      end
    end
  endgenerate

  // Share the write port between the reset sequence and the holding register
  assign write_version = sequence_active ? sequence_version : hold_version_reg;
  assign write_word = sequence_active ? sequence_word : hold_word_reg;
  assign write_values = sequence_active ? sequence_values : hold_values_reg;

  // Compute the time
  hl_fin_time u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .edge_valid  (edge_valid),
      .edge_falling(edge_falling),
      .edge_held   (edge_held),
      .edge_version(edge_version),
      .edge_late   (edge_late),
      .edge_source (edge_source),
      .edge_missing(edge_missing),
      .edge_offset (edge_offset),
      .token_in    (token_in),
      .table_value (table_value),
      .choice_count(choice_count),
      .tag_valid   (tag_valid),
      .tag_falling (tag_falling),
      .tag_time    (tag_time),
      .tag_missing (tag_missing),
      .token_out   (token_out),
      .version_busy(version_busy),
      .busy        (busy)
  );

  assign table_write_ready = write_ready;
  assign offset_error = offset_error_reg;
  assign active_offset = active_offset_reg;
  assign active_version = active_version_reg;
  assign active_window = active_version_reg ? window1_reg : window0_reg;
  assign active_guard = active_version_reg ? guard1_reg : guard0_reg;
  assign table_ready = !reset_busy;
  assign table_busy = reset_busy || freed_busy || !entry_ready;

endmodule
