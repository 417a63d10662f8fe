// Wander TE sampler

`include "hl_defs.vh"
`include "hl_wnd_defs.vh"

module hl_wnd_sampler #(
    parameter integer CHANNELS = 16
) (
    input                                clk,
    input                                rst_n,
    input                                clear,
    input                                start,
    input                                stop,
    input  [   `HL_CHANNEL_WIDTH-1:0]    tested_channel,
    input                                tested_falling,
    input  [   `HL_CHANNEL_WIDTH-1:0]    reference_channel,
    input                                reference_falling,
    input  [   `HL_WND_TAU0_WIDTH-1:0]   tau0,
    input  [              CHANNELS-1:0]  bus_valid,
    input  [              CHANNELS-1:0]  bus_falling,
    input  [CHANNELS*`HL_TIME_WIDTH-1:0] bus_time,
    input  [        `HL_TIME_WIDTH-1:0]  bus_horizon,
    input  [      `HL_COARSE_WIDTH-1:0]  coarse_count,
    output [      `HL_COARSE_WIDTH-1:0]  start_count,
    output                               sample_valid,
    output                               sample_missing,
    output [    `HL_WND_RAW_WIDTH-2:0]   sample_raw,
    output                               busy
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer FRAC_WIDTH = `HL_FRAC_WIDTH;
  localparam integer COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam integer TAU0_WIDTH = `HL_WND_TAU0_WIDTH;
  localparam integer RAW_WIDTH = `HL_WND_RAW_WIDTH - 1;
  localparam integer DELAY = `HL_WND_TESTED_DELAY;
  localparam integer STAGE_WIDTH = 2 * TIME_WIDTH + 1;
  localparam [COUNT_WIDTH-1:0] START_LEAD = `HL_WND_START_LEAD;

  // Boundary sums split above the bits that twice tau0 reaches, and the raw TE
  // split in halves
  localparam integer END_LOW_WIDTH = FRAC_WIDTH + TAU0_WIDTH + 1;
  localparam integer END_HIGH_WIDTH = TIME_WIDTH - END_LOW_WIDTH;
  localparam integer RAW_LOW_WIDTH = RAW_WIDTH / 2;

  // Run state
  reg                         running_reg;
  reg  [                 2:0] arm_reg;
  reg  [     COUNT_WIDTH-1:0] start_count_reg;
  reg  [      TIME_WIDTH-1:0] step_reg;
  reg  [      TIME_WIDTH-1:0] window_start_reg;
  reg  [      TIME_WIDTH-1:0] window_end_reg;
  reg  [      TIME_WIDTH-1:0] next_end_reg;
  reg  [      TIME_WIDTH-1:0] following_end_reg;
  reg  [   END_LOW_WIDTH-1:0] following_low_reg;
  reg                         following_carry_reg;
  reg                         first_carry_reg;
  reg                         second_carry_reg;
  wire [      TIME_WIDTH-1:0] start_time;
  wire [      TIME_WIDTH-1:0] double_step;
  wire [     END_LOW_WIDTH:0] first_low;
  wire [     END_LOW_WIDTH:0] second_low;
  wire [     END_LOW_WIDTH:0] following_low;
  reg                         advanced_reg;

  // Selected lanes
  reg                         reference_valid_reg;
  reg  [      TIME_WIDTH-1:0] reference_time_reg;
  reg                         tested_valid_reg;
  reg  [      TIME_WIDTH-1:0] tested_time_reg;
  reg  [      TIME_WIDTH-1:0] horizon_reg;
  reg  [     STAGE_WIDTH-1:0] delay_reg          [0:DELAY-1];
  wire [     STAGE_WIDTH-1:0] delayed;
  wire                        delayed_valid;
  wire [      TIME_WIDTH-1:0] delayed_time;
  wire [      TIME_WIDTH-1:0] delayed_horizon;

  // Compare flags
  reg                         reference_flag_valid_reg;
  reg                         reference_after_start_reg;
  reg                         reference_after_end_reg;
  reg                         reference_after_next_reg;
  reg  [      TIME_WIDTH-1:0] reference_flag_time_reg;
  reg                         tested_flag_valid_reg;
  reg                         tested_after_start_reg;
  reg                         tested_after_end_reg;
  reg                         tested_after_next_reg;
  reg                         tested_after_current_reg;
  reg                         tested_after_pending_reg;
  reg  [      TIME_WIDTH-1:0] tested_flag_time_reg;
  reg                         horizon_after_end_reg;

  // Window state, current and next window
  reg                         current_reference_valid_reg;
  reg  [      TIME_WIDTH-1:0] current_reference_reg;
  reg                         current_tested_valid_reg;
  reg  [      TIME_WIDTH-1:0] current_tested_reg;
  reg                         pending_reference_valid_reg;
  reg  [      TIME_WIDTH-1:0] pending_reference_reg;
  reg                         pending_tested_valid_reg;
  reg  [      TIME_WIDTH-1:0] pending_tested_reg;

  // Classified events
  wire                        reference_current;
  wire                        reference_pending;
  wire                        tested_current;
  wire                        tested_pending;
  wire                        close;

  // Next window state
  reg                         current_reference_valid_next;
  reg  [      TIME_WIDTH-1:0] current_reference_next;
  reg                         current_tested_valid_next;
  reg  [      TIME_WIDTH-1:0] current_tested_next;
  reg                         pending_reference_valid_next;
  reg  [      TIME_WIDTH-1:0] pending_reference_next;
  reg                         pending_tested_valid_next;
  reg  [      TIME_WIDTH-1:0] pending_tested_next;

  // Output
  reg                         close_reg;
  reg                         handed_reg;
  reg  [   RAW_LOW_WIDTH-1:0] raw_low_reg;
  reg                         raw_borrow_reg;
  wire [     RAW_LOW_WIDTH:0] raw_low;
  reg                         close_present_reg;
  reg  [       RAW_WIDTH-1:0] close_reference_reg;
  reg  [       RAW_WIDTH-1:0] close_tested_reg;
  reg                         sample_valid_reg;
  reg                         sample_missing_reg;
  reg  [       RAW_WIDTH-1:0] sample_raw_reg;

  integer stage;

  // Return 1 when time a is at or after time b
  function automatic at_or_after;
    input [TIME_WIDTH-1:0] a;
    input [TIME_WIDTH-1:0] b;
    reg   [TIME_WIDTH-1:0] difference;
    begin
      difference = a - b;
      at_or_after = ~difference[TIME_WIDTH-1];
    end
  endfunction

  // Latch the start count and arm the ticks three clocks later
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      running_reg <= 1'b0;
      arm_reg <= 3'd0;
      start_count_reg <= {COUNT_WIDTH{1'b0}};
      step_reg <= {TIME_WIDTH{1'b0}};
    end else if (start) begin
      running_reg <= 1'b0;
      arm_reg <= 3'd1;
      start_count_reg <= coarse_count + START_LEAD;
      step_reg <= {{(TIME_WIDTH - TAU0_WIDTH - FRAC_WIDTH) {1'b0}}, tau0, {FRAC_WIDTH{1'b0}}};
    end else if (stop) begin
      running_reg <= 1'b0;
      arm_reg <= 3'd0;
    end else begin
      arm_reg <= {arm_reg[1:0], 1'b0};
      if (arm_reg[2]) begin
        running_reg <= 1'b1;
      end
    end
  end

  // Add the boundaries in two parts, the upper a clock after the lower
  assign start_time = {start_count_reg, {FRAC_WIDTH{1'b0}}};
  assign double_step = {step_reg[TIME_WIDTH-2:0], 1'b0};
  assign first_low = {1'b0, start_time[END_LOW_WIDTH-1:0]} + {1'b0, step_reg[END_LOW_WIDTH-1:0]};
  assign second_low = {1'b0, start_time[END_LOW_WIDTH-1:0]} + {1'b0, double_step[END_LOW_WIDTH-1:0]};
  assign following_low = {1'b0, next_end_reg[END_LOW_WIDTH-1:0]} + {1'b0, step_reg[END_LOW_WIDTH-1:0]};

  // Step the window boundaries, the one after next always precomputed. The
  // first two ends take the arming clocks 0 and 1. The one after next settles
  // two clocks after next_end_reg changes, far inside the tau0 before the next
  // close.
  always @(posedge clk) begin
    if (!rst_n) begin
      window_start_reg <= {TIME_WIDTH{1'b0}};
      window_end_reg <= {TIME_WIDTH{1'b0}};
      next_end_reg <= {TIME_WIDTH{1'b0}};
      following_end_reg <= {TIME_WIDTH{1'b0}};
      advanced_reg <= 1'b0;
    end else if (arm_reg[0]) begin
      window_start_reg <= start_time;
      window_end_reg[END_LOW_WIDTH-1:0] <= first_low[END_LOW_WIDTH-1:0];
      next_end_reg[END_LOW_WIDTH-1:0] <= second_low[END_LOW_WIDTH-1:0];
      advanced_reg <= 1'b1;
    end else if (arm_reg[1]) begin
      window_end_reg[TIME_WIDTH-1:END_LOW_WIDTH] <= start_time[TIME_WIDTH-1:END_LOW_WIDTH] +
                                                    step_reg[TIME_WIDTH-1:END_LOW_WIDTH] +
                                                    {{(END_HIGH_WIDTH - 1) {1'b0}}, first_carry_reg};
      next_end_reg[TIME_WIDTH-1:END_LOW_WIDTH] <= start_time[TIME_WIDTH-1:END_LOW_WIDTH] +
                                                  double_step[TIME_WIDTH-1:END_LOW_WIDTH] +
                                                  {{(END_HIGH_WIDTH - 1) {1'b0}}, second_carry_reg};
      advanced_reg <= 1'b1;
    end else begin
      following_end_reg <= {next_end_reg[TIME_WIDTH-1:END_LOW_WIDTH] +
                             {{(END_HIGH_WIDTH - 1) {1'b0}}, following_carry_reg}, following_low_reg};
      advanced_reg <= close;
      if (close) begin
        window_start_reg <= window_end_reg;
        window_end_reg <= next_end_reg;
        next_end_reg <= following_end_reg;
      end
    end
  end

  always @(posedge clk) begin
    first_carry_reg <= first_low[END_LOW_WIDTH];
    second_carry_reg <= second_low[END_LOW_WIDTH];
    following_low_reg <= following_low[END_LOW_WIDTH-1:0];
    following_carry_reg <= following_low[END_LOW_WIDTH];
  end

  // Select the two lanes
  always @(posedge clk) begin
    if (!rst_n) begin
      reference_valid_reg <= 1'b0;
      tested_valid_reg <= 1'b0;
    end else begin
      reference_valid_reg <= bus_valid[reference_channel] &&
                             (bus_falling[reference_channel] == reference_falling);
      tested_valid_reg <= bus_valid[tested_channel] && (bus_falling[tested_channel] == tested_falling);
    end
  end

  always @(posedge clk) begin
    reference_time_reg <= bus_time[reference_channel*TIME_WIDTH+:TIME_WIDTH];
    tested_time_reg <= bus_time[tested_channel*TIME_WIDTH+:TIME_WIDTH];
    horizon_reg <= bus_horizon;
  end

  // Delay the tested lane and its horizon, so a reference edge at or before a
  // tested edge has always been taken when the tested edge is compared
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) begin
        delay_reg[stage] <= {STAGE_WIDTH{1'b0}};
      end
    end else begin
      delay_reg[0] <= {tested_valid_reg, tested_time_reg, horizon_reg};
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        delay_reg[stage] <= delay_reg[stage-1];
      end
    end
  end

  assign delayed = delay_reg[DELAY-1];
  assign delayed_valid = delayed[STAGE_WIDTH-1];
  assign delayed_time = delayed[2*TIME_WIDTH-1:TIME_WIDTH];
  assign delayed_horizon = delayed[TIME_WIDTH-1:0];

  // Compare against the boundaries and the reference edges
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      reference_flag_valid_reg <= 1'b0;
      tested_flag_valid_reg <= 1'b0;
      horizon_after_end_reg <= 1'b0;
    end else begin
      reference_flag_valid_reg <= reference_valid_reg;
      tested_flag_valid_reg <= delayed_valid;
      horizon_after_end_reg <= at_or_after(delayed_horizon, window_end_reg);
    end
  end

  always @(posedge clk) begin
    reference_flag_time_reg <= reference_time_reg;
    reference_after_start_reg <= at_or_after(reference_time_reg, window_start_reg);
    reference_after_end_reg <= at_or_after(reference_time_reg, window_end_reg);
    reference_after_next_reg <= at_or_after(reference_time_reg, next_end_reg);
    tested_flag_time_reg <= delayed_time;
    tested_after_start_reg <= at_or_after(delayed_time, window_start_reg);
    tested_after_end_reg <= at_or_after(delayed_time, window_end_reg);
    tested_after_next_reg <= at_or_after(delayed_time, next_end_reg);
    tested_after_current_reg <= current_reference_valid_reg &&
                                at_or_after(delayed_time, current_reference_reg);
    tested_after_pending_reg <= pending_reference_valid_reg &&
                                at_or_after(delayed_time, pending_reference_reg);
  end

  // Classify the events. The flags are one clock old, so after a window
  // change the old next window is the current one.
  assign reference_current = running_reg && reference_flag_valid_reg &&
                             (advanced_reg ? reference_after_end_reg && !reference_after_next_reg :
                                             reference_after_start_reg && !reference_after_end_reg);
  assign reference_pending = running_reg && reference_flag_valid_reg && !advanced_reg &&
                             reference_after_end_reg && !reference_after_next_reg;
  assign tested_current = running_reg && tested_flag_valid_reg &&
                          (advanced_reg ? tested_after_end_reg && !tested_after_next_reg &&
                                          tested_after_pending_reg :
                                          tested_after_start_reg && !tested_after_end_reg &&
                                          tested_after_current_reg);
  assign tested_pending = running_reg && tested_flag_valid_reg && !advanced_reg &&
                          tested_after_end_reg && !tested_after_next_reg && tested_after_pending_reg;
  assign close = running_reg && !advanced_reg && horizon_after_end_reg;

  // Take the first edge of each role per window, then close
  always @(*) begin
    current_reference_valid_next = current_reference_valid_reg;
    current_reference_next = current_reference_reg;
    current_tested_valid_next = current_tested_valid_reg;
    current_tested_next = current_tested_reg;
    pending_reference_valid_next = pending_reference_valid_reg;
    pending_reference_next = pending_reference_reg;
    pending_tested_valid_next = pending_tested_valid_reg;
    pending_tested_next = pending_tested_reg;

    if (reference_current && !current_reference_valid_reg) begin
      current_reference_valid_next = 1'b1;
      current_reference_next = reference_flag_time_reg;
    end
    if (reference_pending && !pending_reference_valid_reg) begin
      pending_reference_valid_next = 1'b1;
      pending_reference_next = reference_flag_time_reg;
    end
    if (tested_current && !current_tested_valid_reg) begin
      current_tested_valid_next = 1'b1;
      current_tested_next = tested_flag_time_reg;
    end
    if (tested_pending && !pending_tested_valid_reg) begin
      pending_tested_valid_next = 1'b1;
      pending_tested_next = tested_flag_time_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear || start || !running_reg) begin
      current_reference_valid_reg <= 1'b0;
      current_tested_valid_reg <= 1'b0;
      pending_reference_valid_reg <= 1'b0;
      pending_tested_valid_reg <= 1'b0;
    end else if (close) begin
      current_reference_valid_reg <= pending_reference_valid_next;
      current_tested_valid_reg <= pending_tested_valid_next;
      pending_reference_valid_reg <= 1'b0;
      pending_tested_valid_reg <= 1'b0;
    end else begin
      current_reference_valid_reg <= current_reference_valid_next;
      current_tested_valid_reg <= current_tested_valid_next;
      pending_reference_valid_reg <= pending_reference_valid_next;
      pending_tested_valid_reg <= pending_tested_valid_next;
    end
  end

  always @(posedge clk) begin
    if (close) begin
      current_reference_reg <= pending_reference_next;
      current_tested_reg <= pending_tested_next;
    end else begin
      current_reference_reg <= current_reference_next;
      current_tested_reg <= current_tested_next;
    end
    pending_reference_reg <= pending_reference_next;
    pending_tested_reg <= pending_tested_next;
  end

  // Hand over the closed window, the raw TE two clocks later, its lower half
  // first. The closed edges hold until the next close.
  always @(posedge clk) begin
    if (!rst_n || clear || start || stop) begin
      close_reg <= 1'b0;
      handed_reg <= 1'b0;
      sample_valid_reg <= 1'b0;
    end else begin
      close_reg <= close;
      handed_reg <= close_reg;
      sample_valid_reg <= handed_reg;
    end
  end

  assign raw_low = {1'b0, close_tested_reg[RAW_LOW_WIDTH-1:0]} - {1'b0, close_reference_reg[RAW_LOW_WIDTH-1:0]};

  always @(posedge clk) begin
    if (close) begin
      close_present_reg <= current_reference_valid_next && current_tested_valid_next;
      close_reference_reg <= current_reference_next[RAW_WIDTH-1:0];
      close_tested_reg <= current_tested_next[RAW_WIDTH-1:0];
    end
    raw_low_reg <= raw_low[RAW_LOW_WIDTH-1:0];
    raw_borrow_reg <= raw_low[RAW_LOW_WIDTH];
    sample_missing_reg <= !close_present_reg;
    sample_raw_reg <= {close_tested_reg[RAW_WIDTH-1:RAW_LOW_WIDTH] - close_reference_reg[RAW_WIDTH-1:RAW_LOW_WIDTH] -
                       {{(RAW_WIDTH - RAW_LOW_WIDTH - 1) {1'b0}}, raw_borrow_reg}, raw_low_reg};
  end

  assign start_count = start_count_reg;
  assign sample_valid = sample_valid_reg;
  assign sample_missing = sample_missing_reg;
  assign sample_raw = sample_raw_reg;
  assign busy = running_reg || (|arm_reg) || close_reg || handed_reg || sample_valid_reg;

endmodule
