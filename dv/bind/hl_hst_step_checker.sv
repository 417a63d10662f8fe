// Coincidence step checker

module hl_hst_step_checker #(
  parameter int CHANNELS = 16,
  parameter int NEAR_WIDTH = 24
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [CHANNELS-1:0]            chosen,
  input logic [CHANNELS-1:0]            head_valid,
  input logic [CHANNELS*NEAR_WIDTH-1:0] head_time,
  input logic [57:0]                    horizon
);

  logic [CHANNELS-1:0] settled;

  always_comb begin
    for (int lane = 0; lane < CHANNELS; lane++) begin
      logic [NEAR_WIDTH-1:0] from_horizon;
      from_horizon = head_time[lane*NEAR_WIDTH+:NEAR_WIDTH] - horizon[NEAR_WIDTH-1:0];
      settled[lane] = from_horizon[NEAR_WIDTH-1];
    end
  end

  a_chosen_settled: assert property (@(posedge clk) disable iff (!rst_n)
    (chosen & ~(head_valid & settled)) == '0)
  else $error("hl_hst_step: step takes an event the horizon has not passed");

  // The earliest settled head always goes, so a step never stalls
  a_step_progress: assert property (@(posedge clk) disable iff (!rst_n)
    (head_valid & settled) != '0 |-> chosen != '0)
  else $error("hl_hst_step: settled events but an empty step");

endmodule
