// Measurement context registers

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr_regs (
    input                                     clk,
    input                                     rst_n,
    input                                     state_rst_n,
    input                                     write,
    input                                     read,
    input  [`HL_MSR_OFFSET_WIDTH_BITS-1:0]    offset,
    input  [      `HL_AXIL_DATA_WIDTH-1:0]    write_data,
    input  [    `HL_AXIL_DATA_WIDTH/8-1:0]    write_strobe,
    output [      `HL_AXIL_DATA_WIDTH-1:0]    read_data,
    output [       `HL_MSR_MODE_WIDTH-1:0]    mode,
    output [     `HL_MSR_SOURCE_WIDTH-1:0]    start_source,
    output [     `HL_MSR_SOURCE_WIDTH-1:0]    stop_source,
    output [     `HL_MSR_SOURCE_WIDTH-1:0]    ready_source,
    output [      `HL_MSR_COUNT_WIDTH-1:0]    limit,
    output [    `HL_MSR_PERIODS_WIDTH-1:0]    periods,
    output [     `HL_MSR_WINDOW_WIDTH-1:0]    window_length,
    output [     `HL_MSR_OFFSET_WIDTH-1:0]    result_offset,
    output                                    start_command,
    output                                    stop_command,
    output                                    running,
    output                                    snapshot_event,
    input  [`HL_MSR_EVENT_COUNT_WIDTH-1:0]    lost_count,
    input  [      `HL_MSR_COUNT_WIDTH-1:0]    live_count,
    input  [`HL_MSR_EVENT_COUNT_WIDTH-1:0]    overrange_count,
    input  [           `HL_TIME_WIDTH-1:0]    run_start_time,
    input  [           `HL_TIME_WIDTH-1:0]    run_end_time,
    input                                     run_end_limit,
    input                                     snapshot,
    input  [      `HL_MSR_COUNT_WIDTH-1:0]    acc_count,
    input  [        `HL_MSR_SUM_WIDTH-1:0]    acc_sum,
    input  [    `HL_MSR_SQUARES_WIDTH-1:0]    acc_squares,
    input  [     `HL_MSR_RESULT_WIDTH-1:0]    acc_minimum,
    input  [     `HL_MSR_RESULT_WIDTH-1:0]    acc_maximum
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer STROBE_WIDTH = DATA_WIDTH / 8;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer MODE_WIDTH = `HL_MSR_MODE_WIDTH;
  localparam integer SOURCE_WIDTH = `HL_MSR_SOURCE_WIDTH;
  localparam integer COUNT_WIDTH = `HL_MSR_COUNT_WIDTH;
  localparam integer PERIODS_WIDTH = `HL_MSR_PERIODS_WIDTH;
  localparam integer WIDE_WIDTH = `HL_MSR_WINDOW_WIDTH;
  localparam integer HIGH_WIDTH = WIDE_WIDTH - DATA_WIDTH;
  localparam integer SUM_WIDTH = `HL_MSR_SUM_WIDTH;
  localparam integer SQUARES_WIDTH = `HL_MSR_SQUARES_WIDTH;
  localparam integer RESULT_WIDTH = `HL_MSR_RESULT_WIDTH;
  localparam integer EVENT_COUNT_WIDTH = `HL_MSR_EVENT_COUNT_WIDTH;
  localparam integer SEQUENCE_WIDTH = `HL_MSR_SEQUENCE_WIDTH;
  localparam integer STATUS_WIDTH = 6;
  localparam integer FALLING_BIT = `HL_MSR_SOURCE_FALLING_BIT;
  localparam [SEQUENCE_WIDTH-1:0] SEQUENCE_ONE = 1;

  reg                      data_rst_n_reg;
  reg                      data_state_rst_n_reg;

  // Configuration, kept by the analysis soft reset
  reg  [   MODE_WIDTH-1:0] mode_reg;
  reg  [ SOURCE_WIDTH-1:0] start_source_reg;
  reg  [ SOURCE_WIDTH-1:0] stop_source_reg;
  reg  [ SOURCE_WIDTH-1:0] ready_source_reg;
  reg  [  COUNT_WIDTH-1:0] limit_reg;
  reg  [PERIODS_WIDTH-1:0] periods_reg;
  reg  [   WIDE_WIDTH-1:0] window_reg;
  reg  [   WIDE_WIDTH-1:0] offset_reg;

  // Status and snapshot
  reg                        running_reg;
  reg                        done_reg;
  reg                        limit_end_reg;
  reg                        host_end_reg;
  reg                        start_command_reg;
  reg                        stop_command_reg;
  reg                        snapshot_event_reg;
  reg  [SEQUENCE_WIDTH-1:0]  sequence_reg;
  reg                        snap_limit_reg;
  reg                        snap_host_reg;
  reg  [   COUNT_WIDTH-1:0]  snap_count_reg;
  reg  [     SUM_WIDTH-1:0]  snap_sum_reg;
  reg  [ SQUARES_WIDTH-1:0]  snap_squares_reg;
  reg  [  RESULT_WIDTH-1:0]  snap_minimum_reg;
  reg  [  RESULT_WIDTH-1:0]  snap_maximum_reg;
  reg  [    TIME_WIDTH-1:0]  snap_start_reg;
  reg  [    TIME_WIDTH-1:0]  snap_end_reg;
  reg  [EVENT_COUNT_WIDTH-1:0] snap_lost_reg;
  reg  [EVENT_COUNT_WIDTH-1:0] snap_overrange_reg;
  reg  [    DATA_WIDTH-1:0]  read_data_reg;

  wire [    DATA_WIDTH-1:0]  strobe_mask;
  wire [    DATA_WIDTH-1:0]  mode_word;
  wire [    DATA_WIDTH-1:0]  start_source_word;
  wire [    DATA_WIDTH-1:0]  stop_source_word;
  wire [    DATA_WIDTH-1:0]  ready_source_word;
  wire [    DATA_WIDTH-1:0]  limit_word;
  wire [    DATA_WIDTH-1:0]  periods_word;
  wire [    DATA_WIDTH-1:0]  window_low_word;
  wire [    DATA_WIDTH-1:0]  window_high_word;
  wire [    DATA_WIDTH-1:0]  offset_low_word;
  wire [    DATA_WIDTH-1:0]  offset_high_word;
  wire                       write_control;
  wire [  STATUS_WIDTH-1:0]  status;
  wire [  STATUS_WIDTH-1:0]  snap_status;
  reg  [    DATA_WIDTH-1:0]  read_value;

  // Register the resets of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
    data_state_rst_n_reg <= state_rst_n;
  end

  // Expand the byte strobes
  genvar lane;
  generate
    for (lane = 0; lane < STROBE_WIDTH; lane = lane + 1) begin : g_strobe
      assign strobe_mask[lane*8+:8] = {8{write_strobe[lane]}};
    end
  endgenerate

  function [DATA_WIDTH-1:0] merge;
    input [DATA_WIDTH-1:0] old_value;
    input [DATA_WIDTH-1:0] new_value;
    input [DATA_WIDTH-1:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function [SOURCE_WIDTH-1:0] source_field;
    input [DATA_WIDTH-1:0] word;
    begin
      source_field = {word[FALLING_BIT], word[`HL_MSR_SOURCE_CHANNEL_MSB:0]};
    end
  endfunction

  function [DATA_WIDTH-1:0] source_read;
    input [SOURCE_WIDTH-1:0] field;
    begin
      source_read = {{(DATA_WIDTH - FALLING_BIT - 1) {1'b0}}, field[SOURCE_WIDTH-1],
                     {(FALLING_BIT - SOURCE_WIDTH + 1) {1'b0}}, field[SOURCE_WIDTH-2:0]};
    end
  endfunction

  // Merge each written word with the register it lands in
  assign mode_word = merge({{(DATA_WIDTH - MODE_WIDTH) {1'b0}}, mode_reg}, write_data, strobe_mask);
  assign start_source_word = merge(source_read(start_source_reg), write_data, strobe_mask);
  assign stop_source_word = merge(source_read(stop_source_reg), write_data, strobe_mask);
  assign ready_source_word = merge(source_read(ready_source_reg), write_data, strobe_mask);
  assign limit_word = merge({{(DATA_WIDTH - COUNT_WIDTH) {1'b0}}, limit_reg}, write_data, strobe_mask);
  assign periods_word = merge({{(DATA_WIDTH - PERIODS_WIDTH) {1'b0}}, periods_reg}, write_data, strobe_mask);
  assign window_low_word = merge(window_reg[DATA_WIDTH-1:0], write_data, strobe_mask);
  assign window_high_word = merge({{(2 * DATA_WIDTH - WIDE_WIDTH) {1'b0}}, window_reg[WIDE_WIDTH-1:DATA_WIDTH]},
                                  write_data, strobe_mask);
  assign offset_low_word = merge(offset_reg[DATA_WIDTH-1:0], write_data, strobe_mask);
  assign offset_high_word = merge({{(2 * DATA_WIDTH - WIDE_WIDTH) {1'b0}}, offset_reg[WIDE_WIDTH-1:DATA_WIDTH]},
                                  write_data, strobe_mask);

  // Write the configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= {MODE_WIDTH{1'b0}};
      start_source_reg <= {SOURCE_WIDTH{1'b0}};
      stop_source_reg <= {SOURCE_WIDTH{1'b0}};
      ready_source_reg <= {SOURCE_WIDTH{1'b0}};
      limit_reg <= {COUNT_WIDTH{1'b0}};
      periods_reg <= {PERIODS_WIDTH{1'b0}};
      window_reg <= {WIDE_WIDTH{1'b0}};
      offset_reg <= {WIDE_WIDTH{1'b0}};
    end else if (write) begin
      case (offset)
        `HL_MSR_CTX_MODE: mode_reg <= mode_word[MODE_WIDTH-1:0];
        `HL_MSR_CTX_START_SOURCE: start_source_reg <= source_field(start_source_word);
        `HL_MSR_CTX_STOP_SOURCE: stop_source_reg <= source_field(stop_source_word);
        `HL_MSR_CTX_READY_SOURCE: ready_source_reg <= source_field(ready_source_word);
        `HL_MSR_CTX_COUNT_LIMIT: limit_reg <= limit_word[COUNT_WIDTH-1:0];
        `HL_MSR_CTX_PERIODS: periods_reg <= periods_word[PERIODS_WIDTH-1:0];
        `HL_MSR_CTX_WINDOW_LO: window_reg[DATA_WIDTH-1:0] <= window_low_word;
        `HL_MSR_CTX_WINDOW_HI: window_reg[WIDE_WIDTH-1:DATA_WIDTH] <= window_high_word[HIGH_WIDTH-1:0];
        `HL_MSR_CTX_OFFSET_LO: offset_reg[DATA_WIDTH-1:0] <= offset_low_word;
        `HL_MSR_CTX_OFFSET_HI: offset_reg[WIDE_WIDTH-1:DATA_WIDTH] <= offset_high_word[HIGH_WIDTH-1:0];
        default: begin
        end
      endcase
    end
  end

  // Start a run when none is in progress, otherwise stop it
  assign write_control = write && (offset == `HL_MSR_CTX_CONTROL) && write_strobe[0];

  always @(posedge clk) begin
    if (!state_rst_n) begin
      start_command_reg <= 1'b0;
      stop_command_reg <= 1'b0;
      running_reg <= 1'b0;
      done_reg <= 1'b0;
      limit_end_reg <= 1'b0;
      host_end_reg <= 1'b0;
    end else begin
      start_command_reg <= write_control && write_data[`HL_MSR_CONTROL_START] && !running_reg;
      stop_command_reg <= write_control && write_data[`HL_MSR_CONTROL_STOP] && running_reg;
      if (write_control && write_data[`HL_MSR_CONTROL_START] && !running_reg) begin
        running_reg <= 1'b1;
        done_reg <= 1'b0;
        limit_end_reg <= 1'b0;
        host_end_reg <= 1'b0;
      end else if (snapshot) begin
        running_reg <= 1'b0;
        done_reg <= 1'b1;
        limit_end_reg <= run_end_limit;
        host_end_reg <= !run_end_limit;
      end
    end
  end

  // Flag the snapshot
  always @(posedge clk) begin
    if (!state_rst_n) begin
      snapshot_event_reg <= 1'b0;
    end else begin
      snapshot_event_reg <= snapshot;
    end
  end

  // Copy the run's results at its end. The copies take the registered state
  // reset, because the port issues no read in the clock after the first edge of
  // a soft reset, and the registered reset has cleared them by its end.
  always @(posedge clk) begin
    if (!data_state_rst_n_reg) begin
      sequence_reg <= {SEQUENCE_WIDTH{1'b0}};
      snap_limit_reg <= 1'b0;
      snap_host_reg <= 1'b0;
      snap_count_reg <= {COUNT_WIDTH{1'b0}};
      snap_sum_reg <= {SUM_WIDTH{1'b0}};
      snap_squares_reg <= {SQUARES_WIDTH{1'b0}};
      snap_minimum_reg <= {RESULT_WIDTH{1'b0}};
      snap_maximum_reg <= {RESULT_WIDTH{1'b0}};
      snap_start_reg <= {TIME_WIDTH{1'b0}};
      snap_end_reg <= {TIME_WIDTH{1'b0}};
      snap_lost_reg <= {EVENT_COUNT_WIDTH{1'b0}};
      snap_overrange_reg <= {EVENT_COUNT_WIDTH{1'b0}};
    end else if (snapshot) begin
      sequence_reg <= sequence_reg + SEQUENCE_ONE;
      snap_limit_reg <= run_end_limit;
      snap_host_reg <= !run_end_limit;
      snap_count_reg <= acc_count;
      snap_sum_reg <= acc_sum;
      snap_squares_reg <= acc_squares;
      snap_minimum_reg <= acc_minimum;
      snap_maximum_reg <= acc_maximum;
      snap_start_reg <= run_start_time;
      snap_end_reg <= run_end_time;
      snap_lost_reg <= lost_count;
      snap_overrange_reg <= overrange_count;
    end
  end

  assign status = {overrange_count != {EVENT_COUNT_WIDTH{1'b0}}, lost_count != {EVENT_COUNT_WIDTH{1'b0}},
                   host_end_reg, limit_end_reg, done_reg, running_reg};
  assign snap_status = {snap_overrange_reg != {EVENT_COUNT_WIDTH{1'b0}},
                        snap_lost_reg != {EVENT_COUNT_WIDTH{1'b0}}, snap_host_reg, snap_limit_reg, 2'b00};

  // Select the read value
  always @* begin
    case (offset)
      `HL_MSR_CTX_MODE: read_value = {{(DATA_WIDTH - MODE_WIDTH) {1'b0}}, mode_reg};
      `HL_MSR_CTX_START_SOURCE: read_value = source_read(start_source_reg);
      `HL_MSR_CTX_STOP_SOURCE: read_value = source_read(stop_source_reg);
      `HL_MSR_CTX_READY_SOURCE: read_value = source_read(ready_source_reg);
      `HL_MSR_CTX_COUNT_LIMIT: read_value = {{(DATA_WIDTH - COUNT_WIDTH) {1'b0}}, limit_reg};
      `HL_MSR_CTX_PERIODS: read_value = {{(DATA_WIDTH - PERIODS_WIDTH) {1'b0}}, periods_reg};
      `HL_MSR_CTX_WINDOW_LO: read_value = window_reg[DATA_WIDTH-1:0];
      `HL_MSR_CTX_WINDOW_HI: read_value = {{(2 * DATA_WIDTH - WIDE_WIDTH) {1'b0}}, window_reg[WIDE_WIDTH-1:DATA_WIDTH]};
      `HL_MSR_CTX_OFFSET_LO: read_value = offset_reg[DATA_WIDTH-1:0];
      `HL_MSR_CTX_OFFSET_HI: read_value = {{(2 * DATA_WIDTH - WIDE_WIDTH) {offset_reg[WIDE_WIDTH-1]}},
                                           offset_reg[WIDE_WIDTH-1:DATA_WIDTH]};
      `HL_MSR_CTX_STATUS: read_value = {{(DATA_WIDTH - STATUS_WIDTH) {1'b0}}, status};
      `HL_MSR_CTX_LIVE_COUNT: read_value = {{(DATA_WIDTH - COUNT_WIDTH) {1'b0}}, live_count};
      `HL_MSR_CTX_LOST: read_value = lost_count;
      `HL_MSR_CTX_OVERRANGE: read_value = overrange_count;
      `HL_MSR_SNAP_STATUS: read_value = {sequence_reg, {(DATA_WIDTH - SEQUENCE_WIDTH - STATUS_WIDTH) {1'b0}}, snap_status};
      `HL_MSR_SNAP_COUNT: read_value = {{(DATA_WIDTH - COUNT_WIDTH) {1'b0}}, snap_count_reg};
      `HL_MSR_SNAP_SUM_0: read_value = snap_sum_reg[DATA_WIDTH-1:0];
      `HL_MSR_SNAP_SUM_1: read_value = snap_sum_reg[2*DATA_WIDTH-1:DATA_WIDTH];
      `HL_MSR_SNAP_SUM_2: read_value = {{(3 * DATA_WIDTH - SUM_WIDTH) {snap_sum_reg[SUM_WIDTH-1]}},
                                        snap_sum_reg[SUM_WIDTH-1:2*DATA_WIDTH]};
      `HL_MSR_SNAP_SQUARES_0: read_value = snap_squares_reg[DATA_WIDTH-1:0];
      `HL_MSR_SNAP_SQUARES_1: read_value = snap_squares_reg[2*DATA_WIDTH-1:DATA_WIDTH];
      `HL_MSR_SNAP_SQUARES_2: read_value = snap_squares_reg[3*DATA_WIDTH-1:2*DATA_WIDTH];
      `HL_MSR_SNAP_SQUARES_3: read_value = {{(4 * DATA_WIDTH - SQUARES_WIDTH) {1'b0}},
                                            snap_squares_reg[SQUARES_WIDTH-1:3*DATA_WIDTH]};
      `HL_MSR_SNAP_MIN_LO: read_value = snap_minimum_reg[DATA_WIDTH-1:0];
      `HL_MSR_SNAP_MIN_HI: read_value = {{(2 * DATA_WIDTH - RESULT_WIDTH) {snap_minimum_reg[RESULT_WIDTH-1]}},
                                         snap_minimum_reg[RESULT_WIDTH-1:DATA_WIDTH]};
      `HL_MSR_SNAP_MAX_LO: read_value = snap_maximum_reg[DATA_WIDTH-1:0];
      `HL_MSR_SNAP_MAX_HI: read_value = {{(2 * DATA_WIDTH - RESULT_WIDTH) {snap_maximum_reg[RESULT_WIDTH-1]}},
                                         snap_maximum_reg[RESULT_WIDTH-1:DATA_WIDTH]};
      `HL_MSR_SNAP_START_LO: read_value = snap_start_reg[DATA_WIDTH-1:0];
      `HL_MSR_SNAP_START_HI: read_value = {{(2 * DATA_WIDTH - TIME_WIDTH) {1'b0}},
                                           snap_start_reg[TIME_WIDTH-1:DATA_WIDTH]};
      `HL_MSR_SNAP_END_LO: read_value = snap_end_reg[DATA_WIDTH-1:0];
      `HL_MSR_SNAP_END_HI: read_value = {{(2 * DATA_WIDTH - TIME_WIDTH) {1'b0}},
                                         snap_end_reg[TIME_WIDTH-1:DATA_WIDTH]};
      `HL_MSR_SNAP_LOST: read_value = snap_lost_reg;
      `HL_MSR_SNAP_OVERRANGE: read_value = snap_overrange_reg;
      default: read_value = {DATA_WIDTH{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      read_data_reg <= {DATA_WIDTH{1'b0}};
    end else if (read) begin
      read_data_reg <= read_value;
    end
  end

  assign read_data = read_data_reg;
  assign mode = mode_reg;
  assign start_source = start_source_reg;
  assign stop_source = stop_source_reg;
  assign ready_source = ready_source_reg;
  assign limit = limit_reg;
  assign periods = periods_reg;
  assign window_length = window_reg;
  assign result_offset = offset_reg;
  assign start_command = start_command_reg;
  assign stop_command = stop_command_reg;
  assign running = running_reg;
  assign snapshot_event = snapshot_event_reg;

  // Unwritable bits of the merged words
  wire unused_words = ^{mode_word[DATA_WIDTH-1:MODE_WIDTH], limit_word[DATA_WIDTH-1:COUNT_WIDTH],
                        periods_word[DATA_WIDTH-1:PERIODS_WIDTH], window_high_word[DATA_WIDTH-1:HIGH_WIDTH],
                        offset_high_word[DATA_WIDTH-1:HIGH_WIDTH]};


endmodule
