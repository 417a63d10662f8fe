// Measurement contexts

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr #(
    parameter integer CHANNELS = 16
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

  localparam integer CONTEXTS = `HL_MSR_CONTEXTS;
  localparam integer CONTEXT_WIDTH = `HL_MSR_CONTEXT_WIDTH;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer ADDR_WIDTH = `HL_AXIL_ADDR_WIDTH;
  localparam integer OFFSET_BITS = `HL_MSR_OFFSET_WIDTH_BITS;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer RESET_WIDTH = 4;
  localparam [RESET_WIDTH-1:0] RESET_CLOCKS = `HL_MSR_RESET_CLOCKS;
  localparam [RESET_WIDTH-1:0] RESET_ONE = 1;

  reg                    data_rst_n_reg;

  // Analysis soft reset
  reg  [RESET_WIDTH-1:0] reset_count_reg;
  reg                    reset_busy_reg;
  wire                   state_rst_n;

  // Bus and horizon. The horizon is delayed to the clock in which the role
  // buffers show every event of its bus clock.
  reg  [             CHANNELS-1:0] bus_valid_reg;
  reg  [             CHANNELS-1:0] bus_falling_reg;
  reg  [CHANNELS*TIME_WIDTH-1:0]   bus_time_reg;
  reg  [           TIME_WIDTH-1:0] horizon_1_reg;
  reg  [           TIME_WIDTH-1:0] horizon_2_reg;
  reg  [           TIME_WIDTH-1:0] horizon_3_reg;
  reg  [           TIME_WIDTH-1:0] horizon_4_reg;

  // Register port
  reg                      pending_reg;
  reg                      answer_reg;
  reg                      answer_error_reg;
  reg  [CONTEXT_WIDTH-1:0] answer_context_reg;
  reg                      done_reg;
  reg                      error_reg;
  reg  [   DATA_WIDTH-1:0] read_data_reg;
  wire                     issue;
  wire [CONTEXT_WIDTH-1:0] access_context;
  wire [  OFFSET_BITS-1:0] access_offset;
  wire                     access_valid;
  wire [     CONTEXTS-1:0] context_write;
  wire [     CONTEXTS-1:0] context_read;
  wire [CONTEXTS*DATA_WIDTH-1:0] context_read_data;
  wire [     CONTEXTS-1:0] context_snapshot_event;
  reg                      irq_event_reg;

  // Counter load guard
  wire [     CONTEXTS-1:0] context_idle;
  reg                      idle_reg;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Hold the contexts in reset for a fixed time after the analysis soft reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_count_reg <= {RESET_WIDTH{1'b0}};
      reset_busy_reg <= 1'b0;
    end else if (soft_reset) begin
      reset_count_reg <= RESET_CLOCKS;
      reset_busy_reg <= 1'b1;
    end else if (reset_busy_reg) begin
      reset_count_reg <= reset_count_reg - RESET_ONE;
      reset_busy_reg <= reset_count_reg != RESET_ONE;
    end
  end

  assign state_rst_n = rst_n && !reset_busy_reg;
  assign reset_busy = reset_busy_reg;

  // Register the bus
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_valid_reg <= {CHANNELS{1'b0}};
      horizon_1_reg <= {TIME_WIDTH{1'b0}};
      horizon_2_reg <= {TIME_WIDTH{1'b0}};
      horizon_3_reg <= {TIME_WIDTH{1'b0}};
      horizon_4_reg <= {TIME_WIDTH{1'b0}};
    end else begin
      bus_valid_reg <= bus_valid;
      horizon_1_reg <= bus_horizon;
      horizon_2_reg <= horizon_1_reg;
      horizon_3_reg <= horizon_2_reg;
      horizon_4_reg <= horizon_3_reg;
    end
  end

  // Register the bus payload. The lane holds it in registers without a reset
  // and the contexts read it only with its valid, so it takes the registered
  // reset although it follows the bus.
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      bus_falling_reg <= {CHANNELS{1'b0}};
      bus_time_reg <= {(CHANNELS * TIME_WIDTH) {1'b0}};
    end else begin
      bus_falling_reg <= bus_falling;
      bus_time_reg <= bus_time;
    end
  end

  // Decode a request once no soft reset runs. A request also waits in the
  // clock of the pulse, because its answer would come inside the reset.
  assign issue = pending_reg && !reset_busy_reg && !soft_reset;
  assign access_context = unit_address[OFFSET_BITS+:CONTEXT_WIDTH];
  assign access_offset = unit_address[OFFSET_BITS-1:0];
  assign access_valid = (access_offset[1:0] == 2'b00) && (access_offset <= `HL_MSR_SNAP_OVERRANGE) &&
                        (access_offset != 8'h2C);

  genvar context_index;
  generate
    for (context_index = 0; context_index < CONTEXTS; context_index = context_index + 1) begin : g_context
      assign context_write[context_index] = issue && unit_write && access_valid &&
                                            (access_context == context_index);
      assign context_read[context_index] = issue && !unit_write && access_valid &&
                                           (access_context == context_index);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      answer_reg <= 1'b0;
      answer_error_reg <= 1'b0;
      answer_context_reg <= {CONTEXT_WIDTH{1'b0}};
      done_reg <= 1'b0;
      error_reg <= 1'b0;
    end else begin
      if (unit_request) begin
        pending_reg <= 1'b1;
      end else if (issue) begin
        pending_reg <= 1'b0;
      end
      answer_reg <= issue;
      answer_error_reg <= !access_valid;
      answer_context_reg <= access_context;
      done_reg <= answer_reg;
      error_reg <= answer_reg && answer_error_reg;
    end
  end

  // Return the read data with the answer
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      read_data_reg <= {DATA_WIDTH{1'b0}};
    end else if (answer_reg && !unit_write && !answer_error_reg) begin
      read_data_reg <= context_read_data[answer_context_reg*DATA_WIDTH+:DATA_WIDTH];
    end else if (answer_reg) begin
      read_data_reg <= {DATA_WIDTH{1'b0}};
    end
  end

  assign unit_done = done_reg;
  assign unit_error = error_reg;
  assign unit_read_data = read_data_reg;

  // Contexts
  generate
    for (context_index = 0; context_index < CONTEXTS; context_index = context_index + 1) begin : g_unit
      wire [   `HL_MSR_MODE_WIDTH-1:0] mode;
      wire [ `HL_MSR_SOURCE_WIDTH-1:0] start_source;
      wire [ `HL_MSR_SOURCE_WIDTH-1:0] stop_source;
      wire [ `HL_MSR_SOURCE_WIDTH-1:0] ready_source;
      wire [  `HL_MSR_COUNT_WIDTH-1:0] limit;
      wire [`HL_MSR_PERIODS_WIDTH-1:0] periods;
      wire [ `HL_MSR_WINDOW_WIDTH-1:0] window_length;
      wire [ `HL_MSR_OFFSET_WIDTH-1:0] result_offset;
      wire                             start_command;
      wire                             stop_command;
      wire                             running;
      wire [`HL_MSR_EVENT_COUNT_WIDTH-1:0] lost_count;
      wire [  `HL_MSR_COUNT_WIDTH-1:0] live_count;
      wire [`HL_MSR_EVENT_COUNT_WIDTH-1:0] overrange_count;
      wire [       `HL_TIME_WIDTH-1:0] run_start_time;
      wire [       `HL_TIME_WIDTH-1:0] run_end_time;
      wire                             run_end_limit;
      wire                             snapshot;
      wire [  `HL_MSR_COUNT_WIDTH-1:0] acc_count;
      wire [    `HL_MSR_SUM_WIDTH-1:0] acc_sum;
      wire [`HL_MSR_SQUARES_WIDTH-1:0] acc_squares;
      wire [ `HL_MSR_RESULT_WIDTH-1:0] acc_minimum;
      wire [ `HL_MSR_RESULT_WIDTH-1:0] acc_maximum;

      hl_msr_regs u_regs (
          .clk            (clk),
          .rst_n          (rst_n),
          .state_rst_n    (state_rst_n),
          .write          (context_write[context_index]),
          .read           (context_read[context_index]),
          .offset         (access_offset),
          .write_data     (unit_write_data),
          .write_strobe   (unit_write_strobe),
          .read_data      (context_read_data[context_index*DATA_WIDTH+:DATA_WIDTH]),
          .mode           (mode),
          .start_source   (start_source),
          .stop_source    (stop_source),
          .ready_source   (ready_source),
          .limit          (limit),
          .periods        (periods),
          .window_length  (window_length),
          .result_offset  (result_offset),
          .start_command  (start_command),
          .stop_command   (stop_command),
          .running        (running),
          .snapshot_event (context_snapshot_event[context_index]),
          .lost_count     (lost_count),
          .live_count     (live_count),
          .overrange_count(overrange_count),
          .run_start_time (run_start_time),
          .run_end_time   (run_end_time),
          .run_end_limit  (run_end_limit),
          .snapshot       (snapshot),
          .acc_count      (acc_count),
          .acc_sum        (acc_sum),
          .acc_squares    (acc_squares),
          .acc_minimum    (acc_minimum),
          .acc_maximum    (acc_maximum)
      );

      hl_msr_context #(
          .CHANNELS(CHANNELS)
      ) u_context (
          .clk            (clk),
          .rst_n          (state_rst_n),
          .bus_valid      (bus_valid_reg),
          .bus_falling    (bus_falling_reg),
          .bus_time       (bus_time_reg),
          .horizon        (horizon_4_reg),
          .mode           (mode),
          .start_source   (start_source),
          .stop_source    (stop_source),
          .ready_source   (ready_source),
          .limit          (limit),
          .periods        (periods),
          .window_length  (window_length),
          .offset         (result_offset),
          .start_command  (start_command),
          .stop_command   (stop_command),
          .running        (running),
          .lost_count     (lost_count),
          .live_count     (live_count),
          .overrange_count(overrange_count),
          .run_start_time (run_start_time),
          .run_end_time   (run_end_time),
          .run_end_limit  (run_end_limit),
          .snapshot       (snapshot),
          .acc_count      (acc_count),
          .acc_sum        (acc_sum),
          .acc_squares    (acc_squares),
          .acc_minimum    (acc_minimum),
          .acc_maximum    (acc_maximum),
          .idle           (context_idle[context_index])
      );
    end
  endgenerate

  // Raise MEASURE when any run ends
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_event_reg <= 1'b0;
    end else begin
      irq_event_reg <= |context_snapshot_event;
    end
  end

  assign irq_event = irq_event_reg;

  // Report no run and no event held, for the counter load guard
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= (&context_idle) && !(|bus_valid_reg);
    end
  end

  assign idle = idle_reg;

  // Address bits above the unit range, decoded by the register block
  wire unused_address = ^unit_address[ADDR_WIDTH-1:OFFSET_BITS+CONTEXT_WIDTH];

endmodule
