// Block cover points

`include "hl_defs.vh"

module hl_tdc_cover #(
  parameter int CHANNELS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic [CHANNELS-1:0] lane_valid
);

  int unsigned hits[1];

  cover_sixteen_at_once: cover property (@(posedge clk) disable iff (!rst_n)
                                         CHANNELS == 16 && &lane_valid) hits[0]++;

  final hl_cover_pkg::record("top-sixteen-at-once", hits[0]);

endmodule

bind hl_tdc hl_tdc_cover #(
  .CHANNELS(CHANNELS)
) u_hl_tdc_cover (
  .clk       (clk),
  .rst_n     (rst_n),
  .lane_valid(lane_valid)
);
