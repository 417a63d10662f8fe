// Register cover points

`include "hl_defs.vh"

module hl_reg_cover (
  input logic       clk,
  input logic       rst_n,
  input logic       s_axil_bvalid,
  input logic [1:0] s_axil_bresp,
  input logic       s_axil_rvalid,
  input logic [1:0] s_axil_rresp,
  input logic       apply_token
);

  localparam logic [1:0] SLVERR = 2'b10;

  int unsigned hits[3];

  cover_write_error: cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bresp == SLVERR) hits[0]++;
  cover_read_error: cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && s_axil_rresp == SLVERR) hits[1]++;
  cover_apply: cover property (@(posedge clk) disable iff (!rst_n) apply_token) hits[2]++;

  final begin
    hl_cover_pkg::record("reg-write-slverr", hits[0]);
    hl_cover_pkg::record("reg-read-slverr", hits[1]);
    hl_cover_pkg::record("reg-apply", hits[2]);
  end

endmodule

bind hl_reg hl_reg_cover u_hl_reg_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bresp (s_axil_bresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rresp (s_axil_rresp),
  .apply_token  (apply_token)
);
