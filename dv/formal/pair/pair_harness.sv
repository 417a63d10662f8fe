// Pairing buffer bound proof harness

module pair_harness #(
    parameter int CHANNELS = 3,
    parameter int STEP = 16,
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

  hl_hst_pair #(
      .CHANNELS(CHANNELS)
  ) u_pair (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .restart      (restart),
      .start_channel(start_channel),
      .start_falling(start_falling),
      .stop_rising  (stop_rising),
      .stop_falling (stop_falling),
      .stop_mask    (stop_mask),
      .take         (take),
      .event_falling(event_falling),
      .event_time   (event_time),
      .horizon      (horizon),
      .pair_valid   (pair_valid),
      .pair_stop    (pair_stop),
      .pair_start   (pair_start),
      .pair_no_start(pair_no_start),
      .pair_tainted (pair_tainted),
      .lost_step    (lost_step),
      .empty        (empty)
  );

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

  function automatic time_t distance(time_t value, time_t reference);
    time_t difference;
    difference = value - reference;
    return difference[TIME_WIDTH-1] ? -difference : difference;
  endfunction

  // Keep the two horizon rules: a tag of this clock is at or after the horizon
  // of the clock before, and before the horizon four clocks on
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
      after_previous = event_time[channel*TIME_WIDTH+:TIME_WIDTH] - (horizon - TIME_WIDTH'(STEP));
      before_fourth = (horizon + TIME_WIDTH'(4 * STEP)) - event_time[channel*TIME_WIDTH+:TIME_WIDTH];
      if (take[channel]) begin
        assume (after_previous < TIME_WIDTH'(5 * STEP));
        assume (before_fourth != '0 && before_fourth <= TIME_WIDTH'(5 * STEP));
      end
    end
  end

  // Every buffered time lies within a quarter of the compare span of the
  // horizon, so every compare of two buffered times or of one and the horizon
  // is exact
  always_comb begin
    if (!first_step) begin
      for (int entry = 0; entry < START_DEPTH; entry++) begin
        if (u_pair.u_start_fifo.valid_reg[entry]) begin
          assert (distance(u_pair.u_start_fifo.entry_reg[entry][TIME_WIDTH-1:0], horizon) < NEAR_LIMIT);
        end
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_stop
    always_comb begin
      if (!first_step) begin
        for (int entry = 0; entry < STOP_DEPTH; entry++) begin
          if (u_pair.g_stop[channel].u_stop_fifo.valid_reg[entry]) begin
            assert (distance(u_pair.g_stop[channel].u_stop_fifo.entry_reg[entry], horizon) < NEAR_LIMIT);
          end
        end
      end
    end
  end

endmodule
