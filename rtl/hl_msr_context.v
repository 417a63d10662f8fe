// Measurement context

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr_context #(
    parameter integer CHANNELS = 16
) (
    input                                     clk,
    input                                     rst_n,
    input  [                   CHANNELS-1:0]  bus_valid,
    input  [                   CHANNELS-1:0]  bus_falling,
    input  [    CHANNELS*`HL_TIME_WIDTH-1:0]  bus_time,
    input  [             `HL_TIME_WIDTH-1:0]  horizon,
    input  [         `HL_MSR_MODE_WIDTH-1:0]  mode,
    input  [       `HL_MSR_SOURCE_WIDTH-1:0]  start_source,
    input  [       `HL_MSR_SOURCE_WIDTH-1:0]  stop_source,
    input  [       `HL_MSR_SOURCE_WIDTH-1:0]  ready_source,
    input  [        `HL_MSR_COUNT_WIDTH-1:0]  limit,
    input  [      `HL_MSR_PERIODS_WIDTH-1:0]  periods,
    input  [       `HL_MSR_WINDOW_WIDTH-1:0]  window_length,
    input  [       `HL_MSR_OFFSET_WIDTH-1:0]  offset,
    input                                     start_command,
    input                                     stop_command,
    input                                     running,
    output [  `HL_MSR_EVENT_COUNT_WIDTH-1:0]  lost_count,
    output [        `HL_MSR_COUNT_WIDTH-1:0]  live_count,
    output [  `HL_MSR_EVENT_COUNT_WIDTH-1:0]  overrange_count,
    output [             `HL_TIME_WIDTH-1:0]  run_start_time,
    output [             `HL_TIME_WIDTH-1:0]  run_end_time,
    output                                    run_end_limit,
    output                                    snapshot,
    output [        `HL_MSR_COUNT_WIDTH-1:0]  acc_count,
    output [          `HL_MSR_SUM_WIDTH-1:0]  acc_sum,
    output [      `HL_MSR_SQUARES_WIDTH-1:0]  acc_squares,
    output [       `HL_MSR_RESULT_WIDTH-1:0]  acc_minimum,
    output [       `HL_MSR_RESULT_WIDTH-1:0]  acc_maximum,
    output                                    idle
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR = `HL_MSR_NEAR_WIDTH;
  localparam integer MODE_WIDTH = `HL_MSR_MODE_WIDTH;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer COUNT_WIDTH = `HL_MSR_COUNT_WIDTH;
  localparam integer PERIODS_WIDTH = `HL_MSR_PERIODS_WIDTH;
  localparam integer WINDOW_WIDTH = `HL_MSR_WINDOW_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_MSR_OFFSET_WIDTH;
  localparam integer FAR_LOG2 = `HL_MSR_FAR_LOG2;
  localparam integer EVENT_COUNT_WIDTH = `HL_MSR_EVENT_COUNT_WIDTH;
  localparam integer READY_WIDTH = 2 * NEAR + 1;
  localparam integer DELAY_WIDTH = `HL_MSR_SNAPSHOT_DELAY_WIDTH;
  localparam [DELAY_WIDTH-1:0] DELAY_START = `HL_MSR_SNAPSHOT_DELAY;
  localparam [DELAY_WIDTH-1:0] DELAY_ONE = 1;
  localparam integer END_SPLIT = NEAR / 2;
  localparam integer LOST_SPLIT = EVENT_COUNT_WIDTH / 2;
  localparam [LOST_SPLIT-1:0] LOST_LOW_ONE = 1;
  localparam [EVENT_COUNT_WIDTH-LOST_SPLIT-1:0] LOST_HIGH_ONE = 1;
  localparam [PERIODS_WIDTH-1:0] PERIODS_ONE = 1;
  localparam [WINDOW_WIDTH-1:0] WINDOW_ONE = 1;
  localparam [COUNT_WIDTH-1:0] LIMIT_MAX = `HL_MSR_LIMIT_MAX;

  reg                      data_rst_n_reg;

  // Run settings, taken at the start command
  reg  [   MODE_WIDTH-1:0] run_mode_reg;
  reg  [CHANNEL_WIDTH-1:0] run_start_channel_reg;
  reg                      run_start_falling_reg;
  reg  [CHANNEL_WIDTH-1:0] run_stop_channel_reg;
  reg                      run_stop_falling_reg;
  reg  [CHANNEL_WIDTH-1:0] run_ready_channel_reg;
  reg                      run_ready_falling_reg;
  reg                      run_ready_both_reg;
  reg                      run_use_start_reg;
  reg                      run_use_stop_reg;
  reg                      run_use_ready_reg;
  reg  [  COUNT_WIDTH-1:0] run_limit_reg;
  reg  [PERIODS_WIDTH-1:0] run_periods_reg;
  reg  [ WINDOW_WIDTH-1:0] run_window_reg;
  reg                      run_window_far_reg;
  reg  [ OFFSET_WIDTH-1:0] run_offset_reg;

  wire                     mode_pulse;
  wire                     uses_stop;
  wire                     uses_ready;
  wire [CHANNEL_WIDTH-1:0] source_start_channel;
  wire [CHANNEL_WIDTH-1:0] source_stop_channel;
  wire [CHANNEL_WIDTH-1:0] source_ready_channel;

  // Role selection
  reg                      start_push_reg;
  reg  [         NEAR-1:0] start_push_time_reg;
  reg                      stop_push_reg;
  reg  [         NEAR-1:0] stop_push_time_reg;
  reg                      ready_push_reg;
  reg  [  READY_WIDTH-1:0] ready_push_data_reg;

  wire [         NEAR-1:0] start_lane_time;
  wire [         NEAR-1:0] stop_lane_time;
  wire [         NEAR-1:0] ready_lane_time;
  wire                     start_lane_event;
  wire                     stop_lane_event;
  wire                     ready_lane_event;
  wire [      END_SPLIT:0] ready_end_low;
  wire [NEAR-END_SPLIT-1:0] ready_end_high_plain;
  wire [NEAR-END_SPLIT-1:0] ready_end_high_carried;
  wire [         NEAR-1:0] ready_end;

  // Role buffers
  wire                     start_full;
  wire                     start_empty;
  wire                     start_head_valid;
  wire [         NEAR-1:0] start_head_time;
  wire                     start_pop;
  wire                     stop_full;
  wire                     stop_empty;
  wire                     stop_head_valid;
  wire [         NEAR-1:0] stop_head_time;
  wire                     stop_pop;
  wire                     ready_full;
  wire                     ready_empty;
  wire                     ready_head_valid;
  wire [  READY_WIDTH-1:0] ready_head_data;
  wire                     ready_pop;
  reg  [EVENT_COUNT_WIDTH-1:0] lost_reg;
  wire                     lost;
  wire                     lost_low_full;
  wire                     lost_full;

  // Ordered events
  wire                     event_valid;
  wire [              2:0] event_source;
  wire [         NEAR-1:0] event_time;
  wire                     event_falling;
  wire                     event_opens;
  wire                     event_host_stop;
  wire [   TIME_WIDTH-1:0] event_host_time;
  wire [   TIME_WIDTH-1:0] event_horizon;

  // Results
  wire                     limit_end;
  wire                     acc_clear;
  wire                     acc_valid;
  wire [`HL_MSR_RESULT_WIDTH-1:0] acc_value;
  wire                     accepting;
  wire                     run_end;
  reg                      snapshot_pending_reg;
  reg  [  DELAY_WIDTH-1:0] snapshot_delay_reg;
  reg                      snapshot_reg;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Decode the roles of the mode
  assign mode_pulse = mode == `HL_MSR_MODE_PULSE_WIDTH;
  assign uses_stop = (mode == `HL_MSR_MODE_INTERVAL) || (mode == `HL_MSR_MODE_ARMED) || mode_pulse;
  assign uses_ready = (mode == `HL_MSR_MODE_ARMED) || (mode == `HL_MSR_MODE_TOTAL_LEVEL) ||
                      (mode == `HL_MSR_MODE_TOTAL_WINDOW);
  assign source_start_channel = start_source[`HL_MSR_SOURCE_CHANNEL_MSB:0];
  assign source_stop_channel = stop_source[`HL_MSR_SOURCE_CHANNEL_MSB:0];
  assign source_ready_channel = ready_source[`HL_MSR_SOURCE_CHANNEL_MSB:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      run_mode_reg <= `HL_MSR_MODE_RESERVED;
      run_start_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      run_start_falling_reg <= 1'b0;
      run_stop_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      run_stop_falling_reg <= 1'b0;
      run_ready_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      run_ready_falling_reg <= 1'b0;
      run_ready_both_reg <= 1'b0;
      run_use_start_reg <= 1'b0;
      run_use_stop_reg <= 1'b0;
      run_use_ready_reg <= 1'b0;
      run_limit_reg <= LIMIT_MAX;
      run_periods_reg <= PERIODS_ONE;
      run_window_reg <= WINDOW_ONE;
      run_window_far_reg <= 1'b0;
      run_offset_reg <= {OFFSET_WIDTH{1'b0}};
    end else if (start_command) begin
      run_mode_reg <= mode;
      run_start_channel_reg <= source_start_channel;
      run_start_falling_reg <= start_source[`HL_MSR_SOURCE_WIDTH-1];
      run_stop_channel_reg <= mode_pulse ? source_start_channel : source_stop_channel;
      run_stop_falling_reg <= mode_pulse ? !start_source[`HL_MSR_SOURCE_WIDTH-1] :
                                           stop_source[`HL_MSR_SOURCE_WIDTH-1];
      run_ready_channel_reg <= source_ready_channel;
      run_ready_falling_reg <= ready_source[`HL_MSR_SOURCE_WIDTH-1];
      run_ready_both_reg <= mode == `HL_MSR_MODE_TOTAL_LEVEL;
      run_use_start_reg <= mode != `HL_MSR_MODE_RESERVED;
      run_use_stop_reg <= uses_stop;
      run_use_ready_reg <= uses_ready;
      if ((limit == {COUNT_WIDTH{1'b0}}) || (limit > LIMIT_MAX)) begin
        run_limit_reg <= LIMIT_MAX;
      end else begin
        run_limit_reg <= limit;
      end
      run_periods_reg <= (periods == {PERIODS_WIDTH{1'b0}}) ? PERIODS_ONE : periods;
      run_window_reg <= (window_length == {WINDOW_WIDTH{1'b0}}) ? WINDOW_ONE : window_length;
      run_window_far_reg <= window_length[WINDOW_WIDTH-1:FAR_LOG2] != {(WINDOW_WIDTH - FAR_LOG2) {1'b0}};
      run_offset_reg <= offset;
    end
  end

  // Select each role's lane and edge
  assign start_lane_time = bus_time[run_start_channel_reg*TIME_WIDTH+:NEAR];
  assign stop_lane_time = bus_time[run_stop_channel_reg*TIME_WIDTH+:NEAR];
  assign ready_lane_time = bus_time[run_ready_channel_reg*TIME_WIDTH+:NEAR];
  assign start_lane_event = run_use_start_reg && bus_valid[run_start_channel_reg] &&
                            (bus_falling[run_start_channel_reg] == run_start_falling_reg);
  assign stop_lane_event = run_use_stop_reg && bus_valid[run_stop_channel_reg] &&
                           (bus_falling[run_stop_channel_reg] == run_stop_falling_reg);
  assign ready_lane_event = run_use_ready_reg && bus_valid[run_ready_channel_reg] &&
                            (run_ready_both_reg || (bus_falling[run_ready_channel_reg] == run_ready_falling_reg));

  // Add the end of a short window in two parts, the upper formed for both
  // carries of the lower, because the lane select takes a third of the clock
  // ahead of the sum. The time minus the complement of the length is their sum
  // plus one.
  assign ready_end_low = {1'b0, ready_lane_time[END_SPLIT-1:0]} + {1'b0, run_window_reg[END_SPLIT-1:0]};
  assign ready_end_high_plain = ready_lane_time[NEAR-1:END_SPLIT] + run_window_reg[NEAR-1:END_SPLIT];
  assign ready_end_high_carried = ready_lane_time[NEAR-1:END_SPLIT] - ~run_window_reg[NEAR-1:END_SPLIT];
  assign ready_end = {ready_end_low[END_SPLIT] ? ready_end_high_carried : ready_end_high_plain,
                      ready_end_low[END_SPLIT-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      start_push_reg <= 1'b0;
      stop_push_reg <= 1'b0;
      ready_push_reg <= 1'b0;
    end else begin
      start_push_reg <= start_lane_event;
      stop_push_reg <= stop_lane_event;
      ready_push_reg <= ready_lane_event;
    end
  end

  // Register the pushed times. A buffer stores a time only with its push, which
  // stays low for two clocks after reset, so the times take the registered reset
  // although they follow the bus.
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      start_push_time_reg <= {NEAR{1'b0}};
      stop_push_time_reg <= {NEAR{1'b0}};
      ready_push_data_reg <= {READY_WIDTH{1'b0}};
    end else begin
      start_push_time_reg <= start_lane_time;
      stop_push_time_reg <= stop_lane_time;
      ready_push_data_reg <= {ready_end, bus_falling[run_ready_channel_reg], ready_lane_time};
    end
  end

  // Buffer each role until the horizon passes
  hl_msr_buffer #(
      .WIDTH(NEAR)
  ) u_start_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (start_push_reg),
      .push_data (start_push_time_reg),
      .full      (start_full),
      .empty     (start_empty),
      .head_valid(start_head_valid),
      .head_data (start_head_time),
      .pop       (start_pop)
  );

  hl_msr_buffer #(
      .WIDTH(NEAR)
  ) u_stop_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (stop_push_reg),
      .push_data (stop_push_time_reg),
      .full      (stop_full),
      .empty     (stop_empty),
      .head_valid(stop_head_valid),
      .head_data (stop_head_time),
      .pop       (stop_pop)
  );

  hl_msr_buffer #(
      .WIDTH(READY_WIDTH)
  ) u_ready_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ready_push_reg),
      .push_data (ready_push_data_reg),
      .full      (ready_full),
      .empty     (ready_empty),
      .head_valid(ready_head_valid),
      .head_data (ready_head_data),
      .pop       (ready_pop)
  );

  // Count events dropped at a full buffer during a run
  assign lost = (start_push_reg && start_full) || (stop_push_reg && stop_full) ||
                (ready_push_reg && ready_full);

  // Step the count in two halves, the upper only where the lower is full
  assign lost_low_full = &lost_reg[LOST_SPLIT-1:0];
  assign lost_full = lost_low_full && (&lost_reg[EVENT_COUNT_WIDTH-1:LOST_SPLIT]);

  always @(posedge clk) begin
    if (!data_rst_n_reg || start_command) begin
      lost_reg <= {EVENT_COUNT_WIDTH{1'b0}};
    end else if (lost && running && !lost_full) begin
      lost_reg[LOST_SPLIT-1:0] <= lost_reg[LOST_SPLIT-1:0] + LOST_LOW_ONE;
      if (lost_low_full) begin
        lost_reg[EVENT_COUNT_WIDTH-1:LOST_SPLIT] <= lost_reg[EVENT_COUNT_WIDTH-1:LOST_SPLIT] + LOST_HIGH_ONE;
      end
    end
  end

  // Order the events
  hl_msr_order u_order (
      .clk            (clk),
      .rst_n          (rst_n),
      .horizon        (horizon),
      .window_mode    (run_mode_reg == `HL_MSR_MODE_TOTAL_WINDOW),
      .window_far     (run_window_far_reg),
      .window_length  (run_window_reg),
      .start_command  (start_command),
      .stop_command   (stop_command),
      .limit_end      (limit_end),
      .stop_valid     (stop_head_valid),
      .stop_time      (stop_head_time),
      .stop_pop       (stop_pop),
      .ready_valid    (ready_head_valid),
      .ready_time     (ready_head_data[NEAR-1:0]),
      .ready_falling  (ready_head_data[NEAR]),
      .ready_end      (ready_head_data[READY_WIDTH-1:NEAR+1]),
      .ready_pop      (ready_pop),
      .start_valid    (start_head_valid),
      .start_time     (start_head_time),
      .start_pop      (start_pop),
      .event_valid    (event_valid),
      .event_source   (event_source),
      .event_time     (event_time),
      .event_falling  (event_falling),
      .event_opens    (event_opens),
      .event_host_stop(event_host_stop),
      .event_host_time(event_host_time),
      .event_horizon  (event_horizon)
  );

  // Apply the mode and admit the results
  hl_msr_mode u_mode (
      .clk            (clk),
      .rst_n          (rst_n),
      .mode           (run_mode_reg),
      .open_falling   (run_ready_falling_reg),
      .periods        (run_periods_reg),
      .offset         (run_offset_reg),
      .limit          (run_limit_reg),
      .start_command  (start_command),
      .event_valid    (event_valid),
      .event_source   (event_source),
      .event_time     (event_time),
      .event_falling  (event_falling),
      .event_opens    (event_opens),
      .event_host_stop(event_host_stop),
      .event_host_time(event_host_time),
      .event_horizon  (event_horizon),
      .limit_end      (limit_end),
      .acc_clear      (acc_clear),
      .acc_valid      (acc_valid),
      .acc_value      (acc_value),
      .accepting      (accepting),
      .live_count     (live_count),
      .overrange_count(overrange_count),
      .run_start_time (run_start_time),
      .run_end_time   (run_end_time),
      .run_end        (run_end),
      .run_end_limit  (run_end_limit)
  );

  hl_msr_acc u_acc (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (acc_clear),
      .valid  (acc_valid),
      .value  (acc_value),
      .count  (acc_count),
      .sum    (acc_sum),
      .squares(acc_squares),
      .minimum(acc_minimum),
      .maximum(acc_maximum)
  );

  // Take the snapshot once the last result has passed the accumulator
  always @(posedge clk) begin
    if (!rst_n) begin
      snapshot_pending_reg <= 1'b0;
      snapshot_delay_reg <= {DELAY_WIDTH{1'b0}};
      snapshot_reg <= 1'b0;
    end else begin
      snapshot_reg <= 1'b0;
      if (run_end) begin
        snapshot_pending_reg <= 1'b1;
        snapshot_delay_reg <= DELAY_START;
      end else if (snapshot_pending_reg) begin
        snapshot_delay_reg <= snapshot_delay_reg - DELAY_ONE;
        if (snapshot_delay_reg == DELAY_ONE) begin
          snapshot_pending_reg <= 1'b0;
          snapshot_reg <= 1'b1;
        end
      end
    end
  end

  // Buffers still fill after a run has ended, until the next start, so an
  // idle context also holds no event
  assign idle = !running && !start_push_reg && !stop_push_reg && !ready_push_reg &&
                start_empty && stop_empty && ready_empty;

  assign lost_count = lost_reg;
  assign snapshot = snapshot_reg;

  wire unused_accepting = accepting;

endmodule
