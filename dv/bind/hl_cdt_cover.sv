// Calibration cover points

`include "hl_defs.vh"

module hl_cdt_cover #(
  parameter int CHANNELS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic                timeout_event,
  input logic                done_event,
  input logic                offset_load,
  input logic                soft_reset,
  input logic [CHANNELS-1:0] cal_enable,
  input logic [CHANNELS-1:0] host_table_write_valid,
  input logic [CHANNELS-1:0] table_write_valid
);

  int unsigned hits[4];

  cover_timeout: cover property (@(posedge clk) disable iff (!rst_n) timeout_event) hits[0]++;
  cover_offset_load: cover property (@(posedge clk) disable iff (!rst_n) offset_load) hits[1]++;
  cover_reset_running: cover property (@(posedge clk) disable iff (!rst_n) soft_reset && |cal_enable) hits[2]++;
  cover_host_meets_calibration: cover property (@(posedge clk) disable iff (!rst_n)
                                                |host_table_write_valid && |table_write_valid) hits[3]++;

  final begin
    hl_cover_pkg::record("cdt-timeout", hits[0]);
    hl_cover_pkg::record("cdt-offset-load", hits[1]);
    hl_cover_pkg::record("cdt-reset-running", hits[2]);
    hl_cover_pkg::record("cdt-host-meets-calibration", hits[3]);
  end

endmodule

bind hl_cdt hl_cdt_cover #(
  .CHANNELS(CHANNELS)
) u_hl_cdt_cover (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .timeout_event         (timeout_event),
  .done_event            (done_event),
  .offset_load           (offset_load),
  .soft_reset            (soft_reset),
  .cal_enable            (cal_enable),
  .host_table_write_valid(host_table_write_valid),
  .table_write_valid     (table_write_valid)
);
