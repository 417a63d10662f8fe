// Histogram and coincidence unit checker

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_checker #(
  parameter int CHANNELS = 16,
  parameter int HST_BANKS = 4,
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
  input logic [`HL_TIME_WIDTH-1:0]           bus_horizon,
  input logic [HST_BANKS-1:0]                bank_running,
  input logic [HST_BANKS-1:0]                bank_busy,
  input logic [HST_BANKS-1:0]                bank_clearing,
  input logic [HST_BANKS-1:0]                bank_clear,
  input logic [HST_BANKS*`HL_HB_COUNTERS*`HL_HST_COUNTER_WIDTH-1:0] bank_counters,
  input logic                                coinc_running,
  input logic                                coinc_busy,
  input logic                                coinc_clear,
  input logic [`HL_HST_COUNTERS*`HL_HST_COUNTER_WIDTH-1:0] coinc_counts,
  input logic [`HL_HST_COUNTER_WIDTH-1:0]    coinc_lost
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int SETTLE = `HL_BUS_SETTLE;

  // Register port and soft reset
  hl_unit_port_checker #(
    .UNIT("hl_hst")
  ) u_port (
    .clk         (clk),
    .rst_n       (rst_n),
    .unit_request(unit_request),
    .unit_done   (unit_done),
    .unit_error  (unit_error),
    .soft_reset  (soft_reset),
    .reset_busy  (reset_busy)
  );

  // Count the clocks of each soft reset
  int reset_clocks_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset) begin
      reset_clocks_reg <= 0;
    end else if (reset_busy) begin
      reset_clocks_reg <= reset_clocks_reg + 1;
    end
  end

  // The soft reset takes BINS / 2 clocks
  a_reset_length: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(reset_busy) |-> reset_clocks_reg == BINS / 2)
  else $error("hl_hst: reset_busy held %0d clocks, expected %0d", reset_clocks_reg, BINS / 2);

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
      // Forget each lane's last time at the soft reset that follows a counter load
      lane_seen_reg <= (soft_reset && jumped_reg) ? '0 : lane_seen_reg | bus_valid;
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

  // An idle bank or coincidence set has nothing left to count, so its
  // counters hold until the next clear
  localparam int BANK_COUNTER_BITS = `HL_HB_COUNTERS * `HL_HST_COUNTER_WIDTH;

  for (genvar bank = 0; bank < HST_BANKS; bank++) begin : g_bank
    a_idle_bank_settled: assert property (@(posedge clk) disable iff (!rst_n)
      !bank_running[bank] && !bank_busy[bank] && !bank_clearing[bank] && !bank_clear[bank] && !soft_reset |=>
        $stable(bank_counters[bank*BANK_COUNTER_BITS+:BANK_COUNTER_BITS]))
    else $error("hl_hst: bank %0d counted while idle", bank);
  end

  // The counts take the registered data reset, so after a one-clock rst_n
  // they clear one clock late, which is no count
  a_idle_coinc_settled: assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !coinc_running && !coinc_busy && !coinc_clear && !soft_reset |=>
      $stable(coinc_counts) && $stable(coinc_lost))
  else $error("hl_hst: coincidence counters counted while idle");

endmodule
