// Merge checker binding in the unit test

bind hl_mrg hl_mrg_checker #(
    .CHANNELS(CHANNELS)
) u_hl_mrg_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_record (in_record),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_record(out_record),
    .empty     (empty),
    .count_load(1'b0)
);
