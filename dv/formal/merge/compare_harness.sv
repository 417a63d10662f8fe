// Merge node compare proof harness

`include "hl_defs.vh"

module compare_harness (
    input logic                         clk,
    input logic                         rst_n,
    input logic [`HL_TIME_WIDTH-1:0]    a_time,
    input logic [`HL_SOURCE_WIDTH-1:0]  a_source,
    input logic [`HL_TIME_WIDTH-1:0]    b_time,
    input logic [`HL_SOURCE_WIDTH-1:0]  b_source
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;

  logic                      a_ready;
  logic                      b_ready;
  logic                      m_valid;
  logic [`HL_MREC_WIDTH-1:0] m_record;
  logic [`HL_SOURCE_WIDTH-1:0] m_source;
  logic [TIME_WIDTH-1:0]     m_time;
  logic [TIME_WIDTH-1:0]     difference;
  logic                      a_before;
  logic                      b_before;

  hl_mrg_node u_node (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .s_a_valid (1'b1),
      .s_a_ready (a_ready),
      .s_a_record('0),
      .s_a_source(a_source),
      .s_a_time  (a_time),
      .s_b_valid (1'b1),
      .s_b_ready (b_ready),
      .s_b_record('0),
      .s_b_source(b_source),
      .s_b_time  (b_time),
      .m_valid   (m_valid),
      .m_ready   (1'b1),
      .m_record  (m_record),
      .m_source  (m_source),
      .m_time    (m_time)
  );

  // Order of the specification: time first, modulo 2^58, then source
  assign difference = a_time - b_time;
  assign a_before = difference[TIME_WIDTH-1] || (a_time == b_time && a_source < b_source);
  assign b_before = (!difference[TIME_WIDTH-1] && difference != '0) || (a_time == b_time && b_source < a_source);

  // Both compares of the node follow it for every pair of keys of two sources
  // less than 2^57 LSB apart
  always_comb begin
    if (a_source != b_source && difference != (TIME_WIDTH'(1) << (TIME_WIDTH - 1))) begin
      assert (u_node.a_first == a_before);
      assert (u_node.b_ahead == b_before);
    end
  end

endmodule
