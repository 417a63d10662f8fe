// Stream compression checker binding

bind hl_cmp hl_cmp_checker #(
    .TIME_WIDTH(TIME_WIDTH)
) u_hl_cmp_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .compress    (compress),
    .release_held(release_held),
    .in_0_valid  (in_0_valid),
    .in_0_record (in_0_record),
    .in_1_valid  (in_1_valid),
    .in_1_record (in_1_record),
    .in_ready    (in_ready),
    .out_0_valid (out_0_valid),
    .out_0_record(out_0_record),
    .out_1_valid (out_1_valid),
    .out_1_record(out_1_record),
    .held_count  (held_count),
    .idle        (idle)
);
