// Measurement mode rules and results

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr_mode (
    input                                   clk,
    input                                   rst_n,
    input  [     `HL_MSR_MODE_WIDTH-1:0]    mode,
    input                                   open_falling,
    input  [   `HL_MSR_PERIODS_WIDTH-1:0]   periods,
    input  [    `HL_MSR_OFFSET_WIDTH-1:0]   offset,
    input  [     `HL_MSR_COUNT_WIDTH-1:0]   limit,
    input                                   start_command,
    input                                   event_valid,
    input  [                        2:0]    event_source,
    input  [      `HL_MSR_NEAR_WIDTH-1:0]   event_time,
    input                                   event_falling,
    input                                   event_opens,
    input                                   event_host_stop,
    input  [          `HL_TIME_WIDTH-1:0]   event_host_time,
    input  [          `HL_TIME_WIDTH-1:0]   event_horizon,
    output                                  limit_end,
    output                                  acc_clear,
    output                                  acc_valid,
    output [    `HL_MSR_RESULT_WIDTH-1:0]   acc_value,
    output                                  accepting,
    output [     `HL_MSR_COUNT_WIDTH-1:0]   live_count,
    output [`HL_MSR_EVENT_COUNT_WIDTH-1:0]  overrange_count,
    output [          `HL_TIME_WIDTH-1:0]   run_start_time,
    output [          `HL_TIME_WIDTH-1:0]   run_end_time,
    output                                  run_end,
    output                                  run_end_limit
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR = `HL_MSR_NEAR_WIDTH;
  localparam integer PERIODS_WIDTH = `HL_MSR_PERIODS_WIDTH;
  localparam integer TOTAL_WIDTH = `HL_MSR_TOTAL_WIDTH;
  localparam integer SIGNED_WIDTH = `HL_MSR_SIGNED_WIDTH;
  localparam integer RESULT_WIDTH = `HL_MSR_RESULT_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_MSR_OFFSET_WIDTH;
  localparam integer COUNT_WIDTH = `HL_MSR_COUNT_WIDTH;
  localparam integer EVENT_COUNT_WIDTH = `HL_MSR_EVENT_COUNT_WIDTH;
  localparam integer HIGH_WIDTH = TIME_WIDTH - NEAR;
  localparam integer HIGH_HALF = HIGH_WIDTH / 2;
  localparam integer TOTAL_HALF = TOTAL_WIDTH / 2;
  localparam integer PART = 20;
  localparam integer MIDDLE_WIDTH = 18;
  localparam integer MIDDLE_END = NEAR + MIDDLE_WIDTH;
  localparam [HIGH_HALF-1:0] HIGH_HALF_ONE = 1;
  localparam [TOTAL_HALF-1:0] TOTAL_HALF_ONE = 1;
  localparam [PERIODS_WIDTH-1:0] PERIODS_ONE = 1;
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;
  localparam [EVENT_COUNT_WIDTH-1:0] EVENT_COUNT_ONE = 1;

  // Interval states of the armed mode
  localparam [1:0] DISARMED = 2'd0;
  localparam [1:0] ARMED = 2'd1;
  localparam [1:0] STARTED = 2'd2;

  reg                      data_rst_n_reg;

  // Mode state
  reg                      started_reg;
  reg  [              1:0] arm_state_reg;
  reg                      have_previous_reg;
  reg  [PERIODS_WIDTH-1:0] period_count_reg;
  reg                      gate_open_reg;
  reg  [  TOTAL_WIDTH-1:0] total_reg;

  reg                      started_next;
  reg  [              1:0] arm_state_next;
  reg                      have_previous_next;
  reg  [PERIODS_WIDTH-1:0] period_count_next;
  reg                      gate_open_next;
  reg  [  TOTAL_WIDTH-1:0] total_next;
  reg                      op_run_start;
  reg                      op_run_stop;
  reg                      op_capture;
  reg                      op_difference;
  reg                      op_count;

  wire                     source_window;
  wire                     source_host;
  wire                     source_stop;
  wire                     source_ready;
  wire                     source_start;
  wire                     mode_interval;
  wire                     mode_armed;
  wire                     mode_period;
  wire                     mode_frequency;
  wire                     mode_total_level;
  wire                     mode_total_window;
  wire                     total_full;
  wire                     total_carry;
  wire [  TOTAL_WIDTH-1:0] total_increment;

  // Stage 1: operation, time distance from the horizon
  reg                      op_valid_1_reg;
  reg                      op_run_start_1_reg;
  reg                      op_run_stop_1_reg;
  reg                      op_capture_1_reg;
  reg                      op_difference_1_reg;
  reg                      op_count_1_reg;
  reg  [         NEAR-1:0] distance_1_reg;
  reg  [   TIME_WIDTH-1:0] base_1_reg;
  reg  [  TOTAL_WIDTH-1:0] total_1_reg;

  // Stage 2: full time
  reg                      op_valid_2_reg;
  reg                      op_run_start_2_reg;
  reg                      op_run_stop_2_reg;
  reg                      op_capture_2_reg;
  reg                      op_difference_2_reg;
  reg                      op_count_2_reg;
  reg  [         NEAR-1:0] time_low_2_reg;
  reg  [   HIGH_WIDTH-1:0] time_high_2_reg;
  reg  [   HIGH_WIDTH-1:0] time_up_2_reg;
  reg  [   HIGH_WIDTH-1:0] time_down_2_reg;
  reg                      carry_up_2_reg;
  reg                      carry_down_2_reg;
  reg                      low_carry_2_reg;
  reg                      distance_sign_2_reg;
  reg  [  TOTAL_WIDTH-1:0] total_2_reg;

  // Stage 3: reference time
  reg  [   TIME_WIDTH-1:0] reference_reg;
  reg                      op_valid_3_reg;
  reg                      op_run_start_3_reg;
  reg                      op_run_stop_3_reg;
  reg                      op_result_3_reg;
  reg                      op_difference_3_reg;
  reg  [   TIME_WIDTH-1:0] time_3_reg;
  reg  [TIME_WIDTH-MIDDLE_END-1:0] reference_high_3_reg;
  reg  [         NEAR-1:0] raw_low_3_reg;
  reg                      raw_low_borrow_3_reg;
  reg  [MIDDLE_WIDTH-1:0]  raw_middle_3_reg;
  reg                      raw_middle_borrow_3_reg;
  reg  [MIDDLE_WIDTH-1:0]  raw_middle_borrowed_3_reg;
  reg                      raw_middle_borrowed_borrow_3_reg;
  reg  [  TOTAL_WIDTH-1:0] total_3_reg;

  // Stage 4: raw result
  reg                      op_valid_4_reg;
  reg                      op_run_start_4_reg;
  reg                      op_run_stop_4_reg;
  reg                      op_result_4_reg;
  reg  [   TIME_WIDTH-1:0] time_4_reg;
  reg  [   TIME_WIDTH-1:0] raw_4_reg;

  // Stage 5: result less the offset
  reg                      op_valid_5_reg;
  reg                      op_run_start_5_reg;
  reg                      op_run_stop_5_reg;
  reg                      op_result_5_reg;
  reg  [   TIME_WIDTH-1:0] time_5_reg;
  reg  [ SIGNED_WIDTH-1:0] result_5_reg;

  // Admission
  reg                      accepting_reg;
  reg  [  COUNT_WIDTH-1:0] live_count_reg;
  reg  [EVENT_COUNT_WIDTH-1:0] overrange_reg;
  reg  [   TIME_WIDTH-1:0] start_time_reg;
  reg  [   TIME_WIDTH-1:0] end_time_reg;
  reg                      acc_clear_reg;
  reg                      acc_valid_reg;
  reg  [ RESULT_WIDTH-1:0] acc_value_reg;
  reg                      run_end_reg;
  reg                      run_end_limit_reg;

  wire [  COUNT_WIDTH-1:0] live_count_next;
  wire                     in_range;
  wire                     take_result;
  wire                     limit_reached;
  wire [           NEAR:0] low_time;
  wire [HIGH_WIDTH-HIGH_HALF-1:0] base_upper;
  wire [    HIGH_HALF-1:0] base_lower;
  wire                     up_carry;
  wire                     down_borrow;
  wire [   HIGH_WIDTH-1:0] time_up;
  wire [   HIGH_WIDTH-1:0] time_down;
  wire [   HIGH_WIDTH-1:0] high_time;
  wire [   TIME_WIDTH-1:0] time_2;
  wire [           NEAR:0] raw_low;
  wire [   MIDDLE_WIDTH:0] middle_high;
  wire [   MIDDLE_WIDTH:0] middle_high_borrowed;
  wire [   MIDDLE_WIDTH:0] middle_up;
  wire [   MIDDLE_WIDTH:0] middle_up_borrowed;
  wire [   MIDDLE_WIDTH:0] middle_down;
  wire [   MIDDLE_WIDTH:0] middle_down_borrowed;
  wire                     middle_up_pick;
  wire                     middle_down_pick;
  wire                     middle_high_pick;
  wire [   MIDDLE_WIDTH:0] raw_middle;
  wire [   MIDDLE_WIDTH:0] raw_middle_borrowed;
  wire [MIDDLE_WIDTH-1:0]  raw_middle_picked;
  wire                     raw_middle_borrow;
  wire [TIME_WIDTH-MIDDLE_END-1:0] raw_high;
  wire [   TIME_WIDTH-1:0] raw_difference;
  wire [ SIGNED_WIDTH-1:0] raw_wide;
  wire [ SIGNED_WIDTH-1:0] offset_wide;
  wire [           PART:0] result_low;
  wire [           PART:0] result_middle;
  wire [           PART:0] result_middle_borrowed;
  wire [SIGNED_WIDTH-2*PART-1:0] result_high;
  wire [SIGNED_WIDTH-2*PART-1:0] result_high_borrowed;
  wire                     result_middle_borrow;
  wire [ SIGNED_WIDTH-1:0] result_difference;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  assign source_window = event_source == `HL_MSR_SOURCE_WINDOW;
  assign source_host = event_source == `HL_MSR_SOURCE_HOST;
  assign source_stop = event_source == `HL_MSR_SOURCE_STOP;
  assign source_ready = event_source == `HL_MSR_SOURCE_READY;
  assign source_start = event_source == `HL_MSR_SOURCE_START;
  assign mode_interval = (mode == `HL_MSR_MODE_INTERVAL) || (mode == `HL_MSR_MODE_PULSE_WIDTH);
  assign mode_armed = mode == `HL_MSR_MODE_ARMED;
  assign mode_period = mode == `HL_MSR_MODE_PERIOD;
  assign mode_frequency = mode == `HL_MSR_MODE_FREQUENCY;
  assign mode_total_level = mode == `HL_MSR_MODE_TOTAL_LEVEL;
  assign mode_total_window = mode == `HL_MSR_MODE_TOTAL_WINDOW;
  assign total_full = &total_reg;

  // Increment the total by halves, the upper half taking the carry from an AND of the lower
  assign total_carry = &total_reg[TOTAL_HALF-1:0];
  assign total_increment = {total_reg[TOTAL_WIDTH-1:TOTAL_HALF] +
                            {{(TOTAL_WIDTH - TOTAL_HALF - 1) {1'b0}}, total_carry},
                            total_reg[TOTAL_HALF-1:0] + TOTAL_HALF_ONE};

  // Apply the rules of the mode to each event in time order
  always @* begin
    started_next = started_reg;
    arm_state_next = arm_state_reg;
    have_previous_next = have_previous_reg;
    period_count_next = period_count_reg;
    gate_open_next = gate_open_reg;
    total_next = total_reg;
    op_run_start = 1'b0;
    op_run_stop = 1'b0;
    op_capture = 1'b0;
    op_difference = 1'b0;
    op_count = 1'b0;

    if (event_valid) begin
      if (source_host) begin
        if (event_host_stop) begin
          op_run_stop = 1'b1;
        end else begin
          op_run_start = 1'b1;
          started_next = 1'b0;
          arm_state_next = DISARMED;
          have_previous_next = 1'b0;
          period_count_next = {PERIODS_WIDTH{1'b0}};
          gate_open_next = 1'b0;
          total_next = {TOTAL_WIDTH{1'b0}};
        end
      end

      if (source_window && gate_open_reg) begin
        op_count = 1'b1;
        gate_open_next = 1'b0;
      end

      if (source_stop) begin
        if (mode_interval && started_reg) begin
          op_difference = 1'b1;
          started_next = 1'b0;
        end
        if (mode_armed && (arm_state_reg == STARTED)) begin
          op_difference = 1'b1;
          arm_state_next = DISARMED;
        end
      end

      if (source_ready) begin
        if (mode_armed && (arm_state_reg == DISARMED)) begin
          arm_state_next = ARMED;
        end
        if (mode_total_level) begin
          if (event_falling == open_falling) begin
            if (!gate_open_reg) begin
              gate_open_next = 1'b1;
              total_next = {TOTAL_WIDTH{1'b0}};
            end
          end else if (gate_open_reg) begin
            op_count = 1'b1;
            gate_open_next = 1'b0;
          end
        end
        if (mode_total_window && event_opens) begin
          gate_open_next = 1'b1;
          total_next = {TOTAL_WIDTH{1'b0}};
        end
      end

      if (source_start) begin
        if (mode_interval) begin
          op_capture = 1'b1;
          started_next = 1'b1;
        end
        if (mode_armed && (arm_state_reg != DISARMED)) begin
          op_capture = 1'b1;
          arm_state_next = STARTED;
        end
        if (mode_period) begin
          op_difference = have_previous_reg;
          op_capture = 1'b1;
          have_previous_next = 1'b1;
        end
        if (mode_frequency) begin
          if (!have_previous_reg) begin
            op_capture = 1'b1;
            have_previous_next = 1'b1;
            period_count_next = {PERIODS_WIDTH{1'b0}};
          end else if (period_count_reg + PERIODS_ONE == periods) begin
            op_difference = 1'b1;
            op_capture = 1'b1;
            period_count_next = {PERIODS_WIDTH{1'b0}};
          end else begin
            period_count_next = period_count_reg + PERIODS_ONE;
          end
        end
        if ((mode_total_level || mode_total_window) && gate_open_reg && !total_full) begin
          total_next = total_increment;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      arm_state_reg <= DISARMED;
      have_previous_reg <= 1'b0;
      period_count_reg <= {PERIODS_WIDTH{1'b0}};
      gate_open_reg <= 1'b0;
      total_reg <= {TOTAL_WIDTH{1'b0}};
    end else begin
      started_reg <= started_next;
      arm_state_reg <= arm_state_next;
      have_previous_reg <= have_previous_next;
      period_count_reg <= period_count_next;
      gate_open_reg <= gate_open_next;
      total_reg <= total_next;
    end
  end

  // Stage 1: keep the operation and the time as a distance from the horizon
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_1_reg <= 1'b0;
      op_run_start_1_reg <= 1'b0;
      op_run_stop_1_reg <= 1'b0;
      op_capture_1_reg <= 1'b0;
      op_difference_1_reg <= 1'b0;
      op_count_1_reg <= 1'b0;
      distance_1_reg <= {NEAR{1'b0}};
      base_1_reg <= {TIME_WIDTH{1'b0}};
    end else begin
      op_valid_1_reg <= op_run_start || op_run_stop || op_capture || op_difference || op_count;
      op_run_start_1_reg <= op_run_start;
      op_run_stop_1_reg <= op_run_stop;
      op_capture_1_reg <= op_capture;
      op_difference_1_reg <= op_difference;
      op_count_1_reg <= op_count;
      if (source_host) begin
        distance_1_reg <= {NEAR{1'b0}};
        base_1_reg <= event_host_time;
      end else begin
        distance_1_reg <= event_time - event_horizon[NEAR-1:0];
        base_1_reg <= event_horizon;
      end
    end
  end

  // Keep the total
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      total_1_reg <= {TOTAL_WIDTH{1'b0}};
    end else begin
      total_1_reg <= total_reg;
    end
  end

  // Stage 2: rebuild the full time from the horizon
  // Add the distance to the low bits only, and keep the upper bits of the base
  // with their increment and decrement, so that the carry and the sign of the
  // distance just pick one of the three in stage 3. The 58-bit add missed the
  // clock in one stage.
  assign low_time = {1'b0, base_1_reg[NEAR-1:0]} + {1'b0, distance_1_reg};

  // Step the upper bits by halves, with the carry and borrow of the lower half from an AND and a NOR
  assign base_upper = base_1_reg[TIME_WIDTH-1:NEAR+HIGH_HALF];
  assign base_lower = base_1_reg[NEAR+HIGH_HALF-1:NEAR];
  assign up_carry = &base_lower;
  assign down_borrow = ~|base_lower;
  assign time_up = {base_upper + {{(HIGH_WIDTH - HIGH_HALF - 1) {1'b0}}, up_carry}, base_lower + HIGH_HALF_ONE};
  assign time_down = {base_upper - {{(HIGH_WIDTH - HIGH_HALF - 1) {1'b0}}, down_borrow}, base_lower - HIGH_HALF_ONE};

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_2_reg <= 1'b0;
      op_run_start_2_reg <= 1'b0;
      op_run_stop_2_reg <= 1'b0;
      op_capture_2_reg <= 1'b0;
      op_difference_2_reg <= 1'b0;
      op_count_2_reg <= 1'b0;
      time_high_2_reg <= {HIGH_WIDTH{1'b0}};
      time_up_2_reg <= {HIGH_WIDTH{1'b0}};
      time_down_2_reg <= {HIGH_WIDTH{1'b0}};
      carry_up_2_reg <= 1'b0;
      carry_down_2_reg <= 1'b0;
      low_carry_2_reg <= 1'b0;
      distance_sign_2_reg <= 1'b0;
    end else begin
      op_valid_2_reg <= op_valid_1_reg;
      op_run_start_2_reg <= op_run_start_1_reg;
      op_run_stop_2_reg <= op_run_stop_1_reg;
      op_capture_2_reg <= op_capture_1_reg;
      op_difference_2_reg <= op_difference_1_reg;
      op_count_2_reg <= op_count_1_reg;
      time_high_2_reg <= base_1_reg[TIME_WIDTH-1:NEAR];
      time_up_2_reg <= time_up;
      time_down_2_reg <= time_down;
      carry_up_2_reg <= low_time[NEAR] && !distance_1_reg[NEAR-1];
      carry_down_2_reg <= !low_time[NEAR] && distance_1_reg[NEAR-1];
      low_carry_2_reg <= low_time[NEAR];
      distance_sign_2_reg <= distance_1_reg[NEAR-1];
    end
  end

  // Keep the low time and the total
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      time_low_2_reg <= {NEAR{1'b0}};
      total_2_reg <= {TOTAL_WIDTH{1'b0}};
    end else begin
      time_low_2_reg <= low_time[NEAR-1:0];
      total_2_reg <= total_1_reg;
    end
  end

  // Pick the upper bits by the carry less the sign
  assign high_time = carry_up_2_reg ? time_up_2_reg : (carry_down_2_reg ? time_down_2_reg : time_high_2_reg);
  assign time_2 = {high_time, time_low_2_reg};

  // Stage 3: pair the time with the reference it ends, then take it as the new one
  // Subtract the low 22 bits of the reference here, and the next 18 bits for
  // either borrow, so that stage 4 is left the top 18 bits and a pick. The
  // next 18 bits are subtracted from each of the three upper values and picked
  // after by AND and OR, from a carry and sign of their own, because the pick
  // of the full time drives 36 bits and is late. Synthesis would move a
  // multiplexer of the differences to their input.
  assign raw_low = {1'b0, time_low_2_reg} - {1'b0, reference_reg[NEAR-1:0]};
  assign middle_high = {1'b0, time_high_2_reg[MIDDLE_WIDTH-1:0]} - {1'b0, reference_reg[MIDDLE_END-1:NEAR]};
  assign middle_high_borrowed = {1'b0, time_high_2_reg[MIDDLE_WIDTH-1:0]} + {1'b0, ~reference_reg[MIDDLE_END-1:NEAR]};
  assign middle_up = {1'b0, time_up_2_reg[MIDDLE_WIDTH-1:0]} - {1'b0, reference_reg[MIDDLE_END-1:NEAR]};
  assign middle_up_borrowed = {1'b0, time_up_2_reg[MIDDLE_WIDTH-1:0]} + {1'b0, ~reference_reg[MIDDLE_END-1:NEAR]};
  assign middle_down = {1'b0, time_down_2_reg[MIDDLE_WIDTH-1:0]} - {1'b0, reference_reg[MIDDLE_END-1:NEAR]};
  assign middle_down_borrowed = {1'b0, time_down_2_reg[MIDDLE_WIDTH-1:0]} +
                                {1'b0, ~reference_reg[MIDDLE_END-1:NEAR]};
  assign middle_up_pick = low_carry_2_reg && !distance_sign_2_reg;
  assign middle_down_pick = !low_carry_2_reg && distance_sign_2_reg;
  assign middle_high_pick = low_carry_2_reg == distance_sign_2_reg;
  assign raw_middle = ({(MIDDLE_WIDTH + 1) {middle_up_pick}} & middle_up) |
                      ({(MIDDLE_WIDTH + 1) {middle_down_pick}} & middle_down) |
                      ({(MIDDLE_WIDTH + 1) {middle_high_pick}} & middle_high);
  assign raw_middle_borrowed = ({(MIDDLE_WIDTH + 1) {middle_up_pick}} & middle_up_borrowed) |
                               ({(MIDDLE_WIDTH + 1) {middle_down_pick}} & middle_down_borrowed) |
                               ({(MIDDLE_WIDTH + 1) {middle_high_pick}} & middle_high_borrowed);

  always @(posedge clk) begin
    if (!rst_n) begin
      reference_reg <= {TIME_WIDTH{1'b0}};
      op_valid_3_reg <= 1'b0;
      op_run_start_3_reg <= 1'b0;
      op_run_stop_3_reg <= 1'b0;
      op_result_3_reg <= 1'b0;
      op_difference_3_reg <= 1'b0;
      raw_middle_borrowed_3_reg <= {MIDDLE_WIDTH{1'b0}};
      raw_middle_borrowed_borrow_3_reg <= 1'b0;
    end else begin
      if (op_capture_2_reg) begin
        reference_reg <= time_2;
      end
      op_valid_3_reg <= op_valid_2_reg;
      op_run_start_3_reg <= op_run_start_2_reg;
      op_run_stop_3_reg <= op_run_stop_2_reg;
      op_result_3_reg <= op_difference_2_reg || op_count_2_reg;
      op_difference_3_reg <= op_difference_2_reg;
      raw_middle_borrowed_3_reg <= raw_middle_borrowed[MIDDLE_WIDTH-1:0];
      raw_middle_borrowed_borrow_3_reg <= !raw_middle_borrowed[MIDDLE_WIDTH];
    end
  end

  // Keep the time, the reference top and the low and middle differences
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      time_3_reg <= {TIME_WIDTH{1'b0}};
      reference_high_3_reg <= {(TIME_WIDTH - MIDDLE_END) {1'b0}};
      raw_low_3_reg <= {NEAR{1'b0}};
      raw_low_borrow_3_reg <= 1'b0;
      raw_middle_3_reg <= {MIDDLE_WIDTH{1'b0}};
      raw_middle_borrow_3_reg <= 1'b0;
      total_3_reg <= {TOTAL_WIDTH{1'b0}};
    end else begin
      time_3_reg <= time_2;
      reference_high_3_reg <= reference_reg[TIME_WIDTH-1:MIDDLE_END];
      raw_low_3_reg <= raw_low[NEAR-1:0];
      raw_low_borrow_3_reg <= raw_low[NEAR];
      raw_middle_3_reg <= raw_middle[MIDDLE_WIDTH-1:0];
      raw_middle_borrow_3_reg <= raw_middle[MIDDLE_WIDTH];
      total_3_reg <= total_2_reg;
    end
  end

  // Stage 4: raw result, a time difference or a count
  // The borrow of the low part picks the middle part, and the top bits take the
  // borrow of the middle part in.
  assign raw_middle_picked = raw_low_borrow_3_reg ? raw_middle_borrowed_3_reg : raw_middle_3_reg;
  assign raw_middle_borrow = raw_low_borrow_3_reg ? raw_middle_borrowed_borrow_3_reg : raw_middle_borrow_3_reg;
  assign raw_high = time_3_reg[TIME_WIDTH-1:MIDDLE_END] - reference_high_3_reg -
                    {{(TIME_WIDTH - MIDDLE_END - 1) {1'b0}}, raw_middle_borrow};
  assign raw_difference = {raw_high, raw_middle_picked, raw_low_3_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_4_reg <= 1'b0;
      op_run_start_4_reg <= 1'b0;
      op_run_stop_4_reg <= 1'b0;
      op_result_4_reg <= 1'b0;
    end else begin
      op_valid_4_reg <= op_valid_3_reg;
      op_run_start_4_reg <= op_run_start_3_reg;
      op_run_stop_4_reg <= op_run_stop_3_reg;
      op_result_4_reg <= op_result_3_reg;
    end
  end

  // Keep the time and the raw result
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      time_4_reg <= {TIME_WIDTH{1'b0}};
      raw_4_reg <= {TIME_WIDTH{1'b0}};
    end else begin
      time_4_reg <= time_3_reg;
      if (op_difference_3_reg) begin
        raw_4_reg <= raw_difference;
      end else begin
        raw_4_reg <= {{(TIME_WIDTH - TOTAL_WIDTH) {1'b0}}, total_3_reg};
      end
    end
  end

  // Stage 5: subtract the offset in parts of 20 bits
  // Each upper part is formed without and with a borrow, as a - b and a + ~b,
  // and the borrow out of the part below picks one by AND and OR. Synthesis
  // folds a multiplexer of the two into one subtract with a borrow in, which is
  // the long chain again.
  assign raw_wide = {{(SIGNED_WIDTH - TIME_WIDTH) {1'b0}}, raw_4_reg};
  assign offset_wide = {{(SIGNED_WIDTH - OFFSET_WIDTH) {offset[OFFSET_WIDTH-1]}}, offset};
  assign result_low = {1'b0, raw_wide[PART-1:0]} - {1'b0, offset_wide[PART-1:0]};
  assign result_middle = {1'b0, raw_wide[2*PART-1:PART]} - {1'b0, offset_wide[2*PART-1:PART]};
  assign result_middle_borrowed = {1'b0, raw_wide[2*PART-1:PART]} + {1'b0, ~offset_wide[2*PART-1:PART]};
  assign result_high = raw_wide[SIGNED_WIDTH-1:2*PART] - offset_wide[SIGNED_WIDTH-1:2*PART];
  assign result_high_borrowed = raw_wide[SIGNED_WIDTH-1:2*PART] + ~offset_wide[SIGNED_WIDTH-1:2*PART];
  assign result_middle_borrow = (result_low[PART] && !result_middle_borrowed[PART]) ||
                                (!result_low[PART] && result_middle[PART]);
  assign result_difference = {({(SIGNED_WIDTH - 2 * PART) {result_middle_borrow}} & result_high_borrowed) |
                              ({(SIGNED_WIDTH - 2 * PART) {!result_middle_borrow}} & result_high),
                              ({PART{result_low[PART]}} & result_middle_borrowed[PART-1:0]) |
                              ({PART{!result_low[PART]}} & result_middle[PART-1:0]),
                              result_low[PART-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_5_reg <= 1'b0;
      op_run_start_5_reg <= 1'b0;
      op_run_stop_5_reg <= 1'b0;
      op_result_5_reg <= 1'b0;
    end else begin
      op_valid_5_reg <= op_valid_4_reg;
      op_run_start_5_reg <= op_run_start_4_reg;
      op_run_stop_5_reg <= op_run_stop_4_reg;
      op_result_5_reg <= op_result_4_reg;
    end
  end

  // Keep the time and the result
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      time_5_reg <= {TIME_WIDTH{1'b0}};
      result_5_reg <= {SIGNED_WIDTH{1'b0}};
    end else begin
      time_5_reg <= time_4_reg;
      result_5_reg <= result_difference;
    end
  end

  // Admit results into the run until the limit
  assign in_range = (result_5_reg[SIGNED_WIDTH-1:RESULT_WIDTH-1] == {(SIGNED_WIDTH - RESULT_WIDTH + 1) {1'b0}}) ||
                    (result_5_reg[SIGNED_WIDTH-1:RESULT_WIDTH-1] == {(SIGNED_WIDTH - RESULT_WIDTH + 1) {1'b1}});
  assign take_result = op_valid_5_reg && op_result_5_reg && accepting_reg && in_range;
  assign live_count_next = live_count_reg + COUNT_ONE;
  assign limit_reached = take_result && (live_count_next == limit);

  always @(posedge clk) begin
    if (!rst_n) begin
      accepting_reg <= 1'b0;
      acc_clear_reg <= 1'b0;
      acc_valid_reg <= 1'b0;
      run_end_reg <= 1'b0;
      run_end_limit_reg <= 1'b0;
    end else begin
      acc_clear_reg <= 1'b0;
      acc_valid_reg <= take_result;
      run_end_reg <= 1'b0;
      if (!start_command) begin
        if (op_valid_5_reg && op_run_start_5_reg) begin
          accepting_reg <= 1'b1;
          acc_clear_reg <= 1'b1;
        end else if (op_valid_5_reg && op_run_stop_5_reg && accepting_reg) begin
          accepting_reg <= 1'b0;
          run_end_reg <= 1'b1;
          run_end_limit_reg <= 1'b0;
        end else if (limit_reached) begin
          accepting_reg <= 1'b0;
          run_end_reg <= 1'b1;
          run_end_limit_reg <= 1'b1;
        end
      end
    end
  end

  // Count the run and keep its times and the result for the accumulator
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      live_count_reg <= {COUNT_WIDTH{1'b0}};
      overrange_reg <= {EVENT_COUNT_WIDTH{1'b0}};
      start_time_reg <= {TIME_WIDTH{1'b0}};
      end_time_reg <= {TIME_WIDTH{1'b0}};
      acc_value_reg <= {RESULT_WIDTH{1'b0}};
    end else begin
      acc_value_reg <= result_5_reg[RESULT_WIDTH-1:0];
      if (start_command) begin
        live_count_reg <= {COUNT_WIDTH{1'b0}};
        overrange_reg <= {EVENT_COUNT_WIDTH{1'b0}};
      end else if (op_valid_5_reg && op_run_start_5_reg) begin
        live_count_reg <= {COUNT_WIDTH{1'b0}};
        overrange_reg <= {EVENT_COUNT_WIDTH{1'b0}};
        start_time_reg <= time_5_reg;
      end else if (op_valid_5_reg && op_run_stop_5_reg && accepting_reg) begin
        end_time_reg <= time_5_reg;
      end else if (take_result) begin
        live_count_reg <= live_count_next;
        if (limit_reached) begin
          end_time_reg <= time_5_reg;
        end
      end else if (op_valid_5_reg && op_result_5_reg && accepting_reg && !(&overrange_reg)) begin
        overrange_reg <= overrange_reg + EVENT_COUNT_ONE;
      end
    end
  end

  assign limit_end = run_end_reg && run_end_limit_reg;
  assign acc_clear = acc_clear_reg;
  assign acc_valid = acc_valid_reg;
  assign acc_value = acc_value_reg;
  assign accepting = accepting_reg;
  assign live_count = live_count_reg;
  assign overrange_count = overrange_reg;
  assign run_start_time = start_time_reg;
  assign run_end_time = end_time_reg;
  assign run_end = run_end_reg;
  assign run_end_limit = run_end_limit_reg;

endmodule
