// Capture cover points

`include "hl_defs.vh"

module hl_cap_cover (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 both_edges,
  input logic                 edge_valid,
  input logic                 edge_missing,
  input logic [`HL_LINES-1:0] cal_hit_valid
);

  int unsigned hits[3];

  cover_two_edges: cover property (@(posedge clk) disable iff (!rst_n) both_edges) hits[0]++;
  cover_missing_line: cover property (@(posedge clk) disable iff (!rst_n) edge_valid && edge_missing) hits[1]++;
  cover_calibration_hit: cover property (@(posedge clk) disable iff (!rst_n) |cal_hit_valid) hits[2]++;

  final begin
    hl_cover_pkg::record("cap-two-edges", hits[0]);
    hl_cover_pkg::record("cap-missing-line", hits[1]);
    hl_cover_pkg::record("cap-calibration-hit", hits[2]);
  end

endmodule

bind hl_cap hl_cap_cover u_hl_cap_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .both_edges   (both_edges),
  .edge_valid   (edge_valid),
  .edge_missing (edge_missing),
  .cal_hit_valid(cal_hit_valid)
);
