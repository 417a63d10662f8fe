// Histogram banks and coincidence counters

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst #(
    parameter integer CHANNELS  = 16,
    parameter integer HST_BANKS = 4,
    parameter integer BINS      = 16384
) (
    input                                  clk,
    input                                  rst_n,
    input                                  unit_request,
    input                                  unit_write,
    input  [     `HL_AXIL_ADDR_WIDTH-1:0]  unit_address,
    input  [     `HL_AXIL_DATA_WIDTH-1:0]  unit_write_data,
    input  [ `HL_AXIL_DATA_WIDTH/8-1:0]    unit_write_strobe,
    output                                 unit_done,
    output [     `HL_AXIL_DATA_WIDTH-1:0]  unit_read_data,
    output                                 unit_error,
    input                                  soft_reset,
    output                                 reset_busy,
    output                                 irq_event,
    output                                 idle,
    input  [                CHANNELS-1:0]  bus_valid,
    input  [                CHANNELS-1:0]  bus_falling,
    input  [ CHANNELS*`HL_TIME_WIDTH-1:0]  bus_time,
    input  [          `HL_TIME_WIDTH-1:0]  bus_horizon
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer BIN_BITS = $clog2(BINS);
  localparam integer WORD_BITS = BIN_BITS - 1;
  localparam integer COUNTERS = `HL_HST_COUNTERS;
  localparam integer COUNTER_WIDTH = `HL_HST_COUNTER_WIDTH;
  localparam integer BANK_COUNTERS = `HL_HB_COUNTERS;
  localparam integer NEAR_WIDTH = `HL_HST_NEAR_WIDTH;
  localparam [WORD_BITS:0] RESET_CLOCKS = BINS[WORD_BITS+1:1];
  localparam [WORD_BITS:0] ONE_CLOCK = 1;

  // Registered bus
  reg  [           CHANNELS-1:0] event_valid_reg;
  reg  [           CHANNELS-1:0] event_falling_reg;
  reg  [CHANNELS*TIME_WIDTH-1:0] event_time_reg;
  reg  [         TIME_WIDTH-1:0] horizon_1_reg;
  reg  [         TIME_WIDTH-1:0] horizon_2_reg;

  // Soft reset
  reg  [            WORD_BITS:0] reset_left_reg;

  // Register block to banks
  wire [HST_BANKS*`HL_CHANNEL_WIDTH-1:0]   start_channel;
  wire [HST_BANKS-1:0]                     start_falling;
  wire [HST_BANKS-1:0]                     stop_rising;
  wire [HST_BANKS-1:0]                     stop_falling;
  wire [HST_BANKS*CHANNELS-1:0]            stop_mask;
  wire [HST_BANKS*`HL_HST_OFFSET_WIDTH-1:0] offset;
  wire [HST_BANKS*`HL_HST_SHIFT_WIDTH-1:0]  shift;
  wire [HST_BANKS-1:0]                     bank_run_set;
  wire [HST_BANKS-1:0]                     bank_run_clear;
  wire [HST_BANKS-1:0]                     bank_clear;
  wire [HST_BANKS*NEAR_WIDTH-1:0]          bank_open_near;
  wire [HST_BANKS*NEAR_WIDTH-1:0]          bank_close_near;
  wire [HST_BANKS-1:0]                     read_request;
  wire [BIN_BITS-1:0]                      read_bin;
  wire [HST_BANKS-1:0]                     read_done;
  wire [HST_BANKS*`HL_HST_BIN_WIDTH-1:0]   read_data;
  wire [HST_BANKS*BANK_COUNTERS*COUNTER_WIDTH-1:0] bank_counters;
  wire [HST_BANKS-1:0]                     bank_running;
  wire [HST_BANKS-1:0]                     bank_busy;
  wire [HST_BANKS-1:0]                     bank_clearing;
  wire [HST_BANKS-1:0]                     bank_clear_done;
  wire [HST_BANKS-1:0]                     bank_idle_event;

  // Register block to coincidences
  wire [`HL_HST_WINDOW_WIDTH-1:0]          window;
  wire [COUNTERS*CHANNELS-1:0]             coinc_mask;
  wire [COUNTERS-1:0]                      coinc_rising;
  wire [COUNTERS-1:0]                      coinc_falling;
  wire                                     coinc_run_set;
  wire                                     coinc_run_clear;
  wire                                     coinc_clear;
  wire [NEAR_WIDTH-1:0]                    coinc_open_near;
  wire [NEAR_WIDTH-1:0]                    coinc_close_near;
  wire [COUNTERS*COUNTER_WIDTH-1:0]        coinc_counts;
  wire [COUNTER_WIDTH-1:0]                 coinc_lost;
  wire                                     coinc_running;
  wire                                     coinc_busy;
  wire                                     coinc_idle_event;

  // Counter load guard
  reg                                      idle_reg;

  // Register the bus. Every buffer is written in the clock after this, so an
  // event not yet buffered lies at or after the horizon of two clocks ago.
  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= {CHANNELS{1'b0}};
    end else begin
      event_valid_reg <= bus_valid;
    end
  end

  always @(posedge clk) begin
    event_falling_reg <= bus_falling;
    event_time_reg    <= bus_time;
    horizon_1_reg     <= bus_horizon;
    horizon_2_reg     <= horizon_1_reg;
  end

  // Hold reset_busy while the banks clear
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_left_reg <= {(WORD_BITS + 1) {1'b0}};
    end else if (soft_reset) begin
      reset_left_reg <= RESET_CLOCKS;
    end else if (reset_left_reg != {(WORD_BITS + 1) {1'b0}}) begin
      reset_left_reg <= reset_left_reg - ONE_CLOCK;
    end
  end

  assign reset_busy = (reset_left_reg != {(WORD_BITS + 1) {1'b0}});

  // Report no run and no event held, for the counter load guard
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= ~|{bank_running, bank_busy, coinc_running, coinc_busy, event_valid_reg};
    end
  end

  assign idle = idle_reg;

  hl_hst_regs #(
      .CHANNELS (CHANNELS),
      .HST_BANKS(HST_BANKS),
      .BINS     (BINS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (soft_reset),
      .reset_busy       (reset_busy),
      .unit_request     (unit_request),
      .unit_write       (unit_write),
      .unit_address     (unit_address),
      .unit_write_data  (unit_write_data),
      .unit_write_strobe(unit_write_strobe),
      .unit_done        (unit_done),
      .unit_read_data   (unit_read_data),
      .unit_error       (unit_error),
      .horizon          (horizon_1_reg),
      .start_channel    (start_channel),
      .start_falling    (start_falling),
      .stop_rising      (stop_rising),
      .stop_falling     (stop_falling),
      .stop_mask        (stop_mask),
      .offset           (offset),
      .shift            (shift),
      .bank_run_set     (bank_run_set),
      .bank_run_clear   (bank_run_clear),
      .bank_clear       (bank_clear),
      .bank_open_near   (bank_open_near),
      .bank_close_near  (bank_close_near),
      .read_request     (read_request),
      .read_bin         (read_bin),
      .read_done        (read_done),
      .read_data        (read_data),
      .bank_counters    (bank_counters),
      .bank_running     (bank_running),
      .bank_busy        (bank_busy),
      .bank_clearing    (bank_clearing),
      .bank_clear_done  (bank_clear_done),
      .bank_idle_event  (bank_idle_event),
      .window           (window),
      .coinc_mask       (coinc_mask),
      .coinc_rising     (coinc_rising),
      .coinc_falling    (coinc_falling),
      .coinc_run_set    (coinc_run_set),
      .coinc_run_clear  (coinc_run_clear),
      .coinc_clear      (coinc_clear),
      .coinc_open_near  (coinc_open_near),
      .coinc_close_near (coinc_close_near),
      .coinc_counts     (coinc_counts),
      .coinc_lost       (coinc_lost),
      .coinc_running    (coinc_running),
      .coinc_busy       (coinc_busy),
      .coinc_idle_event (coinc_idle_event),
      .irq_event        (irq_event)
  );

  genvar bank;
  generate
    for (bank = 0; bank < HST_BANKS; bank = bank + 1) begin : g_bank
      hl_hst_bank #(
          .CHANNELS(CHANNELS),
          .BINS    (BINS)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (soft_reset),
          .start_channel(start_channel[bank*`HL_CHANNEL_WIDTH+:`HL_CHANNEL_WIDTH]),
          .start_falling(start_falling[bank]),
          .stop_rising  (stop_rising[bank]),
          .stop_falling (stop_falling[bank]),
          .stop_mask    (stop_mask[bank*CHANNELS+:CHANNELS]),
          .offset       (offset[bank*`HL_HST_OFFSET_WIDTH+:`HL_HST_OFFSET_WIDTH]),
          .shift        (shift[bank*`HL_HST_SHIFT_WIDTH+:`HL_HST_SHIFT_WIDTH]),
          .run_set      (bank_run_set[bank]),
          .run_clear    (bank_run_clear[bank]),
          .open_near    (bank_open_near[bank*NEAR_WIDTH+:NEAR_WIDTH]),
          .close_near   (bank_close_near[bank*NEAR_WIDTH+:NEAR_WIDTH]),
          .clear_start  (bank_clear[bank] || soft_reset),
          .event_valid  (event_valid_reg),
          .event_falling(event_falling_reg),
          .event_time   (event_time_reg),
          .horizon      (horizon_2_reg),
          .read_request (read_request[bank]),
          .read_bin     (read_bin),
          .read_done    (read_done[bank]),
          .read_data    (read_data[bank*`HL_HST_BIN_WIDTH+:`HL_HST_BIN_WIDTH]),
          .counters     (bank_counters[bank*BANK_COUNTERS*COUNTER_WIDTH+:BANK_COUNTERS*COUNTER_WIDTH]),
          .running      (bank_running[bank]),
          .busy         (bank_busy[bank]),
          .clearing     (bank_clearing[bank]),
          .clear_done   (bank_clear_done[bank]),
          .idle_event   (bank_idle_event[bank])
      );
    end
  endgenerate

  hl_hst_coinc #(
      .CHANNELS(CHANNELS)
  ) u_coinc (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (soft_reset),
      .window       (window),
      .mask         (coinc_mask),
      .rising       (coinc_rising),
      .falling      (coinc_falling),
      .run_set      (coinc_run_set),
      .run_clear    (coinc_run_clear),
      .open_near    (coinc_open_near),
      .close_near   (coinc_close_near),
      .clear        (coinc_clear),
      .event_valid  (event_valid_reg),
      .event_falling(event_falling_reg),
      .event_time   (event_time_reg),
      .horizon      (horizon_2_reg),
      .counts       (coinc_counts),
      .lost         (coinc_lost),
      .running      (coinc_running),
      .busy         (coinc_busy),
      .idle_event   (coinc_idle_event)
  );

endmodule
