// Register block checker binding

bind hl_reg hl_reg_checker #(
  .CHANNELS(CHANNELS)
) u_hl_reg_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .s_axil_awvalid     (s_axil_awvalid),
  .s_axil_awready     (s_axil_awready),
  .s_axil_awaddr      (s_axil_awaddr),
  .s_axil_wvalid      (s_axil_wvalid),
  .s_axil_wready      (s_axil_wready),
  .s_axil_wdata       (s_axil_wdata),
  .s_axil_wstrb       (s_axil_wstrb),
  .s_axil_bvalid      (s_axil_bvalid),
  .s_axil_bready      (s_axil_bready),
  .s_axil_bresp       (s_axil_bresp),
  .s_axil_arvalid     (s_axil_arvalid),
  .s_axil_arready     (s_axil_arready),
  .s_axil_araddr      (s_axil_araddr),
  .s_axil_rvalid      (s_axil_rvalid),
  .s_axil_rready      (s_axil_rready),
  .s_axil_rdata       (s_axil_rdata),
  .s_axil_rresp       (s_axil_rresp),
  .apply_token        (apply_token),
  .flush              (flush),
  .load_valid         (load_valid),
  .table_reset        (table_reset),
  .dma_soft_reset     (dma_soft_reset),
  .table_write_valid  (table_write_valid),
  .window_write_valid (window_write_valid),
  .table_write_ready  (table_write_ready),
  .table_write_line   (table_write_line),
  .table_write_code   (table_write_code),
  .table_write_value  (table_write_value),
  .window_write_window(window_write_window),
  .window_write_guard (window_write_guard)
);
