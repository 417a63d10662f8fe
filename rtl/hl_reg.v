// Register block

`include "hl_defs.vh"

module hl_reg #(
    parameter integer CHANNELS  = 16,
    parameter integer HAS_HST   = 1,
    parameter integer HAS_WND   = 1,
    parameter integer HST_BANKS = 4,
    parameter integer QUEUE_LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1
) (
    input clk,
    input rst_n,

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

    output irq,

    // Channel settings and apply
    output                              apply_token,
    output [             CHANNELS*16-1:0] pending_ctrl,
    output [CHANNELS*`HL_OFFSET_WIDTH-1:0] pending_offset,
    output [CHANNELS*`HL_DEAD_TIME_WIDTH-1:0] pending_dead_time,
    output [CHANNELS*`HL_DIVIDER_WIDTH-1:0] pending_divider,
    input  [                CHANNELS-1:0] token_out,
    input  [                CHANNELS-1:0] offset_error,
    output                              flush,
    output [                CHANNELS-1:0] cal_select,

    // Channel status
    input [                     CHANNELS-1:0] channel_idle,
    input [                     CHANNELS-1:0] active_version,
    input [                     CHANNELS-1:0] table_ready,
    input [                     CHANNELS-1:0] queue_empty,
    input [                     CHANNELS-1:0] loss_pending,
    input [CHANNELS*QUEUE_LEVEL_WIDTH-1:0] queue_level,
    input [                     CHANNELS-1:0] loss_event,
    input [                     CHANNELS-1:0] miss_event,

    // Counter read bus
    output [     `HL_COUNTER_SELECT_WIDTH-1:0] counter_select,
    input  [CHANNELS*`HL_COUNTER_WIDTH-1:0] counter_value,

    // Table write port
    output                           table_reset,
    output [             CHANNELS-1:0] table_write_valid,
    output [             CHANNELS-1:0] window_write_valid,
    input  [             CHANNELS-1:0] table_write_ready,
    output [                     1:0] table_write_line,
    output [     `HL_CODE_WIDTH-1:0]  table_write_code,
    output [    `HL_TABLE_WIDTH-1:0]  table_write_value,
    output [     `HL_CODE_WIDTH-1:0]  window_write_window,
    output [    `HL_GUARD_WIDTH-1:0]  window_write_guard,
    output [             CHANNELS-1:0] table_swap,
    input  [             CHANNELS-1:0] table_busy,

    // Coarse counter
    output                        load_valid,
    output [`HL_COARSE_WIDTH-1:0] load_value,
    input  [`HL_COARSE_WIDTH-1:0] coarse_count,
    input  [ `HL_EPOCH_WIDTH-1:0] epoch,
    input                         rollover_event,

    // Merge and analysis units
    input merge_empty,
    input analysis_idle,

    // Stream writer
    output                           dma_enable,
    output                           dma_flush,
    output [ `HL_AXI_ADDR_WIDTH-1:0] ring_base,
    output [                    4:0] ring_size,
    output [`HL_POINTER_WIDTH-1:0]   ring_tail,
    output [                   31:0] irq_threshold,
    output [                   31:0] irq_timer,
    output [                   31:0] flush_timeout,
    output                           stream_compress,
    output                           dma_soft_reset,
    input                            dma_soft_reset_done,
    input  [`HL_POINTER_WIDTH-1:0]   ring_head,
    input                            dma_running,
    input                            dma_stopped,
    input  [                    1:0] dma_error_response,
    input                            dma_outstanding_none,
    input                            dma_empty,
    input  [ `HL_AXI_ADDR_WIDTH-1:0] dma_error_address,
    input                            dma_threshold_event,
    input                            dma_timer_event,
    input                            dma_error_event,

    // Unit register port
    output [                  `HL_UNITS-1:0] unit_request,
    output                                   unit_write,
    output [        `HL_AXIL_ADDR_WIDTH-1:0] unit_address,
    output [        `HL_AXIL_DATA_WIDTH-1:0] unit_write_data,
    output [      `HL_AXIL_DATA_WIDTH/8-1:0] unit_write_strobe,
    input  [                  `HL_UNITS-1:0] unit_done,
    input  [`HL_UNITS*`HL_AXIL_DATA_WIDTH-1:0] unit_read_data,
    input  [                  `HL_UNITS-1:0] unit_error,

    // Unit resets and interrupt causes
    output                 cal_soft_reset,
    output                 analysis_soft_reset,
    input  [`HL_UNITS-1:0] unit_reset_busy,
    input                  cal_done_event,
    input                  cal_timeout_event,
    input                  cal_error_event,
    input                  measure_event,
    input                  histogram_event,
    input                  wander_event,

    // Offsets proposed by calibration
    input                                 offset_load,
    input  [                CHANNELS-1:0] offset_load_mask,
    input  [CHANNELS*`HL_OFFSET_WIDTH-1:0] proposed_offset
);


  localparam integer ADDR_WIDTH = `HL_AXIL_ADDR_WIDTH;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CTRL_WIDTH = 16;
  localparam integer CHANNEL_SHIFT = $clog2(`HL_REG_CHANNEL_STRIDE);
  localparam integer CAUSES = `HL_IRQ_CAUSES;
  localparam integer COARSE_HIGH_WIDTH = `HL_COARSE_WIDTH - DATA_WIDTH;
  localparam integer RING_BASE_LSB = `HL_RING_LOG2_MIN;
  localparam integer RESET_BITS = `HL_RESET_ANALYSIS + 1;

  genvar channel;

  // Captured write and its decode
  wire                         write_execute;
  wire [       ADDR_WIDTH-1:0] write_word;
  wire [       DATA_WIDTH-1:0] write_data;
  wire [   DATA_WIDTH / 8-1:0] write_strobe;
  wire [       DATA_WIDTH-1:0] write_mask;
  wire [       DATA_WIDTH-1:0] write_bits;
  wire                         write_scratch;
  wire                         write_irq_status;
  wire                         write_irq_enable;
  wire                         write_load_low;
  wire                         write_load_high;
  wire                         write_cal_select;
  wire                         write_error;
  wire                         write_dma_ctrl;
  wire                         write_ring_base_low;
  wire                         write_ring_base_high;
  wire                         write_ring_size;
  wire                         write_ring_tail;
  wire                         write_irq_threshold;
  wire                         write_irq_timer;
  wire                         write_flush_timeout;
  wire                         write_stream_ctrl;
  wire                         stream_compress_written;
  wire                         write_table_select;
  wire                         write_table_data;
  wire                         write_window_data;
  wire                         write_table_swap;
  wire [         CHANNELS-1:0] channel_write_enable;

  // Commands
  wire                         apply_request;
  wire                         reset_request;
  wire                         reset_finished;
  wire                         reset_done;
  wire                         load_allowed;
  wire                         load_accepted;
  wire                         load_refused;
  wire                         table_target_valid;
  wire                         table_request;
  wire                         table_writing;
  wire                         table_taken;

  // Global settings
  wire [       DATA_WIDTH-1:0] scratch;
  wire [       DATA_WIDTH-1:0] load_low;
  wire [COARSE_HIGH_WIDTH-1:0] load_high;
  wire [DATA_WIDTH-1:RING_BASE_LSB] ring_base_low;
  wire [       DATA_WIDTH-1:0] ring_base_high;
  wire [           CAUSES-1:0] irq_status;
  wire [           CAUSES-1:0] irq_enable;
  wire [                  1:0] error;

  // Table selection and soft reset state
  wire [`HL_CHANNEL_WIDTH-1:0] table_channel;
  wire [                  1:0] table_line;
  wire [   `HL_CODE_WIDTH-1:0] table_code;
  wire                         dma_reset_busy;
  wire                         table_reset_busy;

  // Channel shadow sets
  wire [CHANNELS*CTRL_WIDTH-1:0] shadow_ctrl;
  wire [CHANNELS*`HL_OFFSET_WIDTH-1:0] shadow_offset;
  wire [CHANNELS*`HL_DEAD_TIME_WIDTH-1:0] shadow_dead_time;
  wire [CHANNELS*`HL_DIVIDER_WIDTH-1:0] shadow_divider;

  // Unit register port
  wire                         write_unit_hit;
  wire                         write_unit_built;
  wire                         write_unit_request;
  wire                         write_unit_done;
  wire                         write_unit_error;
  wire [       ADDR_WIDTH-1:0] read_unit_address;
  wire                         read_unit_hit;
  wire                         read_unit_built;
  wire                         read_unit_request;
  wire                         read_unit_done;
  wire [       DATA_WIDTH-1:0] read_unit_data;
  wire                         read_unit_error;

  // Write channel

  hl_reg_write #(
      .CHANNELS(CHANNELS)
  ) u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .write_execute       (write_execute),
      .write_word          (write_word),
      .write_data          (write_data),
      .write_strobe        (write_strobe),
      .write_mask          (write_mask),
      .write_bits          (write_bits),
      .write_scratch       (write_scratch),
      .write_irq_status    (write_irq_status),
      .write_irq_enable    (write_irq_enable),
      .write_load_low      (write_load_low),
      .write_load_high     (write_load_high),
      .write_cal_select    (write_cal_select),
      .write_error         (write_error),
      .write_dma_ctrl      (write_dma_ctrl),
      .write_ring_base_low (write_ring_base_low),
      .write_ring_base_high(write_ring_base_high),
      .write_ring_size     (write_ring_size),
      .write_ring_tail     (write_ring_tail),
      .write_irq_threshold (write_irq_threshold),
      .write_irq_timer     (write_irq_timer),
      .write_flush_timeout (write_flush_timeout),
      .write_stream_ctrl   (write_stream_ctrl),
      .write_table_select  (write_table_select),
      .write_table_data    (write_table_data),
      .write_window_data   (write_window_data),
      .write_table_swap    (write_table_swap),
      .channel_write_enable(channel_write_enable),
      .apply_request       (apply_request),
      .reset_request       (reset_request),
      .load_accepted       (load_accepted),
      .load_refused        (load_refused),
      .table_request       (table_request),
      .table_writing       (table_writing),
      .reset_done          (reset_done),
      .load_allowed        (load_allowed),
      .analysis_idle       (analysis_idle),
      .table_target_valid  (table_target_valid),
      .table_taken         (table_taken),
      .token_out           (token_out),
      .reset_finished      (reset_finished),
      .unit_hit            (write_unit_hit),
      .unit_built          (write_unit_built),
      .unit_request        (write_unit_request),
      .unit_done           (write_unit_done),
      .unit_error          (write_unit_error)
  );

  // A load waits for idle channels and an empty stream, and the write path
  // also waits for idle analysis units
  assign load_allowed = (&channel_idle) & merge_empty & dma_empty;

  // Global registers

  hl_reg_global #(
      .CHANNELS(CHANNELS)
  ) u_global (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_execute       (write_execute),
      .write_data          (write_data),
      .write_strobe        (write_strobe),
      .write_mask          (write_mask),
      .write_bits          (write_bits),
      .write_scratch       (write_scratch),
      .write_load_low      (write_load_low),
      .write_load_high     (write_load_high),
      .write_cal_select    (write_cal_select),
      .write_dma_ctrl      (write_dma_ctrl),
      .write_ring_base_low (write_ring_base_low),
      .write_ring_base_high(write_ring_base_high),
      .write_ring_size     (write_ring_size),
      .write_ring_tail     (write_ring_tail),
      .write_irq_threshold (write_irq_threshold),
      .write_irq_timer     (write_irq_timer),
      .write_flush_timeout (write_flush_timeout),
      .write_stream_ctrl   (write_stream_ctrl),
      .write_table_swap    (write_table_swap),
      .apply_request       (apply_request),
      .reset_request       (reset_request),
      .load_accepted       (load_accepted),
      .scratch             (scratch),
      .load_low            (load_low),
      .load_high           (load_high),
      .cal_select          (cal_select),
      .dma_enable          (dma_enable),
      .ring_base_low       (ring_base_low),
      .ring_base_high      (ring_base_high),
      .ring_size           (ring_size),
      .ring_tail           (ring_tail),
      .irq_threshold       (irq_threshold),
      .irq_timer           (irq_timer),
      .flush_timeout       (flush_timeout),
      .stream_compress_written(stream_compress_written),
      .stream_compress     (stream_compress),
      .dma_flush           (dma_flush),
      .table_swap          (table_swap),
      .load_valid          (load_valid),
      .apply_token         (apply_token)
  );

  // Soft reset

  hl_reg_reset #(
      .CHANNELS(CHANNELS)
  ) u_reset (
      .clk                (clk),
      .rst_n              (rst_n),
      .reset_request      (reset_request),
      .write_bits         (write_bits[RESET_BITS-1:0]),
      .dma_soft_reset_done(dma_soft_reset_done),
      .table_ready        (table_ready),
      .unit_reset_busy    (unit_reset_busy),
      .flush              (flush),
      .dma_soft_reset     (dma_soft_reset),
      .table_reset        (table_reset),
      .cal_soft_reset     (cal_soft_reset),
      .analysis_soft_reset(analysis_soft_reset),
      .dma_reset_busy     (dma_reset_busy),
      .table_reset_busy   (table_reset_busy),
      .finished           (reset_finished)
  );

  // Table port

  hl_reg_table #(
      .CHANNELS(CHANNELS)
  ) u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_execute      (write_execute),
      .write_data         (write_data),
      .write_strobe       (write_strobe),
      .write_bits         (write_bits),
      .write_table_select (write_table_select),
      .write_table_data   (write_table_data),
      .write_window_data  (write_window_data),
      .table_request      (table_request),
      .table_writing      (table_writing),
      .table_target_valid (table_target_valid),
      .table_taken        (table_taken),
      .table_channel      (table_channel),
      .table_line         (table_line),
      .table_code         (table_code),
      .table_write_valid  (table_write_valid),
      .window_write_valid (window_write_valid),
      .table_write_ready  (table_write_ready),
      .table_write_value  (table_write_value),
      .window_write_window(window_write_window),
      .window_write_guard (window_write_guard)
  );

  assign table_write_line = table_line;
  assign table_write_code = table_code;

  // Interrupts and errors

  hl_reg_irq #(
      .CHANNELS(CHANNELS)
  ) u_irq (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_execute      (write_execute),
      .write_mask         (write_mask),
      .write_bits         (write_bits),
      .write_irq_status   (write_irq_status),
      .write_irq_enable   (write_irq_enable),
      .write_error        (write_error),
      .dma_threshold_event(dma_threshold_event),
      .dma_timer_event    (dma_timer_event),
      .dma_error_event    (dma_error_event),
      .loss_event         (loss_event),
      .offset_error       (offset_error),
      .load_refused       (load_refused),
      .miss_event         (miss_event),
      .rollover_event     (rollover_event),
      .reset_done         (reset_done),
      .cal_done_event     (cal_done_event),
      .cal_timeout_event  (cal_timeout_event),
      .measure_event      (measure_event),
      .histogram_event    (histogram_event),
      .wander_event       (wander_event),
      .cal_error_event    (cal_error_event),
      .irq_status         (irq_status),
      .irq_enable         (irq_enable),
      .error              (error),
      .irq                (irq)
  );

  // Channel registers

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel

      hl_reg_channel u_channel (
          .clk              (clk),
          .rst_n            (rst_n),
          .write_enable     (channel_write_enable[channel]),
          .write_offset     (write_word[CHANNEL_SHIFT-1:0]),
          .write_data       (write_data),
          .write_strobe     (write_strobe),
          .apply            (apply_request),
          .offset_load      (offset_load & offset_load_mask[channel]),
          .offset_load_value(proposed_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .shadow_ctrl      (shadow_ctrl[channel*CTRL_WIDTH+:CTRL_WIDTH]),
          .shadow_offset    (shadow_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .shadow_dead_time (shadow_dead_time[channel*`HL_DEAD_TIME_WIDTH+:`HL_DEAD_TIME_WIDTH]),
          .shadow_divider   (shadow_divider[channel*`HL_DIVIDER_WIDTH+:`HL_DIVIDER_WIDTH]),
          .pending_ctrl     (pending_ctrl[channel*CTRL_WIDTH+:CTRL_WIDTH]),
          .pending_offset   (pending_offset[channel*`HL_OFFSET_WIDTH+:`HL_OFFSET_WIDTH]),
          .pending_dead_time(pending_dead_time[channel*`HL_DEAD_TIME_WIDTH+:`HL_DEAD_TIME_WIDTH]),
          .pending_divider  (pending_divider[channel*`HL_DIVIDER_WIDTH+:`HL_DIVIDER_WIDTH])
      );

    end
  endgenerate

  // Read channel

  hl_reg_read #(
      .CHANNELS         (CHANNELS),
      .HAS_HST          (HAS_HST),
      .HAS_WND          (HAS_WND),
      .HST_BANKS        (HST_BANKS),
      .QUEUE_LEVEL_WIDTH(QUEUE_LEVEL_WIDTH)
  ) u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .scratch             (scratch),
      .irq_status          (irq_status),
      .irq_enable          (irq_enable),
      .load_low            (load_low),
      .load_high           (load_high),
      .cal_select          (cal_select),
      .error               (error),
      .dma_enable          (dma_enable),
      .ring_base_low       (ring_base_low),
      .ring_base_high      (ring_base_high),
      .ring_size           (ring_size),
      .ring_tail           (ring_tail),
      .irq_threshold       (irq_threshold),
      .irq_timer           (irq_timer),
      .flush_timeout       (flush_timeout),
      .stream_compress_written(stream_compress_written),
      .table_channel       (table_channel),
      .table_line          (table_line),
      .table_code          (table_code),
      .channel_reset_busy  (flush),
      .dma_reset_busy      (dma_reset_busy),
      .table_reset_busy    (table_reset_busy),
      .coarse_count        (coarse_count),
      .epoch               (epoch),
      .ring_head           (ring_head),
      .dma_running         (dma_running),
      .dma_stopped         (dma_stopped),
      .dma_error_response  (dma_error_response),
      .dma_outstanding_none(dma_outstanding_none),
      .dma_error_address   (dma_error_address),
      .table_busy          (table_busy),
      .shadow_ctrl         (shadow_ctrl),
      .shadow_offset       (shadow_offset),
      .shadow_dead_time    (shadow_dead_time),
      .shadow_divider      (shadow_divider),
      .channel_idle        (channel_idle),
      .active_version      (active_version),
      .table_ready         (table_ready),
      .queue_empty         (queue_empty),
      .loss_pending        (loss_pending),
      .queue_level         (queue_level),
      .counter_select      (counter_select),
      .counter_value       (counter_value),
      .unit_address        (read_unit_address),
      .unit_hit            (read_unit_hit),
      .unit_built          (read_unit_built),
      .unit_request        (read_unit_request),
      .unit_done           (read_unit_done),
      .unit_read_data      (read_unit_data),
      .unit_error          (read_unit_error)
  );

  // Unit register port

  hl_reg_unit #(
      .HAS_HST(HAS_HST),
      .HAS_WND(HAS_WND)
  ) u_unit (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_address    (write_word),
      .write_hit        (write_unit_hit),
      .write_built      (write_unit_built),
      .read_address     (read_unit_address),
      .read_hit         (read_unit_hit),
      .read_built       (read_unit_built),
      .write_request    (write_unit_request),
      .write_data       (write_data),
      .write_strobe     (write_strobe),
      .write_done       (write_unit_done),
      .write_error      (write_unit_error),
      .read_request     (read_unit_request),
      .read_done        (read_unit_done),
      .read_data        (read_unit_data),
      .read_error       (read_unit_error),
      .unit_request     (unit_request),
      .unit_write       (unit_write),
      .unit_address     (unit_address),
      .unit_write_data  (unit_write_data),
      .unit_write_strobe(unit_write_strobe),
      .unit_done        (unit_done),
      .unit_read_data   (unit_read_data),
      .unit_error       (unit_error)
  );

  // Outputs

  assign load_value = {load_high, load_low};
  assign ring_base = {ring_base_high, ring_base_low, {RING_BASE_LSB{1'b0}}};

  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot};

endmodule
