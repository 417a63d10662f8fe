// Wander unit

`include "hl_defs.vh"
`include "hl_wnd_defs.vh"

module hl_wnd #(
    parameter integer CHANNELS = 16
) (
    input                                  clk,
    input                                  rst_n,
    input                                  unit_request,
    input                                  unit_write,
    input  [     `HL_AXIL_ADDR_WIDTH-1:0]  unit_address,
    input  [     `HL_AXIL_DATA_WIDTH-1:0]  unit_write_data,
    input  [   `HL_AXIL_DATA_WIDTH/8-1:0]  unit_write_strobe,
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
    input  [          `HL_TIME_WIDTH-1:0]  bus_horizon,
    input  [        `HL_COARSE_WIDTH-1:0]  coarse_count
);

  localparam integer N_COUNT = `HL_WND_N_COUNT;

  wire                                        clear;
  wire                                        start;
  wire                                        stop;
  wire [                `HL_CHANNEL_WIDTH-1:0] tested_channel;
  wire                                        tested_falling;
  wire [                `HL_CHANNEL_WIDTH-1:0] reference_channel;
  wire                                        reference_falling;
  wire [               `HL_WND_TAU0_WIDTH-1:0] tau0;
  wire [             `HL_WND_PERIOD_WIDTH-1:0] period;
  wire [                 `HL_COARSE_WIDTH-1:0] start_count;
  wire                                        sample_valid;
  wire                                        sample_missing;
  wire [              `HL_WND_RAW_WIDTH-2:0]   sample_raw;
  wire                                        engine_busy;
  wire [              `HL_WND_COUNT_WIDTH-1:0] samples;
  wire [`HL_WND_COUNT_WIDTH-`HL_WND_COUNT_LOW_WIDTH-1:0] samples_less;
  wire [              `HL_WND_COUNT_WIDTH-1:0] missing;
  wire [                 `HL_WND_TE_WIDTH-1:0] te;
  wire [            `HL_WND_TIE_SUM_WIDTH-1:0] tie_sum;
  wire [        `HL_WND_TIE_SQUARES_WIDTH-1:0] tie_squares;
  wire [      N_COUNT*`HL_WND_MTIE_WIDTH-1:0] mtie;
  wire [      N_COUNT*`HL_WND_TDEV_WIDTH-1:0] tdev_sums;
  wire                                        status_idle;
  wire                                        sampler_busy;
  reg                                         idle_reg;

  hl_wnd_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .unit_request     (unit_request),
      .unit_write       (unit_write),
      .unit_address     (unit_address),
      .unit_write_data  (unit_write_data),
      .unit_write_strobe(unit_write_strobe),
      .unit_done        (unit_done),
      .unit_read_data   (unit_read_data),
      .unit_error       (unit_error),
      .soft_reset       (soft_reset),
      .reset_busy       (reset_busy),
      .irq_event        (irq_event),
      .status_idle      (status_idle),
      .clear            (clear),
      .start            (start),
      .stop             (stop),
      .tested_channel   (tested_channel),
      .tested_falling   (tested_falling),
      .reference_channel(reference_channel),
      .reference_falling(reference_falling),
      .tau0             (tau0),
      .period           (period),
      .start_count      (start_count),
      .engine_busy      (engine_busy),
      .samples          (samples),
      .samples_less     (samples_less),
      .missing          (missing),
      .te               (te),
      .tie_sum          (tie_sum),
      .tie_squares      (tie_squares),
      .mtie             (mtie),
      .tdev_sums        (tdev_sums)
  );

  hl_wnd_sampler #(
      .CHANNELS(CHANNELS)
  ) u_sampler (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .start            (start),
      .stop             (stop),
      .tested_channel   (tested_channel),
      .tested_falling   (tested_falling),
      .reference_channel(reference_channel),
      .reference_falling(reference_falling),
      .tau0             (tau0),
      .bus_valid        (bus_valid),
      .bus_falling      (bus_falling),
      .bus_time         (bus_time),
      .bus_horizon      (bus_horizon),
      .coarse_count     (coarse_count),
      .start_count      (start_count),
      .sample_valid     (sample_valid),
      .sample_missing   (sample_missing),
      .sample_raw       (sample_raw),
      .busy             (sampler_busy)
  );

  hl_wnd_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear || start),
      .sample_valid  (sample_valid),
      .sample_missing(sample_missing),
      .sample_raw    (sample_raw),
      .period        (period),
      .busy          (engine_busy),
      .samples       (samples),
      .samples_less  (samples_less),
      .missing       (missing),
      .te            (te),
      .tie_sum       (tie_sum),
      .tie_squares   (tie_squares),
      .mtie          (mtie),
      .tdev_sums     (tdev_sums)
  );

  // Report no run, snapshot or sample in flight, for the counter load guard
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= status_idle && !sampler_busy;
    end
  end

  assign idle = idle_reg;

endmodule
