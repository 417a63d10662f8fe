// Pairing buffer bound proof harness

module pair_harness #(
    parameter int CHANNELS = 2,
    parameter int STEP = 4096,
    parameter logic [`HL_TIME_WIDTH-1:0] FIRST_HORIZON = '0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                restart,
    input logic [     `HL_CHANNEL_WIDTH-1:0]   start_channel,
    input logic                                start_falling,
    input logic                                stop_rising,
    input logic                                stop_falling,
    input logic [              CHANNELS-1:0]   stop_mask,
    input logic [              CHANNELS-1:0]   take,
    input logic [              CHANNELS-1:0]   event_falling,
    input logic [CHANNELS*`HL_TIME_WIDTH-1:0] event_time
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int NEAR_WIDTH = `HL_HST_NEAR_WIDTH;
  localparam int START_DEPTH = `HL_HST_START_DEPTH;
  localparam int STOP_DEPTH = `HL_HST_STOP_DEPTH;
  localparam logic [TIME_WIDTH-1:0] NEAR_LIMIT = TIME_WIDTH'(1) << (NEAR_WIDTH - 2);

  typedef logic [TIME_WIDTH-1:0] time_t;

  time_t       horizon;
  logic        pair_valid;
  time_t       pair_stop;
  time_t       pair_start;
  logic        pair_no_start;
  logic        pair_tainted;
  logic  [4:0] lost_step;
  logic        empty;

  // Connect every port to the harness signal of the same name
  hl_hst_pair #(
      .CHANNELS(CHANNELS)
  ) u_pair (.*);

  // Reset in the first step only
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
  end

  // Advance the horizon by one clock every clock. The pairing compares only
  // differences of times, so one start value stands for every other.
  time_t horizon_reg;

  always_ff @(posedge clk) begin
    horizon_reg <= horizon + TIME_WIDTH'(STEP);
  end

  assign horizon = first_step ? FIRST_HORIZON : horizon_reg;

  // Hold the bank settings, which change only while the bank is idle, and
  // open an interval only on an idle bank
  logic [`HL_CHANNEL_WIDTH-1:0] held_channel;
  logic [                  3:0] held_polarities;
  logic [         CHANNELS-1:0] held_mask;

  always_ff @(posedge clk) begin
    held_channel <= start_channel;
    held_polarities <= {start_falling, stop_rising, stop_falling, 1'b0};
    held_mask <= stop_mask;
  end

  // Remember each lane's last time, since the times of a lane never fall,
  // and its last two clocks of each polarity, since a polarity is dead for
  // two samples after an edge
  time_t               lane_last   [CHANNELS];
  logic [CHANNELS-1:0] lane_seen;
  logic [         1:0] rising_seen [CHANNELS];
  logic [         1:0] falling_seen[CHANNELS];

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      rising_seen[channel] <= {rising_seen[channel][0], take[channel] && !event_falling[channel]};
      falling_seen[channel] <= {falling_seen[channel][0], take[channel] && event_falling[channel]};
      if (first_step) begin
        lane_seen[channel] <= 1'b0;
        rising_seen[channel] <= '0;
        falling_seen[channel] <= '0;
      end else if (take[channel]) begin
        lane_seen[channel] <= 1'b1;
        lane_last[channel] <= event_time[channel*TIME_WIDTH+:TIME_WIDTH];
      end
    end
  end

  function automatic time_t distance(time_t value, time_t reference);
    time_t difference;
    difference = value - reference;
    return difference[TIME_WIDTH-1] ? -difference : difference;
  endfunction

  // Keep the two horizon rules (a tag of this clock is at or after the horizon
  // of the clock before, and before the horizon four clocks on), the order of
  // each lane and the capture limit
  always_comb begin
    assume (rst_n == !first_step);
    assume (start_channel < CHANNELS);
    if (restart) assume (empty);
    if (!first_step && !empty) begin
      assume (start_channel == held_channel);
      assume ({start_falling, stop_rising, stop_falling, 1'b0} == held_polarities);
      assume (stop_mask == held_mask);
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      time_t after_previous;
      time_t before_fourth;
      time_t after_last;
      after_previous = event_time[channel*TIME_WIDTH+:TIME_WIDTH] - (horizon - TIME_WIDTH'(STEP));
      before_fourth = (horizon + TIME_WIDTH'(4 * STEP)) - event_time[channel*TIME_WIDTH+:TIME_WIDTH];
      after_last = event_time[channel*TIME_WIDTH+:TIME_WIDTH] - lane_last[channel];
      if (take[channel]) begin
        assume (after_previous < TIME_WIDTH'(5 * STEP));
        assume (before_fourth != '0 && before_fourth <= TIME_WIDTH'(5 * STEP));
        if (lane_seen[channel]) assume (!after_last[TIME_WIDTH-1]);
        assume (event_falling[channel] ? falling_seen[channel] == '0 : rising_seen[channel] == '0);
      end
    end
  end

  // Follow each buffer with a copy of the times it holds, from the pushes,
  // drops and pops of the pairing alone. Buffer 0 is the start buffer and
  // buffer 1 + c the stop buffer of channel c.
  localparam int BUFFERS = CHANNELS + 1;
  localparam int COPY_DEPTH = (START_DEPTH > STOP_DEPTH) ? START_DEPTH : STOP_DEPTH;

  logic [CHANNELS-1:0] start_lane;
  logic [BUFFERS-1:0]  copy_push;
  logic [BUFFERS-1:0]  copy_drop;
  logic [BUFFERS-1:0]  copy_pop;
  logic [BUFFERS-1:0]  copy_head_valid;
  time_t               copy_push_time [BUFFERS];
  time_t               copy_head_time [BUFFERS];
  time_t               copy_time      [BUFFERS][COPY_DEPTH];
  logic [4:0]          copy_count     [BUFFERS];

  assign start_lane = CHANNELS'(1) << start_channel;
  assign copy_push[0] = u_pair.start_push;
  assign copy_drop[0] = u_pair.start_drop;
  assign copy_pop[0] = u_pair.start_pop;
  assign copy_push_time[0] = u_pair.start_time;
  assign copy_head_valid[0] = u_pair.start_head_valid;
  assign copy_head_time[0] = u_pair.head_time;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_stop
    assign copy_push[1+channel] = take[channel] && stop_mask[channel] && !start_lane[channel] &&
        (event_falling[channel] ? stop_falling : stop_rising);
    assign copy_drop[1+channel] = u_pair.stop_drop[channel];
    assign copy_pop[1+channel] = u_pair.grant[channel] && !start_lane[channel];
    assign copy_push_time[1+channel] = event_time[channel*TIME_WIDTH+:TIME_WIDTH];
    assign copy_head_valid[1+channel] = !u_pair.stop_empty[channel];
    assign copy_head_time[1+channel] = u_pair.stop_head_time[channel*TIME_WIDTH+:TIME_WIDTH];
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_copy
    localparam int DEPTH = (buffer == 0) ? START_DEPTH : STOP_DEPTH;

    logic popped;
    logic [4:0] kept;

    assign popped = copy_pop[buffer] && copy_count[buffer] != 0;
    assign kept = copy_count[buffer] - 5'(popped);

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        copy_count[buffer] <= '0;
      end else begin
        for (int entry = 0; entry < DEPTH - 1; entry++) begin
          if (popped) copy_time[buffer][entry] <= copy_time[buffer][entry+1];
        end
        if (copy_push[buffer] && !copy_drop[buffer]) copy_time[buffer][kept] <= copy_push_time[buffer];
        copy_count[buffer] <= kept + 5'(copy_push[buffer] && !copy_drop[buffer]);
      end
    end

    // The copy agrees with the buffer's head, and every time it holds lies
    // within a quarter of the compare span of the horizon, so every compare
    // of two buffered times or of one and the horizon is exact
    always_comb begin
      if (!first_step) begin
        assert (copy_count[buffer] <= 5'(DEPTH));
        assert (copy_head_valid[buffer] == (copy_count[buffer] != 0));
        if (copy_count[buffer] != 0) assert (copy_head_time[buffer] == copy_time[buffer][0]);
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (5'(entry) < copy_count[buffer]) assert (distance(copy_time[buffer][entry], horizon) < NEAR_LIMIT);
        end
      end
    end
  end

endmodule
