// Merge cover points

`include "hl_defs.vh"

module hl_mrg_cover (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      s_a_valid,
  input logic [`HL_TIME_WIDTH-1:0] s_a_time,
  input logic                      s_b_valid,
  input logic [`HL_TIME_WIDTH-1:0] s_b_time,
  input logic                      m_valid,
  input logic                      m_ready
);

  int unsigned hits[2];

  cover_tie: cover property (@(posedge clk) disable iff (!rst_n) s_a_valid && s_b_valid && s_a_time == s_b_time) hits[0]++;
  cover_held: cover property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready) hits[1]++;

  final begin
    hl_cover_pkg::record("mrg-tie", hits[0]);
    hl_cover_pkg::record("mrg-backpressure", hits[1]);
  end

endmodule

bind hl_mrg_node hl_mrg_cover u_hl_mrg_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .s_a_valid(s_a_valid),
  .s_a_time (s_a_time),
  .s_b_valid(s_b_valid),
  .s_b_time (s_b_time),
  .m_valid  (m_valid),
  .m_ready  (m_ready)
);
