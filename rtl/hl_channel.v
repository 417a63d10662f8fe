// Channel pipeline

`include "hl_defs.vh"

module hl_channel #(
    parameter integer CHANNEL = 0,
    parameter integer CHANNELS = 16,
    parameter integer QUEUE_DEPTH = 1024,
    parameter integer QUEUE_LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1
) (
    input clk,
    input rst_n,
    input flush,
    input count_load,

    // Taps
    input [`HL_LINES*`HL_TAPS-1:0] tap_data,

    // Settings
    input                          apply_token,
    input  [                 15:0] pending_ctrl,
    input  [ `HL_OFFSET_WIDTH-1:0] pending_offset,
    input  [`HL_DEAD_TIME_WIDTH-1:0] pending_dead_time,
    input  [`HL_DIVIDER_WIDTH-1:0] pending_divider,
    output                         token_out,
    output                         offset_error,
    input                          cal_enable,
    input                          cal_falling,
    input                          cal_source,

    // Tables
    input                         table_reset,
    input                         table_write_valid,
    input                         window_write_valid,
    output                        table_write_ready,
    input  [                 1:0] table_write_line,
    input  [  `HL_CODE_WIDTH-1:0] table_write_code,
    input  [ `HL_TABLE_WIDTH-1:0] table_write_value,
    input  [  `HL_CODE_WIDTH-1:0] window_write_window,
    input  [ `HL_GUARD_WIDTH-1:0] window_write_guard,
    input                         table_swap,
    output                        table_ready,
    output                        table_busy,
    output                        active_version,

    // Coarse count
    input [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
    input [                  `HL_TIME_WIDTH-1:0] wm_base,

    // Gate levels of every channel
    input  [CHANNELS-1:0] gate_levels,
    output                gate_level,

    // Queue to the merge
    output                      queue_valid,
    input                       queue_ready,
    output [`HL_MREC_WIDTH-1:0] queue_record,
    output [`HL_TIME_WIDTH-1:0] queue_watermark,

    // Analysis lane
    output                      lane_valid,
    output                      lane_falling,
    output [`HL_TIME_WIDTH-1:0] lane_time,

    // Calibration hits and tags
    output [             `HL_LINES-1:0] cal_hit_valid,
    output [`HL_LINES*`HL_CODE_WIDTH-1:0] cal_hit_code,
    output                              cal_tag_valid,
    output                              cal_tag_falling,
    output [      `HL_TIME_WIDTH-1:0]   cal_tag_time,
    output [    `HL_OFFSET_WIDTH-1:0]   active_offset,
    output                              channel_enabled,

    // Counters and status
    input  [`HL_COUNTER_SELECT_WIDTH-1:0] counter_select,
    output [      `HL_COUNTER_WIDTH-1:0] counter_value,
    output [       QUEUE_LEVEL_WIDTH-1:0] queue_level,
    output                               queue_empty,
    output                               loss_pending,
    output                               loss_event,
    output                               miss_event,
    output                               channel_idle
);

  // Capture to time computation
  wire                               edge_valid;
  wire                               edge_falling;
  wire                               edge_held;
  wire                               edge_version;
  wire [`HL_LINES*`HL_CODE_WIDTH-1:0] edge_code;
  wire [              `HL_LINES-1:0] edge_late;
  wire [            2*`HL_LINES-1:0] edge_source;
  wire                               edge_missing;
  wire                               capture_token;
  wire                               active_enable;
  wire [                        1:0] miss_count;
  wire                               capture_busy;

  // Time computation to the queue
  wire                               tag_valid;
  wire                               tag_falling;
  wire [         `HL_TIME_WIDTH-1:0] tag_time;
  wire                               tag_missing;
  wire                               time_token;
  wire [`HL_LINES*`HL_CODE_WIDTH-1:0] active_window;
  wire [`HL_LINES*`HL_GUARD_WIDTH-1:0] active_guard;
  wire                               time_busy;
  wire                               queue_busy;

  reg                                token_flight_reg;
  reg                                channel_idle_reg;
  wire                               channel_idle_now;

  hl_cap u_cap (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .tap_data      (tap_data),
      .apply_token   (apply_token),
      .pending_enable(pending_ctrl[`HL_CTRL_ENABLE]),
      .table_ready   (table_ready),
      .active_version(active_version),
      .active_window (active_window),
      .active_guard  (active_guard),
      .cal_enable    (cal_enable),
      .cal_falling   (cal_falling),
      .edge_valid    (edge_valid),
      .edge_falling  (edge_falling),
      .edge_held     (edge_held),
      .edge_version  (edge_version),
      .edge_code     (edge_code),
      .edge_late     (edge_late),
      .edge_source   (edge_source),
      .edge_missing  (edge_missing),
      .token_out     (capture_token),
      .active_enable (active_enable),
      .miss_count    (miss_count),
      .cal_hit_valid (cal_hit_valid),
      .cal_hit_code  (cal_hit_code),
      .busy          (capture_busy)
  );

  hl_fin u_fin (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .table_reset        (table_reset),
      .edge_valid         (edge_valid),
      .edge_falling       (edge_falling),
      .edge_held          (edge_held),
      .edge_version       (edge_version),
      .edge_code          (edge_code),
      .edge_late          (edge_late),
      .edge_source        (edge_source),
      .edge_missing       (edge_missing),
      .token_in           (capture_token),
      .choice_count       (choice_count),
      .pending_offset     (pending_offset),
      .channel_idle       (channel_idle_reg),
      .table_write_valid  (table_write_valid),
      .window_write_valid (window_write_valid),
      .table_write_ready  (table_write_ready),
      .table_write_line   (table_write_line),
      .table_write_code   (table_write_code),
      .table_write_value  (table_write_value),
      .window_write_window(window_write_window),
      .window_write_guard (window_write_guard),
      .table_swap         (table_swap),
      .tag_valid          (tag_valid),
      .tag_falling        (tag_falling),
      .tag_time           (tag_time),
      .tag_missing        (tag_missing),
      .token_out          (time_token),
      .offset_error       (offset_error),
      .active_offset      (active_offset),
      .active_version     (active_version),
      .active_window      (active_window),
      .active_guard       (active_guard),
      .table_ready        (table_ready),
      .table_busy         (table_busy),
      .busy               (time_busy)
  );

  hl_chq #(
      .CHANNEL    (CHANNEL),
      .CHANNELS   (CHANNELS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_chq (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .count_load       (count_load),
      .tag_valid        (tag_valid),
      .tag_falling      (tag_falling),
      .tag_time         (tag_time),
      .tag_missing      (tag_missing),
      .token_in         (time_token),
      .miss_count       (miss_count),
      .active_enable    (active_enable),
      .cal_source       (cal_source),
      .pending_ctrl     (pending_ctrl),
      .pending_dead_time(pending_dead_time),
      .pending_divider  (pending_divider),
      .active_offset    (active_offset),
      .wm_base          (wm_base),
      .gate_levels      (gate_levels),
      .gate_level       (gate_level),
      .queue_valid      (queue_valid),
      .queue_ready      (queue_ready),
      .queue_record     (queue_record),
      .queue_watermark  (queue_watermark),
      .lane_valid       (lane_valid),
      .lane_falling     (lane_falling),
      .lane_time        (lane_time),
      .cal_tag_valid    (cal_tag_valid),
      .cal_tag_falling  (cal_tag_falling),
      .cal_tag_time     (cal_tag_time),
      .counter_select   (counter_select),
      .counter_value    (counter_value),
      .queue_level      (queue_level),
      .queue_empty      (queue_empty),
      .loss_pending     (loss_pending),
      .loss_event       (loss_event),
      .miss_event       (miss_event),
      .token_out        (token_out),
      .busy             (queue_busy)
  );

  // Idle as the interface specification defines it
  assign channel_idle_now = ~active_enable & ~capture_busy & ~time_busy & ~queue_busy & queue_empty & ~loss_pending;

  // Hold the idle flag while an apply token is in flight. The busy flags
  // count the token itself, and hl_fin judges the offset by the channel state
  // at the apply, not by the token it is carrying.
  always @(posedge clk) begin
    if (!rst_n) begin
      token_flight_reg <= 1'b0;
      channel_idle_reg <= 1'b0;
    end else begin
      if (apply_token) begin
        token_flight_reg <= 1'b1;
      end else if (token_out || flush) begin
        token_flight_reg <= 1'b0;
      end
      if (!apply_token && !token_flight_reg) begin
        channel_idle_reg <= channel_idle_now;
      end
    end
  end

  assign channel_idle = channel_idle_reg;
  assign channel_enabled = active_enable;

endmodule
