// Calibration unit harness

`include "hl_defs.vh"

module hl_cdt_harness #(
  parameter int CHANNELS = 16
) (
  input logic  clk,
  input logic  rst_n,
  hl_cdt_ports cdt
);

  hl_cdt #(
    .CHANNELS(CHANNELS)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .unit_request            (cdt.unit_request),
    .unit_write              (cdt.unit_write),
    .unit_address            (cdt.unit_address),
    .unit_write_data         (cdt.unit_write_data),
    .unit_write_strobe       (cdt.unit_write_strobe),
    .unit_done               (cdt.unit_done),
    .unit_read_data          (cdt.unit_read_data),
    .unit_error              (cdt.unit_error),
    .soft_reset              (cdt.soft_reset),
    .table_reset             (cdt.table_reset),
    .reset_busy              (cdt.reset_busy),
    .done_event              (cdt.done_event),
    .timeout_event           (cdt.timeout_event),
    .error_event             (cdt.error_event),
    .channel_enabled         (cdt.channel_enabled),
    .active_offset           (cdt.active_offset),
    .cal_enable              (cdt.cal_enable),
    .cal_falling             (cdt.cal_falling),
    .cal_hit_valid           (cdt.cal_hit_valid),
    .cal_hit_code            (cdt.cal_hit_code),
    .host_cal_select         (cdt.host_cal_select),
    .cal_select              (cdt.cal_select),
    .cal_source              (cdt.cal_source),
    .cal_tag_valid           (cdt.cal_tag_valid),
    .cal_tag_falling         (cdt.cal_tag_falling),
    .cal_tag_time            (cdt.cal_tag_time),
    .host_table_write_valid  (cdt.host_table_write_valid),
    .host_window_write_valid (cdt.host_window_write_valid),
    .host_table_write_ready  (cdt.host_table_write_ready),
    .host_table_write_line   (cdt.host_table_write_line),
    .host_table_write_code   (cdt.host_table_write_code),
    .host_table_write_value  (cdt.host_table_write_value),
    .host_window_write_window(cdt.host_window_write_window),
    .host_window_write_guard (cdt.host_window_write_guard),
    .host_table_swap         (cdt.host_table_swap),
    .table_write_valid       (cdt.table_write_valid),
    .window_write_valid      (cdt.window_write_valid),
    .table_write_ready       (cdt.table_write_ready),
    .table_write_line        (cdt.table_write_line),
    .table_write_code        (cdt.table_write_code),
    .table_write_value       (cdt.table_write_value),
    .window_write_window     (cdt.window_write_window),
    .window_write_guard      (cdt.window_write_guard),
    .table_swap              (cdt.table_swap),
    .table_busy              (cdt.table_busy),
    .active_version          (cdt.active_version),
    .offset_load             (cdt.offset_load),
    .offset_load_mask        (cdt.offset_load_mask),
    .proposed_offset         (cdt.proposed_offset)
  );

endmodule
