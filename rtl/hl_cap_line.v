// Capture line search

`include "hl_defs.vh"

module hl_cap_line (
    input                        clk,
    input                        rst_n,
    input                        flush,
    input                        sample_valid,
    input  [       `HL_TAPS-1:0] tap_data,
    input  [ `HL_CODE_WIDTH-1:0] window,
    input  [`HL_GUARD_WIDTH-1:0] guard,
    output                       active,
    output                       rising_found,
    output [ `HL_CODE_WIDTH-1:0] rising_code,
    output                       rising_miss,
    output                       rising_cal_hit,
    output [ `HL_CODE_WIDTH-1:0] rising_cal_code,
    output                       falling_found,
    output [ `HL_CODE_WIDTH-1:0] falling_code,
    output                       falling_miss,
    output                       falling_cal_hit,
    output [ `HL_CODE_WIDTH-1:0] falling_cal_code
);

  localparam integer POLARITIES = 2;
  localparam integer RISING = 0;
  localparam integer FALLING = 1;
  localparam integer GUARD_CODES = (1 << `HL_GUARD_WIDTH) - 1;

  reg                                  data_rst_n_reg;

  // Input stage
  reg  [                 `HL_TAPS-1:0] tap_reg;
  reg  [           `HL_CODE_WIDTH-1:0] window_reg;
  reg  [          `HL_GUARD_WIDTH-1:0] guard_reg;
  reg                                  tap_valid_reg;

  // Filter stage
  reg  [                 `HL_TAPS-1:0] filtered_reg;
  reg  [           `HL_CODE_WIDTH-1:0] full_window_reg;
  reg  [           `HL_CODE_WIDTH-1:0] effective_window_reg[0:POLARITIES-1];
  reg                                  filtered_valid_reg;

  // Search stages
  reg  [               POLARITIES-1:0] above_window_reg;
  reg                                  search_valid_reg;
  reg  [               POLARITIES-1:0] miss_reg;
  reg                                  found_valid_reg;

  // Calibration stage
  reg  [               POLARITIES-1:0] lowest_found_reg;
  reg  [           `HL_CODE_WIDTH-1:0] lowest_code_reg     [0:POLARITIES-1];
  reg  [               POLARITIES-1:0] cal_hit_reg;

  wire [                 `HL_TAPS-1:0] filtered_next;
  wire [              GUARD_CODES-1:0] guard_mask;
  wire [                 `HL_TAPS-1:0] full_mask;
  wire [              GUARD_CODES-1:0] previous_rising;
  wire [              GUARD_CODES-1:0] previous_falling;
  wire [           `HL_CODE_WIDTH-1:0] reduced_window;
  wire [               POLARITIES-1:0] below_guard;
  wire [               POLARITIES-1:0] candidate_found;
  wire [POLARITIES*`HL_CODE_WIDTH-1:0] candidate_code;
  wire [               POLARITIES-1:0] lowest_found;
  wire [POLARITIES*`HL_CODE_WIDTH-1:0] lowest_code;
  wire [               POLARITIES-1:0] above_window_next;
  wire [               POLARITIES-1:0] miss_next;
  wire [               POLARITIES-1:0] cal_hit_next;

  genvar tap;
  genvar polarity;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Register the taps
  always @(posedge clk) begin
    tap_reg    <= tap_data;
    window_reg <= window;
    guard_reg  <= guard;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_reg <= 1'b0;
    end else begin
      tap_valid_reg <= sample_valid;
    end
  end

  // Filter bubbles by majority of three
  assign filtered_next[0] = tap_reg[0];
  assign filtered_next[`HL_TAPS-1] = tap_reg[`HL_TAPS-1];

  generate
    for (tap = 1; tap < `HL_TAPS - 1; tap = tap + 1) begin : g_filter
      assign filtered_next[tap] = (tap_reg[tap-1] & tap_reg[tap])
          | (tap_reg[tap] & tap_reg[tap+1])
          | (tap_reg[tap-1] & tap_reg[tap+1]);
    end
  endgenerate

  // Flag a sample with any transition, for the busy status
  assign active = |filtered_next & !(&filtered_next);

  // Find transitions below the guard in the previous sample
  generate
    for (tap = 0; tap < GUARD_CODES; tap = tap + 1) begin : g_guard
      assign guard_mask[tap] = tap < guard_reg;
      assign previous_rising[tap] = filtered_reg[tap] & !filtered_reg[tap+1];
      assign previous_falling[tap] = !filtered_reg[tap] & filtered_reg[tap+1];
    end
  endgenerate

  assign below_guard[RISING] = filtered_valid_reg & |(previous_rising & guard_mask);
  assign below_guard[FALLING] = filtered_valid_reg & |(previous_falling & guard_mask);

  // Narrow the window after a transition below the guard
  assign reduced_window = (window_reg > {{(`HL_CODE_WIDTH - `HL_GUARD_WIDTH) {1'b0}}, guard_reg})
      ? window_reg - {{(`HL_CODE_WIDTH - `HL_GUARD_WIDTH) {1'b0}}, guard_reg}
      : {`HL_CODE_WIDTH{1'b0}};

  always @(posedge clk) begin
    filtered_reg <= filtered_next;
    full_window_reg <= window_reg;
    effective_window_reg[RISING] <= below_guard[RISING] ? reduced_window : window_reg;
    effective_window_reg[FALLING] <= below_guard[FALLING] ? reduced_window : window_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      filtered_valid_reg <= 1'b0;
    end else begin
      filtered_valid_reg <= tap_valid_reg & !flush;
    end
  end

  // Decode the full window for misses
  generate
    for (tap = 0; tap < `HL_TAPS; tap = tap + 1) begin : g_full_mask
      assign full_mask[tap] = tap < full_window_reg;
    end
  endgenerate

  generate
    for (polarity = 0; polarity < POLARITIES; polarity = polarity + 1) begin : g_polarity
      wire [`HL_TAPS-1:0] transitions;
      wire [`HL_TAPS-1:0] window_mask;

      // Mark transitions of this polarity
      for (tap = 0; tap < `HL_TAPS - 1; tap = tap + 1) begin : g_transition
        if (polarity == RISING) begin : g_rising
          assign transitions[tap] = filtered_reg[tap] & !filtered_reg[tap+1];
        end else begin : g_falling
          assign transitions[tap] = !filtered_reg[tap] & filtered_reg[tap+1];
        end
      end
      assign transitions[`HL_TAPS-1] = 1'b0;

      // Decode the effective window
      for (tap = 0; tap < `HL_TAPS; tap = tap + 1) begin : g_mask
        assign window_mask[tap] = tap < effective_window_reg[polarity];
      end

      assign above_window_next[polarity] = filtered_valid_reg & |(transitions & ~full_mask);

      // Search the oldest candidate and the newest transition
      hl_priority_encoder #(
          .LOWEST(0)
      ) u_candidate (
          .clk    (clk),
          .request(transitions & window_mask),
          .found  (candidate_found[polarity]),
          .code   (candidate_code[polarity*`HL_CODE_WIDTH+:`HL_CODE_WIDTH])
      );

      hl_priority_encoder #(
          .LOWEST(1)
      ) u_lowest (
          .clk    (clk),
          .request(transitions),
          .found  (lowest_found[polarity]),
          .code   (lowest_code[polarity*`HL_CODE_WIDTH+:`HL_CODE_WIDTH])
      );

      // Count a miss only for a line that was quiet in the sample before
      assign miss_next[polarity] = search_valid_reg & above_window_reg[polarity]
          & !(found_valid_reg & lowest_found[polarity]);

      // Take a hit unless the sample before had a lower transition
      assign cal_hit_next[polarity] = found_valid_reg & lowest_found[polarity]
          & !(lowest_found_reg[polarity]
          & (lowest_code_reg[polarity] < lowest_code[polarity*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]));

      always @(posedge clk) begin
        lowest_code_reg[polarity] <= lowest_code[polarity*`HL_CODE_WIDTH+:`HL_CODE_WIDTH];
      end
    end
  endgenerate

  // Pass the sample valid along the search
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      search_valid_reg <= 1'b0;
      miss_reg <= {POLARITIES{1'b0}};
      found_valid_reg <= 1'b0;
      lowest_found_reg <= {POLARITIES{1'b0}};
      cal_hit_reg <= {POLARITIES{1'b0}};
    end else begin
      search_valid_reg <= filtered_valid_reg;
      miss_reg <= miss_next;
      found_valid_reg <= search_valid_reg;
      lowest_found_reg <= {POLARITIES{found_valid_reg}} & lowest_found;
      cal_hit_reg <= cal_hit_next;
    end
  end

  // Flag transitions above the full window
  always @(posedge clk) begin
    if (!data_rst_n_reg || flush) begin
      above_window_reg <= {POLARITIES{1'b0}};
    end else begin
      above_window_reg <= above_window_next;
    end
  end

  assign rising_found = found_valid_reg & candidate_found[RISING];
  assign rising_code = candidate_code[RISING*`HL_CODE_WIDTH+:`HL_CODE_WIDTH];
  assign rising_miss = miss_reg[RISING];
  assign rising_cal_hit = cal_hit_reg[RISING];
  assign rising_cal_code = lowest_code_reg[RISING];

  assign falling_found = found_valid_reg & candidate_found[FALLING];
  assign falling_code = candidate_code[FALLING*`HL_CODE_WIDTH+:`HL_CODE_WIDTH];
  assign falling_miss = miss_reg[FALLING];
  assign falling_cal_hit = cal_hit_reg[FALLING];
  assign falling_cal_code = lowest_code_reg[FALLING];

endmodule
