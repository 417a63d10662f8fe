// Analysis lane checker

`include "hl_defs.vh"

module hl_lane_checker #(
  parameter int CHANNELS = 16
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  flush,
  input logic [CHANNELS-1:0]                   lane_valid,
  input logic [CHANNELS-1:0]                   lane_falling,
  input logic [CHANNELS*`HL_TIME_WIDTH-1:0]    lane_time,
  input logic [CHANNELS*`HL_OFFSET_WIDTH-1:0]  active_offset,
  input logic [`HL_TIME_WIDTH-1:0]             wm_base,
  input logic [CHANNELS-1:0]                   bus_valid,
  input logic [CHANNELS-1:0]                   bus_falling,
  input logic [CHANNELS*`HL_TIME_WIDTH-1:0]    bus_time,
  input logic [`HL_TIME_WIDTH-1:0]             bus_horizon
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam int SETTLE = `HL_BUS_SETTLE;
  localparam int LATENCY = 4;
  localparam int DEPTH = 32;
  localparam logic [TIME_WIDTH-1:0] PERIOD = TIME_WIDTH'(`HL_PERIOD_LSB);

  // A counter load moves the watermark base. Events written before it can
  // still wait in the lanes for up to 15 + LATENCY clocks, so the horizon
  // rules rest for this long after every jump.
  localparam int JUMP_QUIET = 32;

  function automatic logic earlier(input logic [TIME_WIDTH-1:0] a, input logic [TIME_WIDTH-1:0] b);
    logic [TIME_WIDTH-1:0] difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  function automatic int delay_of(input logic [OFFSET_WIDTH-1:0] offset);
    return int'({!offset[OFFSET_WIDTH-1], offset[OFFSET_WIDTH-2:OFFSET_WIDTH-4]});
  endfunction

  logic [TIME_WIDTH-1:0] wm_base_reg;
  logic                  wm_base_seen;
  int                    since_jump;
  int                    cycle;

  // Expected events per lane, each with the clock it is due
  logic [TIME_WIDTH:0]   expected_entry [CHANNELS][DEPTH];
  int                    expected_due   [CHANNELS][DEPTH];
  int                    head           [CHANNELS];
  int                    level          [CHANNELS];

  logic [CHANNELS-1:0]   unexpected;
  logic [CHANNELS-1:0]   mismatch;
  logic [CHANNELS-1:0]   early;
  logic [CHANNELS-1:0]   overdue;
  logic [CHANNELS-1:0]   overflow;

  // Watch the watermark base for loads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wm_base_seen <= 1'b0;
      since_jump <= 0;
      cycle <= 0;
    end else begin
      wm_base_seen <= 1'b1;
      wm_base_reg <= wm_base;
      cycle <= cycle + 1;
      if (wm_base_seen && wm_base != wm_base_reg + PERIOD) begin
        since_jump <= 0;
      end else if (since_jump < 1000) begin
        since_jump <= since_jump + 1;
      end
    end
  end

  // Compare each bus event with the head of its lane
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [TIME_WIDTH:0] head_entry;
      int                  head_due;
      head_entry = expected_entry[channel][head[channel]];
      head_due = expected_due[channel][head[channel]];
      unexpected[channel] = bus_valid[channel] && level[channel] == 0;
      mismatch[channel] = bus_valid[channel] && level[channel] != 0 &&
                          head_entry != {bus_falling[channel], bus_time[channel*TIME_WIDTH+:TIME_WIDTH]};
      early[channel] = bus_valid[channel] && level[channel] != 0 && head_due != cycle;
      overdue[channel] = !bus_valid[channel] && level[channel] != 0 && head_due <= cycle;
      overflow[channel] = lane_valid[channel] && level[channel] == DEPTH;
    end
  end

  // Push lane events and pop bus events. A flush drops everything inside,
  // but an event already on the bus in the flush clock is delivered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        head[channel] <= 0;
        level[channel] <= 0;
      end
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic pop;
        logic push;
        int   tail;
        pop = bus_valid[channel] && level[channel] != 0;
        push = lane_valid[channel] && !flush && level[channel] < DEPTH;
        tail = (head[channel] + level[channel]) % DEPTH;
        if (flush) begin
          head[channel] <= 0;
          level[channel] <= 0;
        end else begin
          head[channel] <= pop ? (head[channel] + 1) % DEPTH : head[channel];
          level[channel] <= level[channel] + (push ? 1 : 0) - (pop ? 1 : 0);
        end
        if (push) begin
          expected_entry[channel][tail] <= {lane_falling[channel], lane_time[channel*TIME_WIDTH+:TIME_WIDTH]};
          expected_due[channel][tail] <= cycle + LATENCY +
                                         delay_of(active_offset[channel*OFFSET_WIDTH+:OFFSET_WIDTH]);
        end
      end
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Delivery: once, in lane order, after exactly the lane's delay
  a_unexpected: assert property (unexpected == '0)
    else $error("hl_lane_checker: bus event with nothing in its lane (%b)", $sampled(unexpected));

  a_order: assert property (mismatch == '0)
    else $error("hl_lane_checker: bus event differs from the next event of its lane (%b)", $sampled(mismatch));

  a_delay: assert property (early == '0)
    else $error("hl_lane_checker: bus event not delivered after its lane delay (%b)", $sampled(early));

  a_lost: assert property (overdue == '0)
    else $error("hl_lane_checker: lane event not delivered when due (%b)", $sampled(overdue));

  a_depth: assert property (overflow == '0)
    else $error("hl_lane_checker: more lane events in flight than the checker holds (%b)", $sampled(overflow));

  // The horizon follows the watermark base by one clock
  a_horizon_base: assert property (##1 bus_horizon == {$past(wm_base[TIME_WIDTH-1:`HL_FRAC_WIDTH]),
                                                       `HL_FRAC_WIDTH'(1)})
    else $error("hl_lane_checker: horizon is not the watermark base of the clock before");

  // First guarantee: no event arrives before the horizon of the clock before
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    a_after_horizon: assert property (
      since_jump >= JUMP_QUIET && bus_valid[channel] |->
        !earlier(bus_time[channel*TIME_WIDTH+:TIME_WIDTH], $past(bus_horizon)))
      else $error("hl_lane_checker: channel %0d event at %h before the horizon %h of the clock before",
                  channel, $sampled(bus_time[channel*TIME_WIDTH+:TIME_WIDTH]), $past(bus_horizon));

    // Second guarantee: every event is before the horizon HL_BUS_SETTLE clocks on
    a_settled: assert property (
      since_jump >= JUMP_QUIET + SETTLE && $past(bus_valid[channel], SETTLE) |->
        earlier($past(bus_time[channel*TIME_WIDTH+:TIME_WIDTH], SETTLE), bus_horizon))
      else $error("hl_lane_checker: channel %0d event at %h not before the horizon %h settle clocks on",
                  channel, $past(bus_time[channel*TIME_WIDTH+:TIME_WIDTH], SETTLE), $sampled(bus_horizon));
  end

endmodule

bind hl_lane hl_lane_checker #(
  .CHANNELS(CHANNELS)
) u_hl_lane_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .flush        (flush),
  .lane_valid   (lane_valid),
  .lane_falling (lane_falling),
  .lane_time    (lane_time),
  .active_offset(active_offset),
  .wm_base      (wm_base),
  .bus_valid    (bus_valid),
  .bus_falling  (bus_falling),
  .bus_time     (bus_time),
  .bus_horizon  (bus_horizon)
);
