// Calibration unit checker binding

bind hl_cdt hl_cdt_checker #(
  .CHANNELS(CHANNELS)
) u_hl_cdt_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .unit_request           (unit_request),
  .unit_done              (unit_done),
  .soft_reset             (stop_now),
  .reset_busy             (reset_busy),
  .cal_enable             (cal_enable),
  .host_table_write_valid (host_table_write_valid),
  .host_window_write_valid(host_window_write_valid),
  .host_table_write_ready (host_table_write_ready),
  .table_write_valid      (table_write_valid),
  .window_write_valid     (window_write_valid),
  .table_write_ready      (table_write_ready),
  .table_write_line       (table_write_line),
  .table_write_code       (table_write_code),
  .table_write_value      (table_write_value),
  .table_swap             (table_swap),
  .table_busy             (table_busy),
  .active_version         (active_version),
  .own_port               (own_port_reg),
  .run_mask               (run_mask),
  .line_count             (line_count),
  .count_last             (u_count.count_last_reg),
  .bin_write              ({u_count.g_line[3].u_histogram.write_valid_reg, u_count.g_line[2].u_histogram.write_valid_reg,
                            u_count.g_line[1].u_histogram.write_valid_reg, u_count.g_line[0].u_histogram.write_valid_reg}),
  .bin_value              ({u_count.g_line[3].u_histogram.write_value_reg, u_count.g_line[2].u_histogram.write_value_reg,
                            u_count.g_line[1].u_histogram.write_value_reg, u_count.g_line[0].u_histogram.write_value_reg}),
  .offset_run             (offset_running),
  .error_event            (error_event),
  .offset_load            (offset_load),
  .command_load           (u_control.command_load),
  .offset_complete        (u_offset.complete_reg),
  .offset_failed          (u_offset.failed_reg)
);
