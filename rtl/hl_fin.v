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

  reg  [     OFFSET_WIDTH-1:0] active_offset_reg;
  reg                          offset_error_reg;
  wire                         offset_allowed;
  wire [     OFFSET_WIDTH-1:0] edge_offset;

  wire                         sequence_active;
  wire                         sequence_version;
  wire [       WORD_WIDTH-1:0] sequence_word;
  wire [LANES*VALUE_WIDTH-1:0] sequence_values;

  reg                          active_version_reg;
  reg  [      DRAIN_WIDTH-1:0] drain_count_reg;
  reg                          reset_wait_reg;
  wire                         reset_start;
  wire                         reset_busy;
  wire [                  1:0] version_busy;
  wire                         freed_busy;
  wire                         write_ready;
  wire                         table_write;
  wire                         window_write;
  wire [       CODE_WIDTH-1:0] window_value;

  wire [            LINES-1:0] line_write;
  wire                         write_version;
  wire [       WORD_WIDTH-1:0] write_word;
  wire [            LANES-1:0] write_lanes;
  wire [LANES*VALUE_WIDTH-1:0] write_values;
  reg  [            LINES-1:0] write_enable_reg;
  reg  [      LINES*LANES-1:0] write_lanes_reg;
  reg                          write_version_reg;
  reg  [       WORD_WIDTH-1:0] write_word_reg;
  reg  [LANES*VALUE_WIDTH-1:0] write_values_reg;
  wire [LINES*VALUE_WIDTH-1:0] table_value;

  reg  [ LINES*CODE_WIDTH-1:0] window0_reg;
  reg  [ LINES*CODE_WIDTH-1:0] window1_reg;
  reg  [LINES*GUARD_WIDTH-1:0] guard0_reg;
  reg  [LINES*GUARD_WIDTH-1:0] guard1_reg;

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
  assign reset_busy = reset_wait_reg || sequence_active;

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
  assign write_ready = !reset_busy && !freed_busy;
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

      // Register this line's enable and lanes, so a flop drives every macro pin
      assign line_write[line] = sequence_active || (table_write && (table_write_line == line));

      always @(posedge clk) begin
        if (!rst_n) begin
          write_enable_reg[line] <= 1'b0;
          write_lanes_reg[line*LANES+:LANES] <= {LANES{1'b0}};
        end else begin
          write_enable_reg[line] <= line_write[line];
          write_lanes_reg[line*LANES+:LANES] <= {LANES{line_write[line]}} & write_lanes;
        end
      end

      // Look up the edge's code in this line's table
      hl_fin_table u_table (
          .clk          (clk),
          .read_enable  (edge_valid),
          .read_version (edge_version),
          .read_code    (edge_code[line*CODE_WIDTH+:CODE_WIDTH]),
          .read_value   (table_value[line*VALUE_WIDTH+:VALUE_WIDTH]),
          .write_enable (write_enable_reg[line]),
          .write_version(write_version_reg),
          .write_word   (write_word_reg),
          .write_lanes  (write_lanes_reg[line*LANES+:LANES]),
          .write_values (write_values_reg)
      );
    end
  endgenerate

  // Share the write port between the reset sequence and single entries
  assign write_version = sequence_active ? sequence_version : !active_version_reg;
  assign write_word = sequence_active ? sequence_word : table_write_code[CODE_WIDTH-1:2];
  assign write_lanes = sequence_active ? {LANES{1'b1}} : ({{(LANES - 1) {1'b0}}, 1'b1} << table_write_code[1:0]);
  assign write_values = sequence_active ? sequence_values : {LANES{table_write_value}};

  // Land every write in the macros one clock after it is taken. The version
  // is captured with the request, so a swap in the same clock cannot redirect
  // it. No edge reads the written version in the landing clock, because an
  // edge latches a version only while it is active and reaches hl_fin
  // HL_CAP_LATENCY clocks later. That also covers the last write of the reset
  // sequence, which lands in the first clock of table_ready.
  always @(posedge clk) begin
    if (|line_write) begin
      write_version_reg <= write_version;
      write_word_reg <= write_word;
      write_values_reg <= write_values;
    end
  end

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
  assign table_busy = reset_busy || freed_busy;

endmodule
