// Measurement unit checker

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr_checker (
  input logic clk,
  input logic rst_n,
  input logic unit_request,
  input logic unit_done,
  input logic unit_error,
  input logic soft_reset,
  input logic reset_busy,
  input logic irq_event,
  input logic [`HL_MSR_CONTEXTS-1:0] snapshot_event
);

  // Register port and soft reset
  hl_unit_port_checker #(
    .UNIT("hl_msr")
  ) u_port (
    .clk         (clk),
    .rst_n       (rst_n),
    .unit_request(unit_request),
    .unit_done   (unit_done),
    .unit_error  (unit_error),
    .soft_reset  (soft_reset),
    .reset_busy  (reset_busy)
  );

  // Follow the run ends
  logic ended_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_reg <= 1'b0;
    end else begin
      ended_reg <= |snapshot_event;
    end
  end

  // Each clock with a context's run end gives one clock of the cause
  a_irq_follows_end: assert property (@(posedge clk) disable iff (!rst_n)
    irq_event == ended_reg)
  else $error("hl_msr: interrupt cause without a run end, or a run end without it");

endmodule
