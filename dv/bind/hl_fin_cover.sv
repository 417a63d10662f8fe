// Fine-time cover points

`include "hl_defs.vh"

module hl_fin_cover (
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          choice_valid,
  input logic                                          held,
  input logic [1:0]                                    period,
  input logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
  input logic                                          tag_valid,
  input logic [`HL_OFFSET_WIDTH-1:0]                   active_offset,
  input logic                                          table_swap,
  input logic                                          busy
);

  localparam logic [`HL_OFFSET_WIDTH-1:0] OFFSET_LOWEST = {1'b1, {(`HL_OFFSET_WIDTH - 1) {1'b0}}};
  localparam logic [`HL_OFFSET_WIDTH-1:0] OFFSET_HIGHEST = {1'b0, {(`HL_OFFSET_WIDTH - 1) {1'b1}}};

  logic [`HL_COARSE_WIDTH-1:0] same_count;
  int unsigned hits[5];

  // The count of the sample's own period, for a held edge one copy further on
  assign same_count = choice_count[int'(held)*`HL_COARSE_WIDTH+:`HL_COARSE_WIDTH];

  // An edge placed before the period boundary in the first clock after the counter wrapped
  cover_rollover_edge: cover property (@(posedge clk) disable iff (!rst_n)
                                       choice_valid && period != 2'd0 && same_count == '0) hits[0]++;
  cover_previous_period: cover property (@(posedge clk) disable iff (!rst_n)
                                         choice_valid && period != 2'd0) hits[1]++;
  cover_offset_lowest: cover property (@(posedge clk) disable iff (!rst_n)
                                       tag_valid && active_offset == OFFSET_LOWEST) hits[2]++;
  cover_offset_highest: cover property (@(posedge clk) disable iff (!rst_n)
                                        tag_valid && active_offset == OFFSET_HIGHEST) hits[3]++;
  cover_swap_busy: cover property (@(posedge clk) disable iff (!rst_n) table_swap && busy) hits[4]++;

  final begin
    hl_cover_pkg::record("fin-rollover-edge", hits[0]);
    hl_cover_pkg::record("fin-previous-period", hits[1]);
    hl_cover_pkg::record("fin-offset-lowest", hits[2]);
    hl_cover_pkg::record("fin-offset-highest", hits[3]);
    hl_cover_pkg::record("fin-swap-in-flight", hits[4]);
  end

endmodule

bind hl_fin hl_fin_cover u_hl_fin_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .choice_valid (u_time.valid_reg[`HL_FIN_CHOICE_STAGE-1]),
  .held         (u_time.held_reg[`HL_FIN_CHOICE_STAGE-1]),
  .period       (u_time.period),
  .choice_count (choice_count),
  .tag_valid    (tag_valid),
  .active_offset(active_offset),
  .table_swap   (table_swap),
  .busy         (busy)
);
