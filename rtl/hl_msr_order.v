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
  localparam [TIME_WIDTH-NEAR-1:0] HIGH_ONE = 1;
  localparam integer SIGN_WIDTH = NEAR;
  localparam integer SIGN_PART_WIDTH = 8;
  localparam integer SIGN_LOW_PARTS = 2;

  `include "hl_sign.vh"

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
  wire [TIME_WIDTH-1:0] open_time;
  wire [        NEAR:0] open_low;
  wire [TIME_WIDTH-NEAR-1:0] open_high;
  wire [TIME_WIDTH-NEAR-1:0] open_high_up;
  wire [TIME_WIDTH-NEAR-1:0] open_high_down;
  wire [TIME_WIDTH-1:0] far_end_next;
  wire [TIME_WIDTH-1:0] far_distance_next;
  wire [    LOW_PART:0] far_low_difference;
  wire [ MIDDLE_PART:0] far_middle_difference;
  wire [ MIDDLE_PART:0] far_middle_borrowed;
  wire [ MIDDLE_PART:0] far_middle;
  wire [HIGH_PART-1:0]  far_high_difference;
  wire [HIGH_PART-1:0]  far_high_borrowed;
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
      start_time_reg <= horizon + START_LEAD;
      window_open_reg <= window_open_next;
      window_near_reg <= window_near_next;
      window_end_reg <= window_end_next;
    end
  end

  // Rebuild the full open time of a long window and follow its end against
  // the horizon. The signed difference is added to the low bits, and the
  // carry and the sign then pick the high bits of the horizon, one up or one
  // down, so no carry runs the full width.
  assign open_low = {1'b0, far_horizon_reg[NEAR-1:0]} + {1'b0, far_diff_reg};
  assign open_high_up = far_horizon_reg[TIME_WIDTH-1:NEAR] + HIGH_ONE;
  assign open_high_down = far_horizon_reg[TIME_WIDTH-1:NEAR] - HIGH_ONE;
  assign open_high = far_diff_reg[NEAR-1] ? (open_low[NEAR] ? far_horizon_reg[TIME_WIDTH-1:NEAR] : open_high_down) :
                                            (open_low[NEAR] ? open_high_up : far_horizon_reg[TIME_WIDTH-1:NEAR]);
  assign open_time = {open_high, open_low[NEAR-1:0]};
  assign far_end_next = far_open_reg + {{(TIME_WIDTH - WINDOW) {1'b0}}, window_length};

  // Subtract the horizon in three parts side by side, each upper part both
  // with and without the borrow of the part below, so no carry runs further
  // than 20 bits. Bit MIDDLE_PART of a middle difference is its borrow out.
  assign far_low_difference = {1'b0, far_end_reg[LOW_PART-1:0]} - {1'b0, horizon[LOW_PART-1:0]};
  assign far_middle_difference = {1'b0, far_end_reg[HIGH_LSB-1:MIDDLE_LSB]} -
                                 {1'b0, horizon[HIGH_LSB-1:MIDDLE_LSB]};
  assign far_middle_borrowed = {1'b0, far_end_reg[HIGH_LSB-1:MIDDLE_LSB]} +
                               {1'b1, ~horizon[HIGH_LSB-1:MIDDLE_LSB]};
  assign far_high_difference = far_end_reg[TIME_WIDTH-1:HIGH_LSB] - horizon[TIME_WIDTH-1:HIGH_LSB];
  assign far_high_borrowed = far_end_reg[TIME_WIDTH-1:HIGH_LSB] + ~horizon[TIME_WIDTH-1:HIGH_LSB];
  assign far_middle = far_low_difference[LOW_PART] ? far_middle_borrowed : far_middle_difference;
  assign far_distance_next = {far_middle[MIDDLE_PART] ? far_high_borrowed : far_high_difference,
                              far_middle[MIDDLE_PART-1:0], far_low_difference[LOW_PART-1:0]};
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
