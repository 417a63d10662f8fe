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

  localparam int LIMIT = `HL_UNIT_ANSWER_LIMIT;

  logic outstanding_reg;
  int   waited_reg;
  logic ended_reg;

  // Follow the one outstanding request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
      waited_reg <= 0;
      ended_reg <= 1'b0;
    end else begin
      ended_reg <= |snapshot_event;
      if (unit_request) begin
        outstanding_reg <= 1'b1;
        waited_reg <= 0;
      end else if (unit_done) begin
        outstanding_reg <= 1'b0;
      end else if (outstanding_reg && !reset_busy) begin
        waited_reg <= waited_reg + 1;
      end
    end
  end

  a_request_alone: assert property (@(posedge clk) disable iff (!rst_n)
    unit_request |-> !outstanding_reg || unit_done)
  else $error("hl_msr: request while another is outstanding");

  a_done_answers: assert property (@(posedge clk) disable iff (!rst_n)
    unit_done |-> outstanding_reg)
  else $error("hl_msr: done without a request");

  a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    unit_done |=> !unit_done)
  else $error("hl_msr: done held for two clocks");

  a_error_with_done: assert property (@(posedge clk) disable iff (!rst_n)
    unit_error |-> unit_done)
  else $error("hl_msr: error without done");

  a_answer_limit: assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_reg |-> waited_reg < LIMIT)
  else $error("hl_msr: request not answered within %0d clocks", LIMIT);

  a_reset_busy_rises: assert property (@(posedge clk) disable iff (!rst_n)
    soft_reset |=> reset_busy)
  else $error("hl_msr: reset_busy not raised after the soft reset");

  // Each clock with a context's run end gives one clock of the cause
  a_irq_follows_end: assert property (@(posedge clk) disable iff (!rst_n)
    irq_event == ended_reg)
  else $error("hl_msr: interrupt cause without a run end, or a run end without it");

  // Nothing answers during the soft reset
  a_quiet_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
    reset_busy && $past(reset_busy) |-> !unit_done)
  else $error("hl_msr: answer during the soft reset");

endmodule
