// Histogram and coincidence cover points

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_cover #(
  parameter int HST_BANKS = 4
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [HST_BANKS-1:0] bank_hit,
  input logic [HST_BANKS-1:0] bank_running,
  input logic                 soft_reset
);

  int unsigned hits[2];

  cover_every_bank: cover property (@(posedge clk) disable iff (!rst_n) &bank_hit) hits[0]++;
  cover_reset_running: cover property (@(posedge clk) disable iff (!rst_n) soft_reset && |bank_running) hits[1]++;

  final begin
    hl_cover_pkg::record("hst-every-bank", hits[0]);
    hl_cover_pkg::record("hst-reset-running", hits[1]);
  end

endmodule

bind hl_hst hl_hst_cover #(
  .HST_BANKS(HST_BANKS)
) u_hl_hst_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .bank_hit    ({g_bank[3].u_bank.hit, g_bank[2].u_bank.hit, g_bank[1].u_bank.hit, g_bank[0].u_bank.hit}),
  .bank_running(bank_running),
  .soft_reset  (soft_reset)
);

module hl_hst_rmw_cover (
  input logic clk,
  input logic rst_n,
  input logic hit_valid,
  input logic host,
  input logic match_previous
);

  int unsigned hits[1];

  cover_same_bin: cover property (@(posedge clk) disable iff (!rst_n) hit_valid && !host && match_previous) hits[0]++;

  final hl_cover_pkg::record("hst-same-bin-repeat", hits[0]);

endmodule

bind hl_hst_rmw hl_hst_rmw_cover u_hl_hst_rmw_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .hit_valid     (m_valid_reg),
  .host          (m_host_reg),
  .match_previous(m_match_1_reg)
);

module hl_hst_bin_cover (
  input logic clk,
  input logic rst_n,
  input logic underflow,
  input logic overflow
);

  int unsigned hits[2];

  cover_below: cover property (@(posedge clk) disable iff (!rst_n) underflow) hits[0]++;
  cover_above: cover property (@(posedge clk) disable iff (!rst_n) overflow) hits[1]++;

  final begin
    hl_cover_pkg::record("hst-below-range", hits[0]);
    hl_cover_pkg::record("hst-above-range", hits[1]);
  end

endmodule

bind hl_hst_bin hl_hst_bin_cover u_hl_hst_bin_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .underflow(underflow),
  .overflow (overflow)
);

module hl_hst_coinc_cover #(
  parameter int COUNTERS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic [COUNTERS-1:0] found,
  input logic [4:0]          lost_step
);

  int unsigned hits[2];

  cover_coincidence: cover property (@(posedge clk) disable iff (!rst_n) |found) hits[0]++;
  cover_lost: cover property (@(posedge clk) disable iff (!rst_n) lost_step != '0) hits[1]++;

  final begin
    hl_cover_pkg::record("hst-coincidence", hits[0]);
    hl_cover_pkg::record("hst-coincidence-lost", hits[1]);
  end

endmodule

bind hl_hst_coinc hl_hst_coinc_cover #(
  .COUNTERS(COUNTERS)
) u_hl_hst_coinc_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .found    (found_reg),
  .lost_step(lost_step)
);
