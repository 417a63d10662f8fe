// Wander unit register port checker binding

bind hl_wnd hl_unit_port_checker #(
  .UNIT("hl_wnd")
) u_hl_wnd_port_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .unit_request(unit_request),
  .unit_done   (unit_done),
  .unit_error  (unit_error),
  .soft_reset  (soft_reset),
  .reset_busy  (reset_busy)
);
