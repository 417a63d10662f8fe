// Histogram and coincidence checker bindings

bind hl_hst hl_hst_checker #(
  .CHANNELS (CHANNELS),
  .HST_BANKS(HST_BANKS),
  .BINS     (BINS)
) u_hl_hst_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .unit_request (unit_request),
  .unit_done    (unit_done),
  .unit_error   (unit_error),
  .soft_reset   (soft_reset),
  .reset_busy   (reset_busy),
  .bus_valid    (bus_valid),
  .bus_time     (bus_time),
  .bus_horizon  (bus_horizon),
  .bank_running (bank_running),
  .bank_busy    (bank_busy),
  .bank_clearing(bank_clearing),
  .bank_clear   (bank_clear),
  .bank_counters(bank_counters),
  .coinc_running(coinc_running),
  .coinc_busy   (coinc_busy),
  .coinc_clear  (coinc_clear),
  .coinc_counts (coinc_counts),
  .coinc_lost   (coinc_lost)
);

bind hl_hst_fifo hl_hst_fifo_checker #(
  .DEPTH        (DEPTH),
  .WIDTH        (WIDTH),
  .POINTER_WIDTH(POINTER_WIDTH)
) u_hl_hst_fifo_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .flush        (flush),
  .push         (push),
  .push_data    (push_data),
  .pop          (pop),
  .valid        (valid_reg),
  .pending      (pending_reg),
  .read_pointer (read_pointer_reg),
  .write_pointer(write_pointer_reg),
  .head_valid   (head_valid),
  .head_data    (head_data),
  .next_valid   (next_valid),
  .next_data    (next_data),
  .full         (full),
  .drop         (drop)
);

bind hl_hst_rmw hl_hst_bin_checker #(
  .BIN_BITS   (BIN_BITS),
  .VALUE_WIDTH(VALUE_WIDTH)
) u_hl_hst_bin_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .flush      (flush),
  .clear_start(clear_start),
  .clearing   (clearing),
  .hit_enter  (l_valid_reg),
  .hit_bin    (l_bin_reg),
  .write_valid(w1_valid_reg),
  .write_bin  (w1_bin_reg),
  .write_value(w1_value_reg),
  .read_done  (read_done),
  .read_bin   (m_bin_reg),
  .read_data  (read_data)
);

bind hl_hst_pair hl_hst_pair_checker #(
  .CHANNELS(CHANNELS)
) u_hl_hst_pair_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .flush        (flush),
  .request      (request),
  .grant        (grant),
  .retire       (retire),
  .start_settled(head_settled),
  .pair_valid   (pair_valid),
  .pair_stop    (pair_stop),
  .pair_start   (pair_start),
  .pair_no_start(pair_no_start)
);

bind hl_hst_step hl_hst_step_checker #(
  .CHANNELS  (CHANNELS),
  .NEAR_WIDTH(NEAR_WIDTH)
) u_hl_hst_step_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .chosen    (chosen),
  .head_valid(head_valid),
  .head_time (head_time),
  .horizon   (horizon)
);

bind hl_hst_pair hl_hst_near_checker #(
  .CHANNELS  (CHANNELS),
  .TIME_WIDTH(TIME_WIDTH),
  .NEAR_WIDTH(NEAR_WIDTH)
) u_hl_hst_near_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .flush           (flush),
  .horizon         (horizon),
  .start_push      (start_push),
  .start_drop      (start_drop),
  .start_pop       (start_pop),
  .start_head_valid(start_head_valid),
  .start_time      (start_time),
  .start_head_time (head_time),
  .stop_push       (take & stop_mask & ~start_lane &
                    ((event_falling & {CHANNELS{stop_falling}}) | (~event_falling & {CHANNELS{stop_rising}}))),
  .stop_drop       (stop_drop),
  .stop_pop        (grant & ~start_lane),
  .stop_empty      (stop_empty),
  .event_time      (event_time),
  .stop_head_time  (stop_head_time)
);
