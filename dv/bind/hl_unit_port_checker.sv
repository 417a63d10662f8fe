// Unit register port checker

`include "hl_defs.vh"

module hl_unit_port_checker #(
  parameter string UNIT = "unit"
) (
  input logic clk,
  input logic rst_n,
  input logic unit_request,
  input logic unit_done,
  input logic unit_error,
  input logic soft_reset,
  input logic reset_busy
);

  localparam int LIMIT = `HL_UNIT_ANSWER_LIMIT;

  logic outstanding_reg;
  int   waited_reg;

  // Follow the one outstanding request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
      waited_reg <= 0;
    end else begin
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
  else $error("%s: request while another is outstanding", UNIT);

  a_done_answers: assert property (@(posedge clk) disable iff (!rst_n)
    unit_done |-> outstanding_reg)
  else $error("%s: done without a request", UNIT);

  // A request in the clock of an answer can be answered in the next clock, so
  // only a done with no request beside it must fall
  a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    unit_done && !unit_request |=> !unit_done)
  else $error("%s: done held for two clocks", UNIT);

  a_error_with_done: assert property (@(posedge clk) disable iff (!rst_n)
    unit_error |-> unit_done)
  else $error("%s: error without done", UNIT);

  a_answer_limit: assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_reg |-> waited_reg < LIMIT)
  else $error("%s: request not answered within %0d clocks", UNIT, LIMIT);

  // Soft reset: raised at once, and no answer while it runs
  a_reset_busy_rises: assert property (@(posedge clk) disable iff (!rst_n)
    soft_reset |=> reset_busy)
  else $error("%s: reset_busy not raised after the soft reset", UNIT);

  a_quiet_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
    reset_busy && $past(reset_busy) |-> !unit_done)
  else $error("%s: answer during the soft reset", UNIT);

endmodule
