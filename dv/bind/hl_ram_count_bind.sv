// Counting RAM checker binding

bind hl_ram_count hl_ram_count_checker #(
  .BINS    (BINS),
  .WIDTH   (WIDTH),
  .BIN_BITS(BIN_BITS)
) u_hl_ram_count_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .read_enable  (read_enable),
  .read_both    (read_both),
  .read_bin     (read_bin),
  .write_enable (write_enable),
  .write_bin    (write_bin),
  .write_data   (write_data),
  .clear_enable (clear_enable),
  .clear_pair   (clear_pair),
  .live         (live_reg),
  .copy_0_enable(copy_0_enable),
  .copy_0_write (copy_0_write),
  .copy_0_addr  (copy_0_addr),
  .copy_1_enable(copy_1_enable),
  .copy_1_write (copy_1_write),
  .copy_1_addr  (copy_1_addr),
  .rd_data      (rd_data)
);
