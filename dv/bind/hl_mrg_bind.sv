// Merge checker binding in the block

// The checker is bound in the top so that it sees the counter load
bind hl_tdc hl_mrg_checker #(
    .CHANNELS(CHANNELS)
) u_hl_mrg_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (u_mrg.flush),
    .in_valid  (u_mrg.in_valid),
    .in_ready  (u_mrg.in_ready),
    .in_record (u_mrg.in_record),
    .out_valid (u_mrg.out_valid),
    .out_ready (u_mrg.out_ready),
    .out_record(u_mrg.out_record),
    .empty     (u_mrg.empty),
    .count_load(load_valid)
);
