// Stream writer cover points

`include "hl_defs.vh"

module hl_dma_cover #(
  parameter int OUTSTANDING_WIDTH = 5
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [OUTSTANDING_WIDTH-1:0]   outstanding,
  input logic                           in_valid,
  input logic                           in_ready,
  input logic                           m_axi_wvalid,
  input logic                           m_axi_wready,
  input logic [`HL_AXI_STRB_WIDTH-1:0]  m_axi_wstrb,
  input logic                           soft_reset,
  input logic                           outstanding_none,
  input logic                           error_event,
  input logic                           threshold_event,
  input logic                           timer_event
);

  localparam int HELD_CLOCKS = 10000;

  int unsigned held;
  int unsigned hits[7];

  // Count the clocks that the writer refuses records in a row
  always @(posedge clk) begin
    if (!rst_n || !(in_valid && !in_ready)) held <= 0;
    else if (held < HELD_CLOCKS) held <= held + 1;
  end

  cover_all_bursts: cover property (@(posedge clk) disable iff (!rst_n) outstanding == `HL_MAX_BURSTS) hits[0]++;
  cover_held_then_released: cover property (@(posedge clk) disable iff (!rst_n)
                                            held >= HELD_CLOCKS && in_valid && in_ready) hits[1]++;
  cover_half_beat: cover property (@(posedge clk) disable iff (!rst_n)
                                   m_axi_wvalid && m_axi_wready && m_axi_wstrb != '1) hits[2]++;
  cover_reset_outstanding: cover property (@(posedge clk) disable iff (!rst_n) soft_reset && !outstanding_none) hits[3]++;
  cover_error_stop: cover property (@(posedge clk) disable iff (!rst_n) error_event) hits[4]++;
  cover_threshold_interrupt: cover property (@(posedge clk) disable iff (!rst_n) threshold_event) hits[5]++;
  cover_timer_interrupt: cover property (@(posedge clk) disable iff (!rst_n) timer_event) hits[6]++;

  final begin
    hl_cover_pkg::record("dma-sixteen-bursts", hits[0]);
    hl_cover_pkg::record("dma-held-full-10000", hits[1]);
    hl_cover_pkg::record("dma-half-beat", hits[2]);
    hl_cover_pkg::record("dma-reset-outstanding", hits[3]);
    hl_cover_pkg::record("dma-error-stop", hits[4]);
    hl_cover_pkg::record("dma-threshold-interrupt", hits[5]);
    hl_cover_pkg::record("dma-timer-interrupt", hits[6]);
  end

endmodule

bind hl_dma hl_dma_cover #(
  .OUTSTANDING_WIDTH(OUTSTANDING_WIDTH)
) u_hl_dma_cover (
  .clk             (clk),
  .rst_n           (rst_n),
  .outstanding     (outstanding),
  .in_valid        (in_valid),
  .in_ready        (in_ready),
  .m_axi_wvalid    (m_axi_wvalid),
  .m_axi_wready    (m_axi_wready),
  .m_axi_wstrb     (m_axi_wstrb),
  .soft_reset      (soft_reset),
  .outstanding_none(outstanding_none),
  .error_event     (error_event),
  .threshold_event (threshold_event),
  .timer_event     (timer_event)
);
