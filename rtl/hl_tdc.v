// Handloom-TDC top level

`include "hl_defs.vh"

module hl_tdc #(
    parameter integer CHANNELS    = 16,
    parameter integer HAS_HST     = 1,
    parameter integer HAS_WND     = 1,
    parameter integer HST_BANKS   = 4,
    parameter integer QUEUE_DEPTH = 1024
) (
    input clk,
    input rst_n,

    input  [CHANNELS*`HL_LINES*`HL_TAPS-1:0] tap_data,
    output [                   CHANNELS-1:0] cal_select,
    output                                   irq,

    // AXI4-Lite subordinate
    input                              s_axil_awvalid,
    output                             s_axil_awready,
    input  [  `HL_AXIL_ADDR_WIDTH-1:0] s_axil_awaddr,
    input  [                      2:0] s_axil_awprot,
    input                              s_axil_wvalid,
    output                             s_axil_wready,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] s_axil_wdata,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0] s_axil_wstrb,
    output                             s_axil_bvalid,
    input                              s_axil_bready,
    output [                      1:0] s_axil_bresp,
    input                              s_axil_arvalid,
    output                             s_axil_arready,
    input  [  `HL_AXIL_ADDR_WIDTH-1:0] s_axil_araddr,
    input  [                      2:0] s_axil_arprot,
    output                             s_axil_rvalid,
    input                              s_axil_rready,
    output [  `HL_AXIL_DATA_WIDTH-1:0] s_axil_rdata,
    output [                      1:0] s_axil_rresp,

    // AXI4 manager, write channels
    output                           m_axi_awvalid,
    input                            m_axi_awready,
    output [   `HL_AXI_ID_WIDTH-1:0] m_axi_awid,
    output [ `HL_AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output [                    7:0] m_axi_awlen,
    output [                    2:0] m_axi_awsize,
    output [                    1:0] m_axi_awburst,
    output                           m_axi_awlock,
    output [                    3:0] m_axi_awcache,
    output [                    2:0] m_axi_awprot,
    output [                    3:0] m_axi_awqos,
    output                           m_axi_wvalid,
    input                            m_axi_wready,
    output [ `HL_AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output [ `HL_AXI_STRB_WIDTH-1:0] m_axi_wstrb,
    output                           m_axi_wlast,
    input                            m_axi_bvalid,
    output                           m_axi_bready,
    input  [   `HL_AXI_ID_WIDTH-1:0] m_axi_bid,
    input  [                    1:0] m_axi_bresp
);

  localparam integer CTRL_WIDTH = 16;
  localparam integer TAP_WIDTH = `HL_LINES * `HL_TAPS;
  localparam integer MREC = `HL_MREC_WIDTH;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1;
  localparam integer SOURCES = CHANNELS + 1;
  localparam [`HL_SOURCE_WIDTH-1:0] ROLLOVER_SOURCE = `HL_SOURCE_ROLLOVER;
  localparam integer ROLLOVER = {{(32 - `HL_SOURCE_WIDTH) {1'b0}}, ROLLOVER_SOURCE};

  // Register block to the channels
  wire                                       apply_token;
  wire [                CHANNELS*CTRL_WIDTH-1:0] pending_ctrl;
  wire [          CHANNELS*`HL_OFFSET_WIDTH-1:0] pending_offset;
  wire [       CHANNELS*`HL_DEAD_TIME_WIDTH-1:0] pending_dead_time;
  wire [        CHANNELS*`HL_DIVIDER_WIDTH-1:0] pending_divider;
  wire                                       flush;
  wire                                       table_reset;
  wire [                           CHANNELS-1:0] host_table_write_valid;
  wire [                           CHANNELS-1:0] host_window_write_valid;
  wire [                           CHANNELS-1:0] host_table_write_ready;
  wire [                                    1:0] host_table_write_line;
  wire [                    `HL_CODE_WIDTH-1:0] host_table_write_code;
  wire [                   `HL_TABLE_WIDTH-1:0] host_table_write_value;
  wire [                    `HL_CODE_WIDTH-1:0] host_window_write_window;
  wire [                   `HL_GUARD_WIDTH-1:0] host_window_write_guard;
  wire [                           CHANNELS-1:0] host_table_swap;
  wire [                           CHANNELS-1:0] host_cal_select;

  // Calibration to the channels' table ports
  wire [                           CHANNELS-1:0] table_write_valid;
  wire [                           CHANNELS-1:0] window_write_valid;
  wire [                                    1:0] table_write_line;
  wire [                    `HL_CODE_WIDTH-1:0] table_write_code;
  wire [                   `HL_TABLE_WIDTH-1:0] table_write_value;
  wire [                    `HL_CODE_WIDTH-1:0] window_write_window;
  wire [                   `HL_GUARD_WIDTH-1:0] window_write_guard;
  wire [                           CHANNELS-1:0] table_swap;
  wire [           `HL_COUNTER_SELECT_WIDTH-1:0] counter_select;

  // Channels to the register block
  wire [                           CHANNELS-1:0] token_out;
  wire [                           CHANNELS-1:0] offset_error;
  wire [                           CHANNELS-1:0] table_write_ready;
  wire [                           CHANNELS-1:0] table_ready;
  wire [                           CHANNELS-1:0] table_busy;
  wire [                           CHANNELS-1:0] active_version;
  wire [                           CHANNELS-1:0] channel_idle;
  wire [                           CHANNELS-1:0] queue_empty;
  wire [                           CHANNELS-1:0] loss_pending;
  wire [                           CHANNELS-1:0] loss_event;
  wire [                           CHANNELS-1:0] miss_event;
  wire [                 CHANNELS*LEVEL_WIDTH-1:0] queue_level;
  wire [          CHANNELS*`HL_COUNTER_WIDTH-1:0] counter_value;
  wire [                           CHANNELS-1:0] gate_levels;

  // Analysis lanes and bus
  wire [                           CHANNELS-1:0] lane_valid;
  wire [                           CHANNELS-1:0] lane_falling;
  wire [                 CHANNELS*TIME_WIDTH-1:0] lane_time;
  wire [          CHANNELS*`HL_OFFSET_WIDTH-1:0] active_offset;
  wire [                           CHANNELS-1:0] bus_valid;
  wire [                           CHANNELS-1:0] bus_falling;
  wire [                 CHANNELS*TIME_WIDTH-1:0] bus_time;
  wire [                        TIME_WIDTH-1:0] bus_horizon;

  // Calibration hits, tags and source selection
  wire [                 CHANNELS*`HL_LINES-1:0] cal_hit_valid;
  wire [  CHANNELS*`HL_LINES*`HL_CODE_WIDTH-1:0] cal_hit_code;
  wire [                           CHANNELS-1:0] cal_enable;
  wire                                       cal_falling;
  wire [                           CHANNELS-1:0] cal_source;
  wire [                           CHANNELS-1:0] cal_tag_valid;
  wire [                           CHANNELS-1:0] cal_tag_falling;
  wire [                 CHANNELS*TIME_WIDTH-1:0] cal_tag_time;
  wire [                           CHANNELS-1:0] channel_enabled;
  wire                                       offset_load;
  wire [                           CHANNELS-1:0] offset_load_mask;
  wire [          CHANNELS*`HL_OFFSET_WIDTH-1:0] proposed_offset;

  // Unit register port, resets and interrupt causes
  wire [                         `HL_UNITS-1:0] unit_request;
  wire                                       unit_write;
  wire [               `HL_AXIL_ADDR_WIDTH-1:0] unit_address;
  wire [               `HL_AXIL_DATA_WIDTH-1:0] unit_write_data;
  wire [             `HL_AXIL_DATA_WIDTH/8-1:0] unit_write_strobe;
  wire [                         `HL_UNITS-1:0] unit_done;
  wire [     `HL_UNITS*`HL_AXIL_DATA_WIDTH-1:0] unit_read_data;
  wire [                         `HL_UNITS-1:0] unit_error;
  wire [                         `HL_UNITS-1:0] unit_reset_busy;
  wire                                       cal_soft_reset;
  wire                                       analysis_soft_reset;
  wire                                       cal_done_event;
  wire                                       cal_timeout_event;
  wire                                       cal_error_event;
  wire                                       measure_event;
  wire                                       histogram_event;
  wire                                       wander_event;

  // Counter load guard
  wire                                       lane_idle;
  wire                                       measure_idle;
  wire                                       histogram_idle;
  wire                                       wander_idle;
  wire                                       analysis_idle;

  // Coarse counter
  wire                                       load_valid;
  wire [                  `HL_COARSE_WIDTH-1:0] load_value;
  wire [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count;
  wire [                        TIME_WIDTH-1:0] wm_base;
  wire [                  `HL_COARSE_WIDTH-1:0] coarse_count;
  wire [                   `HL_EPOCH_WIDTH-1:0] epoch;
  wire                                       rollover_event;

  // Merge inputs and output
  wire [                            SOURCES-1:0] merge_valid;
  wire [                            SOURCES-1:0] merge_ready;
  wire [                       SOURCES*MREC-1:0] merge_record;
  wire [                 SOURCES*TIME_WIDTH-1:0] merge_watermark;
  wire                                       merged_valid;
  wire                                       merged_ready;
  wire [                              MREC-1:0] merged_record;
  wire                                       merge_empty;

  // Stream writer settings and state
  wire                                       dma_enable;
  wire                                       dma_flush;
  wire [                `HL_AXI_ADDR_WIDTH-1:0] ring_base;
  wire [                                    4:0] ring_size;
  wire [                 `HL_POINTER_WIDTH-1:0] ring_tail;
  wire [                 `HL_POINTER_WIDTH-1:0] irq_threshold;
  wire [                 `HL_POINTER_WIDTH-1:0] irq_timer;
  wire [                 `HL_POINTER_WIDTH-1:0] flush_timeout;
  wire                                       stream_compress;
  wire                                       dma_soft_reset;
  wire                                       dma_soft_reset_done;
  wire [                 `HL_POINTER_WIDTH-1:0] ring_head;
  wire                                       dma_running;
  wire                                       dma_stopped;
  wire [                                    1:0] dma_error_response;
  wire                                       dma_outstanding_none;
  wire                                       dma_empty;
  wire [                `HL_AXI_ADDR_WIDTH-1:0] dma_error_address;
  wire                                       dma_threshold_event;
  wire                                       dma_timer_event;
  wire                                       dma_error_event;

  hl_reg #(
      .CHANNELS         (CHANNELS),
      .HAS_HST          (HAS_HST),
      .HAS_WND          (HAS_WND),
      .HST_BANKS        (HST_BANKS),
      .QUEUE_LEVEL_WIDTH(LEVEL_WIDTH)
  ) u_reg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .apply_token         (apply_token),
      .pending_ctrl        (pending_ctrl),
      .pending_offset      (pending_offset),
      .pending_dead_time   (pending_dead_time),
      .pending_divider     (pending_divider),
      .token_out           (token_out),
      .offset_error        (offset_error),
      .flush               (flush),
      .cal_select          (host_cal_select),
      .channel_idle        (channel_idle),
      .active_version      (active_version),
      .table_ready         (table_ready),
      .queue_empty         (queue_empty),
      .loss_pending        (loss_pending),
      .queue_level         (queue_level),
      .loss_event          (loss_event),
      .miss_event          (miss_event),
      .counter_select      (counter_select),
      .counter_value       (counter_value),
      .table_reset         (table_reset),
      .table_write_valid   (host_table_write_valid),
      .window_write_valid  (host_window_write_valid),
      .table_write_ready   (host_table_write_ready),
      .table_write_line    (host_table_write_line),
      .table_write_code    (host_table_write_code),
      .table_write_value   (host_table_write_value),
      .window_write_window (host_window_write_window),
      .window_write_guard  (host_window_write_guard),
      .table_swap          (host_table_swap),
      .table_busy          (table_busy),
      .load_valid          (load_valid),
      .load_value          (load_value),
      .coarse_count        (coarse_count),
      .epoch               (epoch),
      .rollover_event      (rollover_event),
      .merge_empty         (merge_empty),
      .analysis_idle       (analysis_idle),
      .dma_enable          (dma_enable),
      .dma_flush           (dma_flush),
      .ring_base           (ring_base),
      .ring_size           (ring_size),
      .ring_tail           (ring_tail),
      .irq_threshold       (irq_threshold),
      .irq_timer           (irq_timer),
      .flush_timeout       (flush_timeout),
      .stream_compress     (stream_compress),
      .dma_soft_reset      (dma_soft_reset),
      .dma_soft_reset_done (dma_soft_reset_done),
      .ring_head           (ring_head),
      .dma_running         (dma_running),
      .dma_stopped         (dma_stopped),
      .dma_error_response  (dma_error_response),
      .dma_outstanding_none(dma_outstanding_none),
      .dma_empty           (dma_empty),
      .dma_error_address   (dma_error_address),
      .dma_threshold_event (dma_threshold_event),
      .dma_timer_event     (dma_timer_event),
      .dma_error_event     (dma_error_event),
      .unit_request        (unit_request),
      .unit_write          (unit_write),
      .unit_address        (unit_address),
      .unit_write_data     (unit_write_data),
      .unit_write_strobe   (unit_write_strobe),
      .unit_done           (unit_done),
      .unit_read_data      (unit_read_data),
      .unit_error          (unit_error),
      .cal_soft_reset      (cal_soft_reset),
      .analysis_soft_reset (analysis_soft_reset),
      .unit_reset_busy     (unit_reset_busy),
      .cal_done_event      (cal_done_event),
      .cal_timeout_event   (cal_timeout_event),
      .cal_error_event     (cal_error_event),
      .measure_event       (measure_event),
      .histogram_event     (histogram_event),
      .wander_event        (wander_event),
      .offset_load         (offset_load),
      .offset_load_mask    (offset_load_mask),
      .proposed_offset     (proposed_offset)
  );

  hl_crs u_crs (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_valid        (load_valid),
      .load_value        (load_value),
      .choice_count      (choice_count),
      .wm_base           (wm_base),
      .coarse_count      (coarse_count),
      .epoch             (epoch),
      .rollover_valid    (merge_valid[ROLLOVER]),
      .rollover_ready    (merge_ready[ROLLOVER]),
      .rollover_record   (merge_record[ROLLOVER*MREC+:MREC]),
      .rollover_watermark(merge_watermark[ROLLOVER*TIME_WIDTH+:TIME_WIDTH]),
      .rollover_event    (rollover_event)
  );

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel

      // Channel c is merge source c + 1
      localparam integer SOURCE = channel + 1;

      hl_channel #(
          .CHANNEL          (channel),
          .CHANNELS         (CHANNELS),
          .QUEUE_DEPTH      (QUEUE_DEPTH),
          .QUEUE_LEVEL_WIDTH(LEVEL_WIDTH)
      ) u_channel (
          .clk                (clk),
          .rst_n              (rst_n),
          .flush              (flush),
          .count_load         (load_valid),
          .tap_data           (tap_data[channel*TAP_WIDTH+:TAP_WIDTH]),
          .apply_token        (apply_token),
          .pending_ctrl       (pending_ctrl[channel*CTRL_WIDTH+:CTRL_WIDTH]),
          .pending_offset     (pending_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .pending_dead_time  (pending_dead_time[channel*`HL_DEAD_TIME_WIDTH+:`HL_DEAD_TIME_WIDTH]),
          .pending_divider    (pending_divider[channel*`HL_DIVIDER_WIDTH+:`HL_DIVIDER_WIDTH]),
          .token_out          (token_out[channel]),
          .offset_error       (offset_error[channel]),
          .cal_enable         (cal_enable[channel]),
          .cal_falling        (cal_falling),
          .cal_source         (cal_source[channel]),
          .cal_tag_valid      (cal_tag_valid[channel]),
          .cal_tag_falling    (cal_tag_falling[channel]),
          .cal_tag_time       (cal_tag_time[channel*TIME_WIDTH+:TIME_WIDTH]),
          .active_offset      (active_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .channel_enabled    (channel_enabled[channel]),
          .table_reset        (table_reset),
          .table_write_valid  (table_write_valid[channel]),
          .window_write_valid (window_write_valid[channel]),
          .table_write_ready  (table_write_ready[channel]),
          .table_write_line   (table_write_line),
          .table_write_code   (table_write_code),
          .table_write_value  (table_write_value),
          .window_write_window(window_write_window),
          .window_write_guard (window_write_guard),
          .table_swap         (table_swap[channel]),
          .table_ready        (table_ready[channel]),
          .table_busy         (table_busy[channel]),
          .active_version     (active_version[channel]),
          .choice_count       (choice_count),
          .wm_base            (wm_base),
          .gate_levels        (gate_levels),
          .gate_level         (gate_levels[channel]),
          .queue_valid        (merge_valid[SOURCE]),
          .queue_ready        (merge_ready[SOURCE]),
          .queue_record       (merge_record[SOURCE*MREC+:MREC]),
          .queue_watermark    (merge_watermark[SOURCE*TIME_WIDTH+:TIME_WIDTH]),
          .lane_valid         (lane_valid[channel]),
          .lane_falling       (lane_falling[channel]),
          .lane_time          (lane_time[channel*TIME_WIDTH+:TIME_WIDTH]),
          .cal_hit_valid      (cal_hit_valid[channel*`HL_LINES+:`HL_LINES]),
          .cal_hit_code       (cal_hit_code[channel*`HL_LINES*`HL_CODE_WIDTH+:`HL_LINES*`HL_CODE_WIDTH]),
          .counter_select     (counter_select),
          .counter_value      (counter_value[channel*`HL_COUNTER_WIDTH+:`HL_COUNTER_WIDTH]),
          .queue_level        (queue_level[channel*LEVEL_WIDTH+:LEVEL_WIDTH]),
          .queue_empty        (queue_empty[channel]),
          .loss_pending       (loss_pending[channel]),
          .loss_event         (loss_event[channel]),
          .miss_event         (miss_event[channel]),
          .channel_idle       (channel_idle[channel])
      );

    end
  endgenerate

  hl_mrg #(
      .CHANNELS(CHANNELS)
  ) u_mrg (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (merge_valid),
      .in_ready    (merge_ready),
      .in_record   (merge_record),
      .in_watermark(merge_watermark),
      .out_valid   (merged_valid),
      .out_ready   (merged_ready),
      .out_record  (merged_record),
      .empty       (merge_empty)
  );

  hl_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (merged_valid),
      .in_ready        (merged_ready),
      .in_record       (merged_record),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .enable          (dma_enable),
      .flush           (dma_flush),
      .compress        (stream_compress),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_tail       (ring_tail),
      .irq_threshold   (irq_threshold),
      .irq_timer       (irq_timer),
      .flush_timeout   (flush_timeout),
      .soft_reset      (dma_soft_reset),
      .soft_reset_done (dma_soft_reset_done),
      .ring_head       (ring_head),
      .running         (dma_running),
      .stopped         (dma_stopped),
      .error_response  (dma_error_response),
      .outstanding_none(dma_outstanding_none),
      .empty           (dma_empty),
      .error_address   (dma_error_address),
      .threshold_event (dma_threshold_event),
      .timer_event     (dma_timer_event),
      .error_event     (dma_error_event)
  );

  // Calibration
  hl_cdt #(
      .CHANNELS(CHANNELS)
  ) u_cdt (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .unit_request            (unit_request[`HL_UNIT_CDT]),
      .unit_write              (unit_write),
      .unit_address            (unit_address),
      .unit_write_data         (unit_write_data),
      .unit_write_strobe       (unit_write_strobe),
      .unit_done               (unit_done[`HL_UNIT_CDT]),
      .unit_read_data          (unit_read_data[`HL_UNIT_CDT*`HL_AXIL_DATA_WIDTH+:`HL_AXIL_DATA_WIDTH]),
      .unit_error              (unit_error[`HL_UNIT_CDT]),
      .soft_reset              (cal_soft_reset),
      .table_reset             (table_reset),
      .reset_busy              (unit_reset_busy[`HL_UNIT_CDT]),
      .done_event              (cal_done_event),
      .timeout_event           (cal_timeout_event),
      .error_event             (cal_error_event),
      .channel_enabled         (channel_enabled),
      .active_offset           (active_offset),
      .cal_enable              (cal_enable),
      .cal_falling             (cal_falling),
      .cal_hit_valid           (cal_hit_valid),
      .cal_hit_code            (cal_hit_code),
      .host_cal_select         (host_cal_select),
      .cal_select              (cal_select),
      .cal_source              (cal_source),
      .cal_tag_valid           (cal_tag_valid),
      .cal_tag_falling         (cal_tag_falling),
      .cal_tag_time            (cal_tag_time),
      .host_table_write_valid  (host_table_write_valid),
      .host_window_write_valid (host_window_write_valid),
      .host_table_write_ready  (host_table_write_ready),
      .host_table_write_line   (host_table_write_line),
      .host_table_write_code   (host_table_write_code),
      .host_table_write_value  (host_table_write_value),
      .host_window_write_window(host_window_write_window),
      .host_window_write_guard (host_window_write_guard),
      .host_table_swap         (host_table_swap),
      .table_write_valid       (table_write_valid),
      .window_write_valid      (window_write_valid),
      .table_write_ready       (table_write_ready),
      .table_write_line        (table_write_line),
      .table_write_code        (table_write_code),
      .table_write_value       (table_write_value),
      .window_write_window     (window_write_window),
      .window_write_guard      (window_write_guard),
      .table_swap              (table_swap),
      .table_busy              (table_busy),
      .active_version          (active_version),
      .offset_load             (offset_load),
      .offset_load_mask        (offset_load_mask),
      .proposed_offset         (proposed_offset)
  );

  // Analysis bus
  hl_lane #(
      .CHANNELS(CHANNELS)
  ) u_lane (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .lane_valid   (lane_valid),
      .lane_falling (lane_falling),
      .lane_time    (lane_time),
      .active_offset(active_offset),
      .wm_base      (wm_base),
      .bus_valid    (bus_valid),
      .bus_falling  (bus_falling),
      .bus_time     (bus_time),
      .bus_horizon  (bus_horizon),
      .idle         (lane_idle)
  );

  // Measurement contexts
  hl_msr #(
      .CHANNELS(CHANNELS)
  ) u_msr (
      .clk              (clk),
      .rst_n            (rst_n),
      .unit_request     (unit_request[`HL_UNIT_MSR]),
      .unit_write       (unit_write),
      .unit_address     (unit_address),
      .unit_write_data  (unit_write_data),
      .unit_write_strobe(unit_write_strobe),
      .unit_done        (unit_done[`HL_UNIT_MSR]),
      .unit_read_data   (unit_read_data[`HL_UNIT_MSR*`HL_AXIL_DATA_WIDTH+:`HL_AXIL_DATA_WIDTH]),
      .unit_error       (unit_error[`HL_UNIT_MSR]),
      .soft_reset       (analysis_soft_reset),
      .reset_busy       (unit_reset_busy[`HL_UNIT_MSR]),
      .irq_event        (measure_event),
      .idle             (measure_idle),
      .bus_valid        (bus_valid),
      .bus_falling      (bus_falling),
      .bus_time         (bus_time),
      .bus_horizon      (bus_horizon)
  );

  // Histograms and coincidences
  generate
    if (HAS_HST != 0) begin : g_hst
      hl_hst #(
          .CHANNELS (CHANNELS),
          .HST_BANKS(HST_BANKS)
      ) u_hst (
          .clk              (clk),
          .rst_n            (rst_n),
          .unit_request     (unit_request[`HL_UNIT_HST]),
          .unit_write       (unit_write),
          .unit_address     (unit_address),
          .unit_write_data  (unit_write_data),
          .unit_write_strobe(unit_write_strobe),
          .unit_done        (unit_done[`HL_UNIT_HST]),
          .unit_read_data   (unit_read_data[`HL_UNIT_HST*`HL_AXIL_DATA_WIDTH+:`HL_AXIL_DATA_WIDTH]),
          .unit_error       (unit_error[`HL_UNIT_HST]),
          .soft_reset       (analysis_soft_reset),
          .reset_busy       (unit_reset_busy[`HL_UNIT_HST]),
          .irq_event        (histogram_event),
          .idle             (histogram_idle),
          .bus_valid        (bus_valid),
          .bus_falling      (bus_falling),
          .bus_time         (bus_time),
          .bus_horizon      (bus_horizon)
      );
    end else begin : g_no_hst
      assign unit_done[`HL_UNIT_HST] = 1'b0;
      assign unit_read_data[`HL_UNIT_HST*`HL_AXIL_DATA_WIDTH+:`HL_AXIL_DATA_WIDTH] = {`HL_AXIL_DATA_WIDTH{1'b0}};
      assign unit_error[`HL_UNIT_HST] = 1'b0;
      assign unit_reset_busy[`HL_UNIT_HST] = 1'b0;
      assign histogram_event = 1'b0;
      assign histogram_idle = 1'b1;

      wire unused_request = unit_request[`HL_UNIT_HST];
    end
  endgenerate

  // Wander
  generate
    if (HAS_WND != 0) begin : g_wnd
      hl_wnd #(
          .CHANNELS(CHANNELS)
      ) u_wnd (
          .clk              (clk),
          .rst_n            (rst_n),
          .unit_request     (unit_request[`HL_UNIT_WND]),
          .unit_write       (unit_write),
          .unit_address     (unit_address),
          .unit_write_data  (unit_write_data),
          .unit_write_strobe(unit_write_strobe),
          .unit_done        (unit_done[`HL_UNIT_WND]),
          .unit_read_data   (unit_read_data[`HL_UNIT_WND*`HL_AXIL_DATA_WIDTH+:`HL_AXIL_DATA_WIDTH]),
          .unit_error       (unit_error[`HL_UNIT_WND]),
          .soft_reset       (analysis_soft_reset),
          .reset_busy       (unit_reset_busy[`HL_UNIT_WND]),
          .irq_event        (wander_event),
          .idle             (wander_idle),
          .bus_valid        (bus_valid),
          .bus_falling      (bus_falling),
          .bus_time         (bus_time),
          .bus_horizon      (bus_horizon),
          .coarse_count     (coarse_count)
      );
    end else begin : g_no_wnd
      assign unit_done[`HL_UNIT_WND] = 1'b0;
      assign unit_read_data[`HL_UNIT_WND*`HL_AXIL_DATA_WIDTH+:`HL_AXIL_DATA_WIDTH] = {`HL_AXIL_DATA_WIDTH{1'b0}};
      assign unit_error[`HL_UNIT_WND] = 1'b0;
      assign unit_reset_busy[`HL_UNIT_WND] = 1'b0;
      assign wander_event = 1'b0;
      assign wander_idle = 1'b1;

      wire unused_request = unit_request[`HL_UNIT_WND];
    end
  endgenerate

  // Each idle flag is registered in its unit, so the load guard adds one AND
  // to the load decision
  assign analysis_idle = lane_idle & measure_idle & histogram_idle & wander_idle;

endmodule
