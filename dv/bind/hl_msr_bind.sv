// Measurement unit checker binding

bind hl_msr hl_msr_checker u_hl_msr_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .unit_request  (unit_request),
  .unit_done     (unit_done),
  .unit_error    (unit_error),
  .soft_reset    (soft_reset),
  .reset_busy    (reset_busy),
  .irq_event     (irq_event),
  .snapshot_event(context_snapshot_event)
);

bind hl_msr_context hl_msr_context_checker u_hl_msr_context_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .start_push      (start_push_reg),
  .start_full      (start_full),
  .start_pop       (start_pop),
  .start_head_valid(start_head_valid),
  .stop_push       (stop_push_reg),
  .stop_full       (stop_full),
  .stop_pop        (stop_pop),
  .stop_head_valid (stop_head_valid),
  .ready_push      (ready_push_reg),
  .ready_full      (ready_full),
  .ready_pop       (ready_pop),
  .ready_head_valid(ready_head_valid),
  .lost            (lost),
  .order_valid     (u_mode.op_valid_2_reg),
  .order_time      (u_mode.time_2),
  .acc_clear       (acc_clear),
  .acc_valid       (acc_valid),
  .accepting       (accepting),
  .live_count      (live_count),
  .limit           (run_limit_reg),
  .run_end         (run_end),
  .snapshot        (snapshot_reg),
  .snapshot_pending(snapshot_pending_reg),
  .acc_count       (acc_count),
  .idle            (idle)
);
