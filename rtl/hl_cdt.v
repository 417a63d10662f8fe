// Code-density and offset calibration

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt #(
    parameter integer CHANNELS = 16
) (
    input clk,
    input rst_n,

    // Unit register port
    input                                 unit_request,
    input                                 unit_write,
    input  [    `HL_AXIL_ADDR_WIDTH-1:0]  unit_address,
    input  [    `HL_AXIL_DATA_WIDTH-1:0]  unit_write_data,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0]    unit_write_strobe,
    output                                unit_done,
    output [    `HL_AXIL_DATA_WIDTH-1:0]  unit_read_data,
    output                                unit_error,
    input                                 soft_reset,
    input                                 table_reset,
    output                                reset_busy,
    output                                done_event,
    output                                timeout_event,
    output                                error_event,

    // Channels. The hits of sample k arrive in cycle k + HL_CAP_LATENCY, and a
    // tag of capture cycle j in cycle j + 17.
    input  [                     CHANNELS-1:0] channel_enabled,
    input  [    CHANNELS*`HL_OFFSET_WIDTH-1:0] active_offset,
    output [                     CHANNELS-1:0] cal_enable,
    output                                     cal_falling,
    input  [           CHANNELS*`HL_LINES-1:0] cal_hit_valid,
    input  [CHANNELS*`HL_LINES*`HL_CODE_WIDTH-1:0] cal_hit_code,
    input  [                     CHANNELS-1:0] host_cal_select,
    output [                     CHANNELS-1:0] cal_select,
    output [                     CHANNELS-1:0] cal_source,
    input  [                     CHANNELS-1:0] cal_tag_valid,
    input  [                     CHANNELS-1:0] cal_tag_falling,
    input  [      CHANNELS*`HL_TIME_WIDTH-1:0] cal_tag_time,

    // Table port from the register block
    input  [         CHANNELS-1:0] host_table_write_valid,
    input  [         CHANNELS-1:0] host_window_write_valid,
    output [         CHANNELS-1:0] host_table_write_ready,
    input  [                  1:0] host_table_write_line,
    input  [  `HL_CODE_WIDTH-1:0]  host_table_write_code,
    input  [ `HL_TABLE_WIDTH-1:0]  host_table_write_value,
    input  [  `HL_CODE_WIDTH-1:0]  host_window_write_window,
    input  [ `HL_GUARD_WIDTH-1:0]  host_window_write_guard,
    input  [         CHANNELS-1:0] host_table_swap,

    // Table port to the channels
    output [         CHANNELS-1:0] table_write_valid,
    output [         CHANNELS-1:0] window_write_valid,
    input  [         CHANNELS-1:0] table_write_ready,
    output [                  1:0] table_write_line,
    output [  `HL_CODE_WIDTH-1:0]  table_write_code,
    output [ `HL_TABLE_WIDTH-1:0]  table_write_value,
    output [  `HL_CODE_WIDTH-1:0]  window_write_window,
    output [ `HL_GUARD_WIDTH-1:0]  window_write_guard,
    output [         CHANNELS-1:0] table_swap,
    input  [         CHANNELS-1:0] table_busy,
    input  [         CHANNELS-1:0] active_version,

    // Proposed offsets
    output                                 offset_load,
    output [                  CHANNELS-1:0] offset_load_mask,
    output [ CHANNELS*`HL_OFFSET_WIDTH-1:0] proposed_offset
);

  localparam integer LINES = `HL_LINES;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer CODE_WIDTH = `HL_CODE_WIDTH;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer BIN_WIDTH = `HL_CDT_BIN_WIDTH;
  localparam integer ADDR_WIDTH = `HL_CDT_BIN_ADDR_WIDTH;
  localparam integer K_WIDTH = `HL_CDT_K_WIDTH;
  localparam integer M_WIDTH = `HL_CDT_M_WIDTH;
  localparam integer SETTLE_WIDTH = `HL_CDT_SETTLE_WIDTH;
  localparam integer LIMIT_WIDTH = `HL_CDT_LIMIT_WIDTH;
  localparam integer RAW_WIDTH = `HL_CDT_RAW_WIDTH;

  // Control
  wire                          stop_now;
  wire                          take_settings;
  wire [           K_WIDTH-1:0] config_k;
  wire                          run_falling;
  wire                          run_source;
  wire [           K_WIDTH-1:0] run_k;
  wire [   `HL_GUARD_WIDTH-1:0] run_guard;
  wire [      SETTLE_WIDTH-1:0] run_settle;
  wire [       LIMIT_WIDTH-1:0] run_limit;
  wire [     CHANNEL_WIDTH-1:0] run_reference;
  wire [           M_WIDTH-1:0] run_m;
  wire [     CHANNEL_WIDTH-1:0] run_channel;
  wire [          CHANNELS-1:0] run_mask;
  wire                          enter_count;
  wire                          counting;
  wire                          clearing;
  wire [        ADDR_WIDTH-1:0] clear_code;
  wire                          clear_write;
  wire                          build_start;
  wire                          swapping;
  wire                          own_swap;
  wire                          host_waiting;
  wire                          enter_offset;
  wire                          offset_running;

  // Hit counting
  wire [       LIMIT_WIDTH-1:0] elapsed;
  wire [   LINES*BIN_WIDTH-1:0] line_count;
  wire [             LINES-1:0] line_done;
  wire                          histogram_busy;
  wire                          count_pending;
  wire [             LINES-1:0] walk_read;
  wire [        ADDR_WIDTH-1:0] walk_code;
  wire [   LINES*BIN_WIDTH-1:0] walk_data;

  // Table port
  reg                           own_port_reg;
  reg                           swap_hold_reg;
  wire                          build_table_valid;
  wire                          build_window_valid;
  wire [                   1:0] build_line;
  wire [        CODE_WIDTH-1:0] build_code;
  wire [   `HL_TABLE_WIDTH-1:0] build_value;
  wire [        CODE_WIDTH-1:0] build_window;
  wire [   `HL_GUARD_WIDTH-1:0] build_guard;
  wire                          build_finished;
  wire                          own_ready;
  wire                          swap_release;

  // Offsets
  wire                          offset_finished;
  wire                          offset_timed_out;
  wire [          CHANNELS-1:0] offset_missing;
  wire [          CHANNELS-1:0] offset_failed;
  wire                          offset_fail_event;
  wire [        DATA_WIDTH-1:0] offset_close_count;
  wire [          CHANNELS-1:0] offset_mask;
  wire [CHANNELS*RAW_WIDTH-1:0] tag_raw_time;

  genvar channel;

  // Decode registers and sequence the runs
  hl_cdt_control #(
      .CHANNELS(CHANNELS)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_n),
      .unit_request      (unit_request),
      .unit_write        (unit_write),
      .unit_address      (unit_address),
      .unit_write_data   (unit_write_data),
      .unit_write_strobe (unit_write_strobe),
      .unit_done         (unit_done),
      .unit_read_data    (unit_read_data),
      .unit_error        (unit_error),
      .soft_reset        (soft_reset),
      .table_reset       (table_reset),
      .reset_busy        (reset_busy),
      .done_event        (done_event),
      .timeout_event     (timeout_event),
      .offset_load       (offset_load),
      .stop_now          (stop_now),
      .take_settings     (take_settings),
      .config_k          (config_k),
      .run_falling       (run_falling),
      .run_source        (run_source),
      .run_k             (run_k),
      .run_guard         (run_guard),
      .run_settle        (run_settle),
      .run_limit         (run_limit),
      .run_reference     (run_reference),
      .run_m             (run_m),
      .run_channel       (run_channel),
      .run_mask          (run_mask),
      .channel_enabled   (channel_enabled),
      .cal_enable        (cal_enable),
      .host_cal_select   (host_cal_select),
      .cal_select        (cal_select),
      .enter_count       (enter_count),
      .counting          (counting),
      .clearing          (clearing),
      .clear_code        (clear_code),
      .clear_write       (clear_write),
      .elapsed           (elapsed),
      .line_count        (line_count),
      .line_done         (line_done),
      .histogram_busy    (histogram_busy),
      .count_pending     (count_pending),
      .build_start       (build_start),
      .build_finished    (build_finished),
      .swapping          (swapping),
      .own_swap          (own_swap),
      .own_port          (own_port_reg),
      .host_waiting      (host_waiting),
      .table_busy        (table_busy),
      .enter_offset      (enter_offset),
      .offset_running    (offset_running),
      .offset_finished   (offset_finished),
      .offset_timed_out  (offset_timed_out),
      .offset_missing    (offset_missing),
      .offset_failed     (offset_failed),
      .offset_fail_event (offset_fail_event),
      .offset_close_count(offset_close_count),
      .offset_mask       (offset_mask),
      .proposed_offset   (proposed_offset)
  );

  // Count the hits of the run into the histograms
  hl_cdt_count #(
      .CHANNELS(CHANNELS)
  ) u_count (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (stop_now),
      .start         (enter_count),
      .counting      (counting),
      .run_channel   (run_channel),
      .run_source    (run_source),
      .run_settle    (run_settle),
      .run_limit     (run_limit),
      .take_settings (take_settings),
      .k             (config_k),
      .cal_select    (cal_select),
      .cal_hit_valid (cal_hit_valid),
      .cal_hit_code  (cal_hit_code),
      .clearing      (clearing),
      .clear_code    (clear_code),
      .clear_write   (clear_write),
      .walk_read     (walk_read),
      .walk_code     (walk_code),
      .walk_data     (walk_data),
      .elapsed       (elapsed),
      .line_count    (line_count),
      .line_done     (line_done),
      .histogram_busy(histogram_busy),
      .count_pending (count_pending)
  );

  // Build the tables and windows
  hl_cdt_build u_build (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (stop_now),
      .start       (build_start),
      .k           (run_k),
      .guard       (run_guard),
      .walk_read   (walk_read),
      .walk_code   (walk_code),
      .walk_data   (walk_data),
      .table_valid (build_table_valid),
      .window_valid(build_window_valid),
      .write_ready (own_ready),
      .write_line  (build_line),
      .write_code  (build_code),
      .write_value (build_value),
      .write_window(build_window),
      .write_guard (build_guard),
      .finished    (build_finished)
  );

  // Own the table port from the first write to the swap
  always @(posedge clk) begin
    if (!rst_n || stop_now) begin
      own_port_reg <= 1'b0;
    end else if (build_start) begin
      own_port_reg <= 1'b1;
    end else if (swapping) begin
      own_port_reg <= 1'b0;
    end
  end

  // Keep the parity of the host swaps of the channel being written. A stop
  // drops them with the calibration swap, before run_mask falls back to
  // channel 0.
  always @(posedge clk) begin
    if (!rst_n || stop_now || !own_port_reg) begin
      swap_hold_reg <= 1'b0;
    end else begin
      swap_hold_reg <= swap_hold_reg ^ (|(host_table_swap & run_mask));
    end
  end

  assign host_waiting = |{host_table_write_valid, host_window_write_valid};
  assign swap_release = swap_hold_reg && !own_port_reg;
  assign own_ready = |(table_write_ready & run_mask);

  assign table_write_valid = own_port_reg ? (run_mask & {CHANNELS{build_table_valid}}) : host_table_write_valid;
  assign window_write_valid = own_port_reg ? (run_mask & {CHANNELS{build_window_valid}}) : host_window_write_valid;
  assign host_table_write_ready = own_port_reg ? {CHANNELS{1'b0}} : table_write_ready;
  assign table_write_line = own_port_reg ? build_line : host_table_write_line;
  assign table_write_code = own_port_reg ? build_code : host_table_write_code;
  assign table_write_value = own_port_reg ? build_value : host_table_write_value;
  assign window_write_window = own_port_reg ? build_window : host_window_write_window;
  assign window_write_guard = own_port_reg ? build_guard : host_window_write_guard;

  // Pass the held parity on in the clock after the calibration swap. A new
  // host swap of the channel in that clock cancels it rather than merging.
  assign table_swap = (host_table_swap & ~(run_mask & {CHANNELS{own_port_reg}}))
                      ^ (run_mask & {CHANNELS{own_swap || swap_release}});

  // Pair channel tags with the reference on raw time
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_raw
      assign tag_raw_time[channel*RAW_WIDTH+:RAW_WIDTH] = cal_tag_time[channel*TIME_WIDTH+:RAW_WIDTH];
    end
  endgenerate

  hl_cdt_offset #(
      .CHANNELS(CHANNELS)
  ) u_offset (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (enter_offset),
      .run              (offset_running),
      .reference_channel(run_reference),
      .m                (run_m),
      .falling          (run_falling),
      .settle           (run_settle),
      .limit            (run_limit),
      .channel_enabled  (channel_enabled),
      .active_offset    (active_offset),
      .cal_tag_valid    (cal_tag_valid),
      .cal_tag_falling  (cal_tag_falling),
      .cal_tag_time     (tag_raw_time),
      .finished         (offset_finished),
      .timed_out        (offset_timed_out),
      .missing          (offset_missing),
      .failed           (offset_failed),
      .fail_event       (offset_fail_event),
      .close_count      (offset_close_count),
      .proposal_mask    (offset_mask),
      .proposed_offset  (proposed_offset)
  );

  assign error_event = offset_fail_event;
  assign cal_falling = run_falling;
  assign cal_source = cal_select;
  assign offset_load_mask = offset_mask;

  // The active version is for the bound checker
  wire unused_inputs = ^{cal_tag_time, active_version};

endmodule
