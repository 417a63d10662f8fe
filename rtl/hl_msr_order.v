// Measurement event order

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr_order (
    input                                 clk,
    input                                 rst_n,
    input  [        `HL_TIME_WIDTH-1:0]   horizon,
    input                                 window_mode,
    input                                 window_far,
    input  [  `HL_MSR_WINDOW_WIDTH-1:0]   window_length,
    input                                 start_command,
    input                                 stop_command,
    input                                 limit_end,
    input                                 stop_valid,
    input  [    `HL_MSR_NEAR_WIDTH-1:0]   stop_time,
    output                                stop_pop,
    input                                 ready_valid,
    input  [    `HL_MSR_NEAR_WIDTH-1:0]   ready_time,
    input                                 ready_falling,
    input  [    `HL_MSR_NEAR_WIDTH-1:0]   ready_end,
    output                                ready_pop,
    input                                 start_valid,
    input  [    `HL_MSR_NEAR_WIDTH-1:0]   start_time,
    output                                start_pop,
    output                                event_valid,
    output [                       2:0]   event_source,
    output [    `HL_MSR_NEAR_WIDTH-1:0]   event_time,
    output                                event_falling,
    output                                event_opens,
    output                                event_host_stop,
    output [        `HL_TIME_WIDTH-1:0]   event_host_time,
    output [        `HL_TIME_WIDTH-1:0]   event_horizon
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR = `HL_MSR_NEAR_WIDTH;
  localparam integer SOURCES = `HL_MSR_SOURCES;
  localparam integer FAR_LOG2 = `HL_MSR_FAR_LOG2;
  localparam integer WINDOW = `HL_MSR_WINDOW_WIDTH;
  localparam [TIME_WIDTH-1:0] START_LEAD = `HL_MSR_START_LEAD * `HL_PERIOD_LSB;
  localparam integer LOW_PART = 20;
  localparam integer MIDDLE_PART = 19;
  localparam integer HIGH_PART = TIME_WIDTH - LOW_PART - MIDDLE_PART;
  localparam integer MIDDLE_LSB = LOW_PART;
  localparam integer HIGH_LSB = LOW_PART + MIDDLE_PART;
  localparam integer OPEN_SPLIT = NEAR / 2;
  localparam integer UPPER = TIME_WIDTH - NEAR;
  localparam integer UPPER_SPLIT = UPPER / 2;
  localparam [UPPER_SPLIT:0] UPPER_LOW_ONE = 1;
  localparam [UPPER-UPPER_SPLIT-1:0] UPPER_HIGH_ONE = 1;
  localparam integer SIGN_WIDTH = NEAR;
  localparam integer SIGN_PART_WIDTH = 8;
  localparam integer SIGN_LOW_PARTS = 2;

  `include "hl_sign.vh"

  // Add two times and a carry in three parts side by side. Each upper part is
  // formed both with and without the carry of the part below, so no carry runs
  // further than 20 bits. A part with a carry in is taken as a minus the
  // complement of b, which is a + b + 1. The carry is a constant at every use,
  // so only one low part is built.
  function [TIME_WIDTH-1:0] split_sum;
    input [TIME_WIDTH-1:0] a;
    input [TIME_WIDTH-1:0] b;
    input                  carry;
    reg   [LOW_PART:0]     low;
    reg   [MIDDLE_PART:0]  middle_plain;
    reg   [MIDDLE_PART:0]  middle_carried;
    reg   [MIDDLE_PART:0]  middle;
    reg   [HIGH_PART-1:0]  high_plain;
    reg   [HIGH_PART-1:0]  high_carried;
    begin
      low = carry ? {1'b1, a[LOW_PART-1:0]} - {1'b0, ~b[LOW_PART-1:0]} :
                    {1'b0, a[LOW_PART-1:0]} + {1'b0, b[LOW_PART-1:0]};
      middle_plain = {1'b0, a[HIGH_LSB-1:MIDDLE_LSB]} + {1'b0, b[HIGH_LSB-1:MIDDLE_LSB]};
      middle_carried = {1'b1, a[HIGH_LSB-1:MIDDLE_LSB]} - {1'b0, ~b[HIGH_LSB-1:MIDDLE_LSB]};
      high_plain = a[TIME_WIDTH-1:HIGH_LSB] + b[TIME_WIDTH-1:HIGH_LSB];
      high_carried = a[TIME_WIDTH-1:HIGH_LSB] - ~b[TIME_WIDTH-1:HIGH_LSB];
      middle = low[LOW_PART] ? middle_carried : middle_plain;
      split_sum = {middle[MIDDLE_PART] ? high_carried : high_plain, middle[MIDDLE_PART-1:0], low[LOW_PART-1:0]};
    end
  endfunction

  // Host markers
  reg                   running_reg;
  reg                   host_valid_reg;
  reg                   host_stop_reg;
  reg  [TIME_WIDTH-1:0] host_time_reg;
  reg                   stop_after_start_reg;
  reg  [TIME_WIDTH-1:0] start_time_reg;

  // Totalize window
  reg                   window_open_reg;
  reg                   window_near_reg;
  reg  [      NEAR-1:0] window_end_reg;
  reg                   far_diff_valid_reg;
  reg  [      NEAR-1:0] far_diff_reg;
  reg  [TIME_WIDTH-1:0] far_horizon_reg;
  reg                   far_open_valid_reg;
  reg  [TIME_WIDTH-1:0] far_open_reg;
  reg                   far_end_valid_reg;
  reg  [TIME_WIDTH-1:0] far_end_reg;
  reg                   far_distance_valid_reg;
  reg  [TIME_WIDTH-1:0] far_distance_reg;

  // Output
  reg                   out_valid_reg;
  reg  [           2:0] out_source_reg;
  reg  [      NEAR-1:0] out_time_reg;
  reg                   out_falling_reg;
  reg                   out_opens_reg;
  reg                   out_host_stop_reg;
  reg  [TIME_WIDTH-1:0] out_host_time_reg;
  reg  [TIME_WIDTH-1:0] out_horizon_reg;

  reg                   running_next;
  reg                   host_valid_next;
  reg                   host_stop_next;
  reg  [TIME_WIDTH-1:0] host_time_next;
  reg                   stop_after_start_next;
  reg                   window_open_next;
  reg                   window_near_next;
  reg  [      NEAR-1:0] window_end_next;
  reg                   far_start;

  wire [   SOURCES-1:0] source_valid;
  wire [ SOURCES*NEAR-1:0] source_time;
  wire [   SOURCES-1:0] released;
  reg  [   SOURCES-1:0] pick;
  reg  [           2:0] pick_source;
  reg  [      NEAR-1:0] pick_time;
  wire                  pick_any;
  wire                  opens;
  wire [  OPEN_SPLIT:0] open_low;
  wire [NEAR-OPEN_SPLIT:0] open_middle_plain;
  wire [NEAR-OPEN_SPLIT:0] open_middle_carried;
  wire [NEAR-OPEN_SPLIT:0] open_middle;
  wire [   UPPER_SPLIT:0] upper_low_up;
  wire [   UPPER_SPLIT:0] upper_low_down;
  wire [UPPER-UPPER_SPLIT-1:0] upper_high;
  wire [     UPPER-1:0] upper_up;
  wire [     UPPER-1:0] upper_down;
  wire [     UPPER-1:0] open_upper;
  wire [TIME_WIDTH-1:0] open_time;
  wire [TIME_WIDTH-1:0] far_end_next;
  wire [TIME_WIDTH-1:0] far_distance_next;
  wire                  far_near;

  // Gather the five sources in the order taken at equal times
  assign source_valid = {start_valid, ready_valid, stop_valid, host_valid_reg,
                         window_open_reg && window_near_reg};
  assign source_time = {start_time, ready_time, stop_time, host_time_reg[NEAR-1:0], window_end_reg};

  // Release a source once the horizon has passed its time. Times are compared on
  // their low bits only: a buffered event arrives at most HL_BUS_SETTLE clocks
  // ahead of the horizon and is taken within about 60 clocks after it, and a long
  // window end joins only once it is within 2^20 LSB.
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_release
      assign released[source] = source_valid[source] &&
                                sign_negative(source_time[source*NEAR+:NEAR], horizon[NEAR-1:0], 1'b0);
    end
  endgenerate

  // Take the earliest released source, the lower index first on equal times
  integer first;
  integer second;
  always @* begin
    pick = released;
    for (first = 0; first < SOURCES; first = first + 1) begin
      for (second = first + 1; second < SOURCES; second = second + 1) begin
        if (released[first] && released[second]) begin
          if (sign_negative(source_time[first*NEAR+:NEAR], source_time[second*NEAR+:NEAR], 1'b0) ||
              (source_time[first*NEAR+:NEAR] == source_time[second*NEAR+:NEAR])) begin
            pick[second] = 1'b0;
          end else begin
            pick[first] = 1'b0;
          end
        end
      end
    end
    pick_source = 3'd0;
    pick_time = {NEAR{1'b0}};
    for (first = 0; first < SOURCES; first = first + 1) begin
      if (pick[first]) begin
        pick_source = first[2:0];
      end
      pick_time = pick_time | (source_time[first*NEAR+:NEAR] & {NEAR{pick[first]}});
    end
  end

  assign pick_any = |pick;
  assign stop_pop = pick[`HL_MSR_SOURCE_STOP];
  assign ready_pop = pick[`HL_MSR_SOURCE_READY];
  assign start_pop = pick[`HL_MSR_SOURCE_START];
  assign opens = pick[`HL_MSR_SOURCE_READY] && window_mode && running_reg && !window_open_reg;

  // Update the run, marker and window state
  always @* begin
    running_next = running_reg;
    host_valid_next = host_valid_reg;
    host_stop_next = host_stop_reg;
    host_time_next = host_time_reg;
    stop_after_start_next = stop_after_start_reg;
    window_open_next = window_open_reg;
    window_near_next = window_near_reg;
    window_end_next = window_end_reg;
    far_start = 1'b0;

    // Closing the window leaves window_near as it is. It is read only while the
    // window is open, and every open loads it.
    if (opens) begin
      window_open_next = 1'b1;
      window_near_next = !window_far;
      window_end_next = ready_end;
      far_start = window_far;
    end
    if (pick[`HL_MSR_SOURCE_WINDOW]) begin
      window_open_next = 1'b0;
    end
    if (window_open_reg && !window_near_reg && far_distance_valid_reg && far_near) begin
      window_near_next = 1'b1;
      window_end_next = far_end_reg[NEAR-1:0];
    end
    if (pick[`HL_MSR_SOURCE_HOST]) begin
      window_open_next = 1'b0;
      if (host_stop_reg) begin
        running_next = 1'b0;
        host_valid_next = 1'b0;
      end else begin
        running_next = 1'b1;
        host_valid_next = stop_after_start_reg;
        host_stop_next = stop_after_start_reg;
        stop_after_start_next = 1'b0;
      end
    end
    if (limit_end) begin
      running_next = 1'b0;
      host_valid_next = 1'b0;
      stop_after_start_next = 1'b0;
      window_open_next = 1'b0;
    end

    // A stop before the run has begun ends it at its start time
    if (start_command) begin
      host_valid_next = 1'b1;
      host_stop_next = 1'b0;
      host_time_next = start_time_reg;
      stop_after_start_next = 1'b0;
    end else if (stop_command) begin
      if (host_valid_next && !host_stop_next) begin
        stop_after_start_next = 1'b1;
      end else if (running_next && !host_valid_next) begin
        host_valid_next = 1'b1;
        host_stop_next = 1'b1;
        host_time_next = horizon;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      host_valid_reg <= 1'b0;
      host_stop_reg <= 1'b0;
      host_time_reg <= {TIME_WIDTH{1'b0}};
      stop_after_start_reg <= 1'b0;
      start_time_reg <= {TIME_WIDTH{1'b0}};
      window_open_reg <= 1'b0;
      window_near_reg <= 1'b0;
      window_end_reg <= {NEAR{1'b0}};
    end else begin
      running_reg <= running_next;
      host_valid_reg <= host_valid_next;
      host_stop_reg <= host_stop_next;
      host_time_reg <= host_time_next;
      stop_after_start_reg <= stop_after_start_next;
      start_time_reg <= split_sum(horizon, START_LEAD, 1'b0);
      window_open_reg <= window_open_next;
      window_near_reg <= window_near_next;
      window_end_reg <= window_end_next;
    end
  end

  // Rebuild the open time of a long window. The signed difference is added to
  // the low bits in two parts, and their carry and the sign then pick the upper
  // bits of the horizon, one up or one down, each stepped in two halves. The
  // sign only picks at the end, because its fan-out is large.
  assign open_low = {1'b0, far_horizon_reg[OPEN_SPLIT-1:0]} + {1'b0, far_diff_reg[OPEN_SPLIT-1:0]};
  assign open_middle_plain = {1'b0, far_horizon_reg[NEAR-1:OPEN_SPLIT]} + {1'b0, far_diff_reg[NEAR-1:OPEN_SPLIT]};
  assign open_middle_carried = {1'b1, far_horizon_reg[NEAR-1:OPEN_SPLIT]} - {1'b0, ~far_diff_reg[NEAR-1:OPEN_SPLIT]};
  assign open_middle = open_low[OPEN_SPLIT] ? open_middle_carried : open_middle_plain;
  assign upper_low_up = {1'b0, far_horizon_reg[NEAR+UPPER_SPLIT-1:NEAR]} + UPPER_LOW_ONE;
  assign upper_low_down = {1'b0, far_horizon_reg[NEAR+UPPER_SPLIT-1:NEAR]} - UPPER_LOW_ONE;
  assign upper_high = far_horizon_reg[TIME_WIDTH-1:NEAR+UPPER_SPLIT];
  assign upper_up = {upper_low_up[UPPER_SPLIT] ? upper_high + UPPER_HIGH_ONE : upper_high, upper_low_up[UPPER_SPLIT-1:0]};
  assign upper_down = {upper_low_down[UPPER_SPLIT] ? upper_high - UPPER_HIGH_ONE : upper_high,
                       upper_low_down[UPPER_SPLIT-1:0]};
  assign open_upper = far_diff_reg[NEAR-1] ? (open_middle[NEAR-OPEN_SPLIT] ? far_horizon_reg[TIME_WIDTH-1:NEAR] : upper_down) :
                                             (open_middle[NEAR-OPEN_SPLIT] ? upper_up : far_horizon_reg[TIME_WIDTH-1:NEAR]);
  assign open_time = {open_upper, open_middle[NEAR-OPEN_SPLIT-1:0], open_low[OPEN_SPLIT-1:0]};

  // Add the window length and follow the end against the horizon
  assign far_end_next = split_sum(far_open_reg, {{(TIME_WIDTH - WINDOW) {1'b0}}, window_length}, 1'b0);
  assign far_distance_next = split_sum(far_end_reg, ~horizon, 1'b1);
  assign far_near = far_distance_reg[TIME_WIDTH-1] ||
                    (far_distance_reg[TIME_WIDTH-2:FAR_LOG2] == {(TIME_WIDTH - 1 - FAR_LOG2) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      far_diff_valid_reg <= 1'b0;
      far_diff_reg <= {NEAR{1'b0}};
      far_horizon_reg <= {TIME_WIDTH{1'b0}};
      far_open_valid_reg <= 1'b0;
      far_open_reg <= {TIME_WIDTH{1'b0}};
      far_end_valid_reg <= 1'b0;
      far_end_reg <= {TIME_WIDTH{1'b0}};
      far_distance_valid_reg <= 1'b0;
      far_distance_reg <= {TIME_WIDTH{1'b0}};
    end else begin
      far_diff_valid_reg <= far_start;
      if (far_start) begin
        far_diff_reg <= ready_time - horizon[NEAR-1:0];
        far_horizon_reg <= horizon;
      end
      far_open_valid_reg <= far_diff_valid_reg;
      if (far_diff_valid_reg) begin
        far_open_reg <= open_time;
      end
      if (far_start) begin
        far_end_valid_reg <= 1'b0;
      end else if (far_open_valid_reg) begin
        far_end_valid_reg <= 1'b1;
        far_end_reg <= far_end_next;
      end
      far_distance_valid_reg <= far_end_valid_reg && !far_start;
      far_distance_reg <= far_distance_next;
    end
  end

  // Register the taken event
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_source_reg <= 3'd0;
      out_time_reg <= {NEAR{1'b0}};
      out_falling_reg <= 1'b0;
      out_opens_reg <= 1'b0;
      out_host_stop_reg <= 1'b0;
      out_host_time_reg <= {TIME_WIDTH{1'b0}};
      out_horizon_reg <= {TIME_WIDTH{1'b0}};
    end else begin
      out_valid_reg <= pick_any && (running_reg || pick[`HL_MSR_SOURCE_HOST]) && !limit_end;
      out_source_reg <= pick_source;
      out_time_reg <= pick_time;
      out_falling_reg <= ready_falling;
      out_opens_reg <= opens;
      out_host_stop_reg <= host_stop_reg;
      out_host_time_reg <= host_time_reg;
      out_horizon_reg <= horizon;
    end
  end

  assign event_valid = out_valid_reg;
  assign event_source = out_source_reg;
  assign event_time = out_time_reg;
  assign event_falling = out_falling_reg;
  assign event_opens = out_opens_reg;
  assign event_host_stop = out_host_stop_reg;
  assign event_host_time = out_host_time_reg;
  assign event_horizon = out_horizon_reg;

endmodule
