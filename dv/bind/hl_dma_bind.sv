// Stream writer checker binding

bind hl_dma hl_dma_checker u_hl_dma_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .m_axi_awvalid      (m_axi_awvalid),
  .m_axi_awready      (m_axi_awready),
  .m_axi_awaddr       (m_axi_awaddr),
  .m_axi_awlen        (m_axi_awlen),
  .m_axi_wvalid       (m_axi_wvalid),
  .m_axi_wready       (m_axi_wready),
  .m_axi_wdata        (m_axi_wdata),
  .m_axi_wstrb        (m_axi_wstrb),
  .m_axi_wlast        (m_axi_wlast),
  .m_axi_bvalid       (m_axi_bvalid),
  .m_axi_bready       (m_axi_bready),
  .in_valid           (in_valid),
  .in_ready           (in_ready),
  .soft_reset         (soft_reset),
  .soft_reset_done    (soft_reset_done),
  .ring_head          (ring_head),
  .ring_tail          (ring_tail),
  .ring_mask          (ring_mask_reg),
  .issue              (issue),
  .issue_pointer      (issue_pointer_reg),
  .issue_pointer_after(issue_pointer_after),
  .stopped            (stopped),
  .in_pair            (in_pair)
);
