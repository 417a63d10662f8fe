// Build without the histogram unit

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_tdc_no_hst #(
  parameter int CHANNELS = 16
);

  logic clk = 0;
  logic rst_n = 0;
  int   errors = 0;

  always #1.0416 clk = !clk;

  logic [CHANNELS*`HL_LINES*`HL_TAPS-1:0] tap_data = '0;
  logic [CHANNELS-1:0] cal_select;
  logic                irq;

  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [19:0] s_axil_awaddr;
  logic [2:0]  s_axil_awprot;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0]  s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [19:0] s_axil_araddr;
  logic [2:0]  s_axil_arprot;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;

  logic         m_axi_awvalid;
  logic [3:0]   m_axi_awid;
  logic [63:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic         m_axi_awlock;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic [3:0]   m_axi_awqos;
  logic         m_axi_wvalid;
  logic [127:0] m_axi_wdata;
  logic [15:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bready;

  hl_tdc #(
    .CHANNELS(CHANNELS),
    .HAS_HST (0)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .tap_data      (tap_data),
    .cal_select    (cal_select),
    .irq           (irq),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (1'b1),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awlock  (m_axi_awlock),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awqos   (m_axi_awqos),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (1'b1),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (1'b0),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (4'h0),
    .m_axi_bresp   (2'b00)
  );

  hl_axil_host u_host (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp)
  );

  // Addresses in the histogram register and bin ranges
  logic [19:0] histogram_addresses [8] = '{20'h02000, 20'h02010, 20'h02404, 20'h02800, 20'h02900, 20'h02FFC,
                                          20'h40000, 20'h7FFFC};

  initial begin
    int          seed;
    logic [31:0] data;
    logic [31:0] expected;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (8) @(negedge clk);
    rst_n = 1;
    repeat (4) @(negedge clk);

    // BUILD_ID: magic, version, channels, no histogram unit, wander unit present
    expected = {8'h48, 8'h01, 5'(CHANNELS), 1'b0, 1'b1, 9'h0};
    u_host.read(`HL_REG_BUILD_ID, data);
    $display("tb_hl_tdc_no_hst: BUILD_ID 0x%08h", data);
    if ((data & 32'hFFFF_FE00) !== expected) begin
      errors++;
      $error("BUILD_ID 0x%08h, expected 0x%08h in bits 31:9", data, expected);
    end

    // Every histogram address answers SLVERR and a write there changes nothing
    foreach (histogram_addresses[index]) begin
      u_host.read(histogram_addresses[index], data, `HL_RESP_SLVERR);
      u_host.write(histogram_addresses[index], 32'hFFFF_FFFF, `HL_RESP_SLVERR);
      u_host.read(histogram_addresses[index], data, `HL_RESP_SLVERR);
    end
    for (int step = 0; step < 40; step++) begin
      logic [19:0] address;
      address = ($urandom % 2) ? 20'h02000 + 20'($urandom % 'h1000) : 20'h40000 + 20'($urandom % 'h40000);
      u_host.read({address[19:2], 2'b00}, data, `HL_RESP_SLVERR);
    end

    // The neighbouring units still answer
    u_host.write(`HL_REG_MSR_BASE + 20'h04, 32'h3);
    u_host.read(`HL_REG_MSR_BASE + 20'h04, data);
    if (data !== 32'h3) begin
      errors++;
      $error("CTX_MODE of context 0 reads 0x%08h after a write of 3", data);
    end
    u_host.read(`HL_REG_WND_BASE + 20'h10, data);
    u_host.write(`HL_REG_SCRATCH, 32'h1234_5678);
    u_host.read(`HL_REG_SCRATCH, data);
    if (data !== 32'h1234_5678) begin
      errors++;
      $error("SCRATCH reads 0x%08h", data);
    end

    errors += u_host.errors;
    if (errors == 0) $display("PASS tb_hl_tdc_no_hst: %0d histogram accesses answered SLVERR", 3 * 8 + 40);
    else $fatal(1, "FAIL tb_hl_tdc_no_hst: %0d errors", errors);
    $finish;
  end

endmodule
