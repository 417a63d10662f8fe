// Channel wrapper checker binding

bind hl_channel hl_channel_checker u_hl_channel_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .flush       (flush),
  .apply_token (apply_token),
  .token_out   (token_out),
  .offset_error(offset_error),
  .channel_idle(channel_idle),
  .active_enable(active_enable),
  .capture_busy(capture_busy)
);
