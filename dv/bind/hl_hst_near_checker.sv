// Histogram pairing buffer age checker

module hl_hst_near_checker #(
  parameter int CHANNELS = 16,
  parameter int TIME_WIDTH = 58,
  parameter int NEAR_WIDTH = 24
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           flush,
  input logic [TIME_WIDTH-1:0]          horizon,
  input logic                           start_push,
  input logic                           start_drop,
  input logic                           start_pop,
  input logic                           start_head_valid,
  input logic [TIME_WIDTH-1:0]          start_time,
  input logic [TIME_WIDTH-1:0]          start_head_time,
  input logic [CHANNELS-1:0]            stop_push,
  input logic [CHANNELS-1:0]            stop_drop,
  input logic [CHANNELS-1:0]            stop_pop,
  input logic [CHANNELS-1:0]            stop_empty,
  input logic [CHANNELS*TIME_WIDTH-1:0] event_time,
  input logic [CHANNELS*TIME_WIDTH-1:0] stop_head_time
);

  // The buffered compares use the low NEAR_WIDTH bits, so two buffered times or a
  // time and the horizon are ordered exactly while each lies within a quarter of
  // that span of the horizon
  localparam logic [TIME_WIDTH-1:0] NEAR_LIMIT = TIME_WIDTH'(1) << (NEAR_WIDTH - 2);

  typedef logic [TIME_WIDTH-1:0] time_t;

  time_t start_entries [$];
  time_t stop_entries  [CHANNELS][$];
  logic  start_far;
  logic  stop_far;
  logic  start_head_wrong;
  logic  stop_head_wrong;
  time_t farthest;
  time_t farthest_seen = '0;

  function automatic time_t distance(time_t value, time_t reference);
    time_t difference;
    difference = value - reference;
    return difference[TIME_WIDTH-1] ? -difference : difference;
  endfunction

  // Follow every buffer with its own copy of the times it holds
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      start_entries.delete();
      for (int channel = 0; channel < CHANNELS; channel++) stop_entries[channel].delete();
    end else begin
      if (start_pop && start_entries.size() > 0) void'(start_entries.pop_front());
      if (start_push && !start_drop) start_entries.push_back(start_time);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (stop_pop[channel] && stop_entries[channel].size() > 0) void'(stop_entries[channel].pop_front());
        if (stop_push[channel] && !stop_drop[channel]) begin
          stop_entries[channel].push_back(event_time[channel*TIME_WIDTH+:TIME_WIDTH]);
        end
      end
    end
  end

  // Measure every buffered time against the horizon
  always_comb begin
    start_far = 1'b0;
    stop_far = 1'b0;
    farthest = '0;
    start_head_wrong = start_head_valid != (start_entries.size() > 0) ||
        (start_head_valid && start_entries[0] != start_head_time);
    stop_head_wrong = 1'b0;
    foreach (start_entries[index]) begin
      if (distance(start_entries[index], horizon) >= NEAR_LIMIT) start_far = 1'b1;
      if (distance(start_entries[index], horizon) > farthest) farthest = distance(start_entries[index], horizon);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (stop_empty[channel] != (stop_entries[channel].size() == 0)) stop_head_wrong = 1'b1;
      if (!stop_empty[channel] && stop_entries[channel].size() > 0 &&
          stop_entries[channel][0] != stop_head_time[channel*TIME_WIDTH+:TIME_WIDTH]) begin
        stop_head_wrong = 1'b1;
      end
      for (int index = 0; index < stop_entries[channel].size(); index++) begin
        if (distance(stop_entries[channel][index], horizon) >= NEAR_LIMIT) stop_far = 1'b1;
        if (distance(stop_entries[channel][index], horizon) > farthest) begin
          farthest = distance(stop_entries[channel][index], horizon);
        end
      end
    end
  end

  // Report the widest distance of the run
  always_ff @(posedge clk) begin
    if (rst_n && !flush && farthest > farthest_seen) farthest_seen <= farthest;
  end

  final begin
    if (farthest_seen != '0) begin
      $display("hl_hst_near: %m: buffered times lay up to %0d LSB (%0d clocks) from the horizon, the bound is %0d",
               farthest_seen, farthest_seen >> 12, NEAR_LIMIT);
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n || flush);

  a_start_follows: assert property (!start_head_wrong)
    else $error("hl_hst_near: start buffer head differs from its copy");

  a_stop_follows: assert property (!stop_head_wrong)
    else $error("hl_hst_near: stop buffer head differs from its copy");

  // Every buffered time stays near the horizon, so its low-bit compares are exact
  a_start_near: assert property (!start_far)
    else $error("hl_hst_near: start buffered %0d LSB from the horizon %0h", farthest, horizon);

  a_stop_near: assert property (!stop_far)
    else $error("hl_hst_near: stop buffered %0d LSB from the horizon %0h", farthest, horizon);

endmodule
