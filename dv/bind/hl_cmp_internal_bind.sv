// Compression encoder checker binding

bind hl_cmp hl_cmp_internal_checker #(
    .TIME_WIDTH (TIME_WIDTH),
    .BLOCK_BITS (BLOCK_BITS),
    .STAMP_WIDTH(STAMP_WIDTH)
) u_hl_cmp_internal_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .compress    (compress),
    .in_ready    (in_ready),
    .in_0_valid  (in_0_valid),
    .in_0_record (in_0_record),
    .in_1_valid  (in_1_valid),
    .in_1_record (in_1_record),
    .in_time     (in_time),
    .in_stamp    (in_stamp),
    .out_0_valid (out_0_valid),
    .out_0_record(out_0_record),
    .out_1_valid (out_1_valid),
    .out_1_record(out_1_record),
    .held_count  (held_count),
    .step_count_0(step_count[0]),
    .step_count_1(step_count[1]),
    .step_count_2(step_count[2]),
    .accept_1    (accept_1),
    .accept_2    (accept_2),
    .pair_tag_out(pair_tag_out),
    .rest_valid  (rest_valid),
    .tail_valid  (tail_valid_reg),
    .oldest_valid(oldest_valid),
    .oldest_stamp(oldest_stamp),
    .idle        (idle)
);
