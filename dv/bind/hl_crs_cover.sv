// Coarse counter cover points

`include "hl_defs.vh"

module hl_crs_cover (
  input logic clk,
  input logic rst_n,
  input logic rollover_valid,
  input logic rollover_ready,
  input logic load_valid
);

  int unsigned hits[2];

  cover_marker: cover property (@(posedge clk) disable iff (!rst_n) rollover_valid && rollover_ready) hits[0]++;
  cover_load: cover property (@(posedge clk) disable iff (!rst_n) load_valid) hits[1]++;

  final begin
    hl_cover_pkg::record("crs-rollover-marker", hits[0]);
    hl_cover_pkg::record("crs-counter-load", hits[1]);
  end

endmodule

bind hl_crs hl_crs_cover u_hl_crs_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .rollover_valid(rollover_valid),
  .rollover_ready(rollover_ready),
  .load_valid    (load_valid)
);
