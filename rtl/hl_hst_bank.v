// Histogram bank

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_bank #(
    parameter integer CHANNELS = 16,
    parameter integer BINS = 16384,
    parameter integer BIN_BITS = $clog2(BINS)
) (
    input                                                       clk,
    input                                                       rst_n,
    input                                                       flush,
    input  [                             `HL_CHANNEL_WIDTH-1:0] start_channel,
    input                                                       start_falling,
    input                                                       stop_rising,
    input                                                       stop_falling,
    input  [                                      CHANNELS-1:0] stop_mask,
    input  [                          `HL_HST_OFFSET_WIDTH-1:0] offset,
    input  [                           `HL_HST_SHIFT_WIDTH-1:0] shift,
    input                                                       run_set,
    input                                                       run_clear,
    input  [                            `HL_HST_NEAR_WIDTH-1:0] open_near,
    input  [                            `HL_HST_NEAR_WIDTH-1:0] close_near,
    input                                                       clear_start,
    input  [                                      CHANNELS-1:0] event_valid,
    input  [                                      CHANNELS-1:0] event_falling,
    input  [                       CHANNELS*`HL_TIME_WIDTH-1:0] event_time,
    input  [                                `HL_TIME_WIDTH-1:0] horizon,
    input                                                       read_request,
    input  [                                      BIN_BITS-1:0] read_bin,
    output                                                      read_done,
    output [                             `HL_HST_BIN_WIDTH-1:0] read_data,
    output [`HL_HB_COUNTERS*`HL_HST_COUNTER_WIDTH-1:0]          counters,
    output                                                      running,
    output                                                      busy,
    output                                                      clearing,
    output                                                      clear_done,
    output                                                      idle_event
);

  localparam integer COUNTER_WIDTH = `HL_HST_COUNTER_WIDTH;

  wire [      CHANNELS-1:0] take;
  wire                      active;
  wire                      pair_valid;
  wire [`HL_TIME_WIDTH-1:0] pair_stop;
  wire [`HL_TIME_WIDTH-1:0] pair_start;
  wire                      pair_no_start;
  wire                      pair_tainted;
  wire [               4:0] lost_step;
  wire                      pair_empty;
  wire                      hit;
  wire                      underflow;
  wire                      overflow;
  wire                      saturated;
  wire                      tainted;
  wire                      no_start;
  wire                      bin_busy;
  wire                      work_left;
  wire [               5:0] lost_increment;
  reg  [               5:0] lost_increment_reg;
  reg                       busy_reg;

  hl_hst_intake #(
      .CHANNELS(CHANNELS)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .run_set    (run_set),
      .run_clear  (run_clear),
      .open_near  (open_near),
      .close_near (close_near),
      .event_valid(event_valid),
      .event_time (event_time),
      .take       (take),
      .running    (running),
      .active     (active)
  );

  hl_hst_pair #(
      .CHANNELS(CHANNELS)
  ) u_pair (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .restart      (run_set),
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
      .empty        (pair_empty)
  );

  hl_hst_bin #(
      .BINS(BINS)
  ) u_bin (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .clear_start  (clear_start),
      .offset       (offset),
      .shift        (shift),
      .pair_valid   (pair_valid),
      .pair_stop    (pair_stop),
      .pair_start   (pair_start),
      .pair_no_start(pair_no_start),
      .pair_tainted (pair_tainted),
      .read_request (read_request),
      .read_bin     (read_bin),
      .read_done    (read_done),
      .read_data    (read_data),
      .hit          (hit),
      .underflow    (underflow),
      .overflow     (overflow),
      .saturated    (saturated),
      .tainted      (tainted),
      .no_start     (no_start),
      .clearing     (clearing),
      .clear_done   (clear_done),
      .busy         (bin_busy)
  );

  // Count every stop's result. The lost count is registered first, because the
  // loss popcount and the counter add do not fit one clock together, and the
  // bank stays busy until it has landed.
  always @(posedge clk) begin
    if (!rst_n || clear_start) begin
      lost_increment_reg <= 6'd0;
    end else begin
      lost_increment_reg <= {1'b0, lost_step} + {5'd0, tainted};
    end
  end

  assign lost_increment = lost_increment_reg;

  hl_hst_counter u_hits (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_start),
      .increment(hit),
      .value    (counters[`HL_HB_HITS*COUNTER_WIDTH+:COUNTER_WIDTH])
  );

  hl_hst_counter u_underflow (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_start),
      .increment(underflow),
      .value    (counters[`HL_HB_UNDERFLOW*COUNTER_WIDTH+:COUNTER_WIDTH])
  );

  hl_hst_counter u_overflow (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_start),
      .increment(overflow),
      .value    (counters[`HL_HB_OVERFLOW*COUNTER_WIDTH+:COUNTER_WIDTH])
  );

  hl_hst_counter u_saturated (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_start),
      .increment(saturated),
      .value    (counters[`HL_HB_SATURATED*COUNTER_WIDTH+:COUNTER_WIDTH])
  );

  hl_hst_counter #(
      .STEP_WIDTH(6)
  ) u_lost (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_start),
      .increment(lost_increment),
      .value    (counters[`HL_HB_LOST*COUNTER_WIDTH+:COUNTER_WIDTH])
  );

  hl_hst_counter u_no_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_start),
      .increment(no_start),
      .value    (counters[`HL_HB_NO_START*COUNTER_WIDTH+:COUNTER_WIDTH])
  );

  // Report the work left after the close, and its end
  assign work_left = active || !pair_empty || bin_busy || (|lost_increment_reg);
  assign busy = !running && work_left;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= busy;
    end
  end

  assign idle_event = busy_reg && !busy;

endmodule
