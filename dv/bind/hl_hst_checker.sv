// Histogram and coincidence unit checker

`include "hl_defs.vh"

module hl_hst_checker #(
  parameter int CHANNELS = 16,
  parameter int BINS = 16384
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic                                unit_request,
  input logic                                unit_done,
  input logic                                unit_error,
  input logic                                soft_reset,
  input logic                                reset_busy,
  input logic [CHANNELS-1:0]                 bus_valid,
  input logic [CHANNELS*`HL_TIME_WIDTH-1:0]  bus_time,
  input logic [`HL_TIME_WIDTH-1:0]           bus_horizon
);

  localparam int LIMIT = `HL_UNIT_ANSWER_LIMIT;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int SETTLE = `HL_BUS_SETTLE;

  logic outstanding_reg;
  int   waited_reg;
  int   reset_clocks_reg;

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

  // Count the clocks of each soft reset
  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      reset_clocks_reg <= 0;
    end else if (reset_busy) begin
      reset_clocks_reg <= reset_clocks_reg + 1;
    end
  end

  // Register port
  a_request_alone: assert property (@(posedge clk) disable iff (!rst_n)
    unit_request |-> !outstanding_reg || unit_done)
  else $error("hl_hst: request while another is outstanding");

  a_done_answers: assert property (@(posedge clk) disable iff (!rst_n)
    unit_done |-> outstanding_reg)
  else $error("hl_hst: done without a request");

  a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    unit_done |=> !unit_done)
  else $error("hl_hst: done held for two clocks");

  a_error_with_done: assert property (@(posedge clk) disable iff (!rst_n)
    unit_error |-> unit_done)
  else $error("hl_hst: error without done");

  a_answer_limit: assert property (@(posedge clk) disable iff (!rst_n)
    outstanding_reg |-> waited_reg < LIMIT)
  else $error("hl_hst: request not answered within %0d clocks", LIMIT);

  // Soft reset: raised at once, held for BINS / 2 clocks, and no answer meanwhile
  a_reset_busy_rises: assert property (@(posedge clk) disable iff (!rst_n)
    soft_reset |=> reset_busy)
  else $error("hl_hst: reset_busy not raised after the soft reset");

  a_reset_length: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(reset_busy) |-> reset_clocks_reg == BINS / 2)
  else $error("hl_hst: reset_busy held %0d clocks, expected %0d", reset_clocks_reg, BINS / 2);

  a_quiet_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
    reset_busy && $past(reset_busy) |-> !unit_done)
  else $error("hl_hst: answer during the soft reset");

  // The bus properties the unit relies on: each lane in time order, every
  // event at or after the horizon of the clock before, and before the horizon
  // HL_BUS_SETTLE clocks on. A counter load moves the horizon and voids them
  // until the next analysis soft reset.
  logic [TIME_WIDTH-1:0] horizon_last_reg;
  logic                  horizon_seen_reg;
  logic                  jumped_reg;
  logic [CHANNELS-1:0]   lane_seen_reg;
  logic [TIME_WIDTH-1:0] lane_last_reg [CHANNELS];
  logic [CHANNELS-1:0]   delayed_valid_reg [SETTLE];
  logic [TIME_WIDTH-1:0] delayed_time_reg [SETTLE][CHANNELS];
  logic [CHANNELS-1:0]   lane_order;
  logic [CHANNELS-1:0]   lane_after_horizon;
  logic [CHANNELS-1:0]   lane_settled;

  function automatic logic earlier(input logic [TIME_WIDTH-1:0] a, input logic [TIME_WIDTH-1:0] b);
    logic [TIME_WIDTH-1:0] difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      jumped_reg <= 1'b0;
    end else if (horizon_seen_reg && bus_horizon != horizon_last_reg + TIME_WIDTH'(`HL_PERIOD_LSB)) begin
      jumped_reg <= 1'b1;
    end
    if (!rst_n) begin
      horizon_seen_reg <= 1'b0;
      lane_seen_reg <= '0;
      for (int stage = 0; stage < SETTLE; stage++) delayed_valid_reg[stage] <= '0;
    end else begin
      horizon_seen_reg <= 1'b1;
      horizon_last_reg <= bus_horizon;
      lane_seen_reg <= lane_seen_reg | bus_valid;
      for (int lane = 0; lane < CHANNELS; lane++) begin
        if (bus_valid[lane]) lane_last_reg[lane] <= bus_time[lane*TIME_WIDTH+:TIME_WIDTH];
      end
      delayed_valid_reg[0] <= bus_valid;
      for (int lane = 0; lane < CHANNELS; lane++) begin
        delayed_time_reg[0][lane] <= bus_time[lane*TIME_WIDTH+:TIME_WIDTH];
      end
      for (int stage = 1; stage < SETTLE; stage++) begin
        delayed_valid_reg[stage] <= delayed_valid_reg[stage-1];
        delayed_time_reg[stage] <= delayed_time_reg[stage-1];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < CHANNELS; lane++) begin
      lane_order[lane] = !bus_valid[lane] || !lane_seen_reg[lane] ||
                         !earlier(bus_time[lane*TIME_WIDTH+:TIME_WIDTH], lane_last_reg[lane]);
      lane_after_horizon[lane] = !bus_valid[lane] || !horizon_seen_reg ||
                                 !earlier(bus_time[lane*TIME_WIDTH+:TIME_WIDTH], horizon_last_reg);
      lane_settled[lane] = !delayed_valid_reg[SETTLE-1][lane] ||
                           earlier(delayed_time_reg[SETTLE-1][lane], bus_horizon);
    end
  end

  a_lane_order: assert property (@(posedge clk) disable iff (!rst_n || soft_reset || jumped_reg)
    &lane_order)
  else $error("hl_hst: a lane's time went back, lanes %b", ~lane_order);

  a_after_horizon: assert property (@(posedge clk) disable iff (!rst_n || soft_reset || jumped_reg)
    &lane_after_horizon)
  else $error("hl_hst: an event before the horizon of the clock before, lanes %b", ~lane_after_horizon);

  a_settled_in_time: assert property (@(posedge clk) disable iff (!rst_n || soft_reset || jumped_reg)
    &lane_settled)
  else $error("hl_hst: an event not passed by the horizon %0d clocks later, lanes %b", SETTLE, ~lane_settled);

endmodule
