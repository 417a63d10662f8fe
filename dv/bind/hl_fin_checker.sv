// Fine-time correction checker

`include "hl_defs.vh"

module hl_fin_checker (
  input logic                                        clk,
  input logic                                        rst_n,
  input logic                                        flush,
  input logic                                        table_reset,
  input logic                                        reset_start,
  input logic                                        edge_valid,
  input logic                                        edge_held,
  input logic                                        edge_version,
  input logic [`HL_LINES-1:0]                        edge_late,
  input logic [2*`HL_LINES-1:0]                      edge_source,
  input logic                                        token_in,
  input logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
  input logic [`HL_OFFSET_WIDTH-1:0]                 pending_offset,
  input logic                                        channel_idle,
  input logic [`HL_LINES*`HL_TABLE_WIDTH-1:0]        table_value,
  input logic                                        table_write_valid,
  input logic                                        window_write_valid,
  input logic                                        table_write_ready,
  input logic                                        table_swap,
  input logic [`HL_LINES-1:0]                        write_landing,
  input logic                                        write_landing_version,
  input logic                                        tag_valid,
  input logic [`HL_TIME_WIDTH-1:0]                   tag_time,
  input logic                                        token_out,
  input logic                                        offset_error,
  input logic [`HL_OFFSET_WIDTH-1:0]                 active_offset,
  input logic                                        active_version,
  input logic                                        table_ready,
  input logic                                        table_busy,
  input logic                                        busy
);

  localparam int LATENCY = `HL_FIN_LATENCY;
  localparam int CHOICE = `HL_FIN_CHOICE_STAGE;
  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam int VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;

  logic [`HL_OFFSET_WIDTH-1:0] model_offset;
  logic                        offset_allowed;
  logic [`HL_OFFSET_WIDTH-1:0] edge_offset;
  logic [LATENCY-1:0]          live;
  logic [LATENCY-1:0]          live_version;
  logic [LATENCY:0]            warm;
  logic                        rewriting;

  // Time equation of the interface specification, with the count of the
  // edge's own sample taken from the choice copy of its held bit
  function automatic logic [TIME_WIDTH-1:0] expected_time(
    input logic [`HL_LINES*VALUE_WIDTH-1:0]                values,
    input logic [`HL_LINES-1:0]                            late,
    input logic [2*`HL_LINES-1:0]                          source,
    input logic                                            held,
    input logic [`HL_CHOICE_COPIES*COUNT_WIDTH-1:0]        copies,
    input logic [`HL_OFFSET_WIDTH-1:0]                     offset
  );
    longint sum;
    longint average;
    longint count;
    int     line;
    int     from;
    sum = 0;
    for (line = 0; line < `HL_LINES; line++) begin
      from = int'(source[2*line+:2]);
      sum += longint'(values[from*VALUE_WIDTH+:VALUE_WIDTH]) - (late[from] ? `HL_PERIOD_LSB : 0);
    end
    average = (sum + 2 >= 0) ? (sum + 2) / 4 : -((3 - (sum + 2)) / 4);
    count = longint'(copies[(held ? 1 : 0)*COUNT_WIDTH+:COUNT_WIDTH]);
    return TIME_WIDTH'(count * `HL_PERIOD_LSB - average + longint'($signed(offset)));
  endfunction

  // Track the offset rule beside the design
  assign offset_allowed = channel_idle || (pending_offset == model_offset);
  assign edge_offset = (token_in && offset_allowed) ? pending_offset : model_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_offset <= '0;
      live <= '0;
      live_version <= '0;
      warm <= '0;
      rewriting <= 1'b1;
    end else begin
      rewriting <= (rewriting || reset_start) && !table_ready;
      if (token_in && offset_allowed) begin
        model_offset <= pending_offset;
      end
      live <= flush ? '0 : {live[LATENCY-2:0], edge_valid};
      live_version <= {live_version[LATENCY-2:0], edge_version};
      warm <= {warm[LATENCY-1:0], 1'b1};
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Coarse assignment: the tag equals the time equation, exactly eight clocks on
  a_coarse: assert property (
    edge_valid && !flush ##1 !flush [*(LATENCY-1)] |=>
      tag_valid && tag_time == expected_time($past(table_value, LATENCY - 1), $past(edge_late, LATENCY),
                                             $past(edge_source, LATENCY), $past(edge_held, LATENCY),
                                             $past(choice_count, LATENCY - CHOICE),
                                             $past(edge_offset, LATENCY)))
    else $error("hl_fin_checker: tag time differs from the time equation");

  a_tag_source: assert property (warm[LATENCY] && tag_valid |-> $past(edge_valid, LATENCY))
    else $error("hl_fin_checker: tag without an edge");

  a_token: assert property (warm[LATENCY] |-> token_out == $past(token_in, LATENCY))
    else $error("hl_fin_checker: token out of step");

  // Offset rule
  a_offset: assert property (active_offset == model_offset)
    else $error("hl_fin_checker: active offset differs from the offset rule");

  a_offset_error: assert property (##1 offset_error == $past(token_in && !offset_allowed))
    else $error("hl_fin_checker: offset error pulse wrong");

  // Tables
  a_ready: assert property (table_write_ready == !table_busy)
    else $error("hl_fin_checker: write ready and table busy disagree");

  a_sequence: assert property (!table_ready |-> table_busy)
    else $error("hl_fin_checker: sequence running without table busy");

  a_freed: assert property (table_write_ready |-> !(|(live & (live_version ^ {LATENCY{active_version}}))))
    else $error("hl_fin_checker: freed version writable while an edge uses it");

  // A write lands a clock after it is taken, so no edge may read its version then
  a_landing: assert property (edge_valid && table_ready && |write_landing |-> edge_version != write_landing_version)
    else $error("hl_fin_checker: edge reads the version of a write still landing");

  a_swap: assert property (table_swap && table_ready && !table_reset |=> active_version != $past(active_version))
    else $error("hl_fin_checker: swap did not flip the version");

  a_version: assert property (!table_swap && !reset_start |=> $stable(active_version))
    else $error("hl_fin_checker: version changed without a swap or table reset");

  // A table reset stops new edges at once and rewrites the tables only once
  // the edges already accepted have left, so no tag mixes old and new entries
  a_reset_hold: assert property (table_reset |=> !table_ready [*(`HL_CAP_LATENCY + 1)])
    else $error("hl_fin_checker: table ready during the drain of a table reset");

  a_reset_drained: assert property (reset_start |-> !(|live) && !edge_valid)
    else $error("hl_fin_checker: table reset sequence started with an edge inside");

  a_reset_quiet: assert property (rewriting |-> !edge_valid)
    else $error("hl_fin_checker: edge during the table reset sequence");

  a_reset_version: assert property (reset_start |=> active_version == 1'b0)
    else $error("hl_fin_checker: table reset left a version other than 0");

  a_busy: assert property (edge_valid && !flush |=> busy)
    else $error("hl_fin_checker: busy low with an edge inside");

endmodule

bind hl_fin hl_fin_checker u_hl_fin_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .flush             (flush),
  .table_reset       (table_reset),
  .reset_start       (reset_start),
  .edge_valid        (edge_valid),
  .edge_held         (edge_held),
  .edge_version      (edge_version),
  .edge_late         (edge_late),
  .edge_source       (edge_source),
  .token_in          (token_in),
  .choice_count      (choice_count),
  .pending_offset    (pending_offset),
  .channel_idle      (channel_idle),
  .table_value       (table_value),
  .table_write_valid (table_write_valid),
  .window_write_valid(window_write_valid),
  .table_write_ready (table_write_ready),
  .table_swap        (table_swap),
  .write_landing     (u_hl_fin_table_checker.landing),
  .write_landing_version(u_hl_fin_table_checker.landing_version),
  .tag_valid         (tag_valid),
  .tag_time          (tag_time),
  .token_out         (token_out),
  .offset_error      (offset_error),
  .active_offset     (active_offset),
  .active_version    (active_version),
  .table_ready       (table_ready),
  .table_busy        (table_busy),
  .busy              (busy)
);
