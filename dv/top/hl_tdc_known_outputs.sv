// Known control outputs after reset

module hl_tdc_known_outputs #(
    parameter int CHANNELS = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                s_axil_awready,
    input logic                s_axil_wready,
    input logic                s_axil_bvalid,
    input logic                s_axil_arready,
    input logic                s_axil_rvalid,
    input logic                m_axi_awvalid,
    input logic                m_axi_wvalid,
    input logic                m_axi_bready,
    input logic                irq,
    input logic [CHANNELS-1:0] cal_select
);

  logic   reset_seen = 0;
  logic   released = 0;
  longint clocks_checked = 0;
  int     errors = 0;

  // Check every clock from the first one after the first reset ends
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1;
    end else if (reset_seen) begin
      if (!released) $display("known outputs: reset released at %0t", $time);
      released <= 1;
      clocks_checked <= clocks_checked + 1;
      if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                      m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq, cal_select})) begin
        errors <= errors + 1;
        if (errors < 10)
          $error("known outputs: unknown control output at %0t: awready %b wready %b bvalid %b arready %b rvalid %b, awvalid %b wvalid %b bready %b, irq %b cal_select %b",
                 $time, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                 m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq, cal_select);
      end
    end
  end

  // Fail a run that never left reset
  final begin
    if (clocks_checked == 0) $error("known outputs: no clock checked after reset");
    else if (errors == 0) $display("known outputs: every control output known in %0d clocks after reset", clocks_checked);
    else $error("known outputs: %0d clocks with an unknown control output", errors);
  end

endmodule

bind tb_hl_tdc hl_tdc_known_outputs #(
    .CHANNELS(CHANNELS)
) u_known_outputs (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq),
    .cal_select    (cal_select)
);
