// Wander cover points

`include "hl_defs.vh"
`include "hl_wnd_defs.vh"

module hl_wnd_cover #(
  parameter int INDEX_WIDTH = 12
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   sample_valid,
  input logic                   sample_missing,
  input logic                   append,
  input logic [INDEX_WIDTH-1:0] append_address,
  input logic                   soft_reset,
  input logic                   engine_busy
);

  int unsigned hits[3];

  cover_missing: cover property (@(posedge clk) disable iff (!rst_n) sample_valid && sample_missing) hits[0]++;
  cover_ring_wrap: cover property (@(posedge clk) disable iff (!rst_n) append && append_address == '1) hits[1]++;
  cover_reset_running: cover property (@(posedge clk) disable iff (!rst_n) soft_reset && engine_busy) hits[2]++;

  final begin
    hl_cover_pkg::record("wnd-missing-sample", hits[0]);
    hl_cover_pkg::record("wnd-ring-wrap", hits[1]);
    hl_cover_pkg::record("wnd-reset-running", hits[2]);
  end

endmodule

bind hl_wnd hl_wnd_cover #(
  .INDEX_WIDTH(`HL_WND_INDEX_WIDTH)
) u_hl_wnd_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .sample_valid  (sample_valid),
  .sample_missing(sample_missing),
  .append        (u_engine.u_ring.append_write_reg),
  .append_address(u_engine.u_ring.port_address_reg),
  .soft_reset    (soft_reset),
  .engine_busy   (engine_busy)
);
