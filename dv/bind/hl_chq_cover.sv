// Channel queue cover points

`include "hl_defs.vh"

module hl_chq_cover #(
  parameter int QUEUE_DEPTH = `HL_QUEUE_DEPTH
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic [$clog2(QUEUE_DEPTH):0] queue_level,
  input logic                         loss_event,
  input logic                         filter_valid,
  input logic                         edge_pass,
  input logic                         gate_pass,
  input logic                         dead_over,
  input logic                         divide_drop
);

  int unsigned hits[5];

  cover_queue_full: cover property (@(posedge clk) disable iff (!rst_n) queue_level == QUEUE_DEPTH) hits[0]++;
  cover_loss: cover property (@(posedge clk) disable iff (!rst_n) loss_event) hits[1]++;
  cover_gate_drop: cover property (@(posedge clk) disable iff (!rst_n) filter_valid && edge_pass && !gate_pass) hits[2]++;
  cover_dead_time_drop: cover property (@(posedge clk) disable iff (!rst_n)
                                        filter_valid && edge_pass && gate_pass && !dead_over) hits[3]++;
  cover_divider_drop: cover property (@(posedge clk) disable iff (!rst_n) divide_drop) hits[4]++;

  final begin
    hl_cover_pkg::record("chq-queue-full", hits[0]);
    hl_cover_pkg::record("chq-loss", hits[1]);
    hl_cover_pkg::record("chq-gate-drop", hits[2]);
    hl_cover_pkg::record("chq-dead-time-drop", hits[3]);
    hl_cover_pkg::record("chq-divider-drop", hits[4]);
  end

endmodule

bind hl_chq hl_chq_cover #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_hl_chq_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .queue_level (queue_level),
  .loss_event  (loss_event),
  .filter_valid(filter_valid_reg),
  .edge_pass   (edge_pass),
  .gate_pass   (gate_pass),
  .dead_over   (dead_over),
  .divide_drop (divide_drop)
);
