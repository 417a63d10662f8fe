// Coincidence counters

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_coinc #(
    parameter integer CHANNELS = 16
) (
    input                                                   clk,
    input                                                   rst_n,
    input                                                   flush,
    input  [                   `HL_HST_WINDOW_WIDTH-1:0]    window,
    input  [           `HL_HST_COUNTERS*CHANNELS-1:0]       mask,
    input  [                    `HL_HST_COUNTERS-1:0]       rising,
    input  [                    `HL_HST_COUNTERS-1:0]       falling,
    input                                                   run_set,
    input                                                   run_clear,
    input  [                     `HL_HST_NEAR_WIDTH-1:0]    open_near,
    input  [                     `HL_HST_NEAR_WIDTH-1:0]    close_near,
    input                                                   clear,
    input  [                               CHANNELS-1:0]    event_valid,
    input  [                               CHANNELS-1:0]    event_falling,
    input  [                CHANNELS*`HL_TIME_WIDTH-1:0]    event_time,
    input  [                         `HL_TIME_WIDTH-1:0]    horizon,
    output [`HL_HST_COUNTERS*`HL_HST_COUNTER_WIDTH-1:0]     counts,
    output [                  `HL_HST_COUNTER_WIDTH-1:0]    lost,
    output                                                  running,
    output                                                  busy,
    output                                                  idle_event
);

  localparam integer COUNTERS = `HL_HST_COUNTERS;
  localparam integer NEAR_WIDTH = `HL_HST_NEAR_WIDTH;
  localparam integer WINDOW_WIDTH = `HL_HST_WINDOW_WIDTH;
  localparam integer AGE_WIDTH = `HL_HST_AGE_WIDTH;
  localparam integer COUNTER_WIDTH = `HL_HST_COUNTER_WIDTH;
  localparam integer PAIRS = CHANNELS * CHANNELS;
  localparam [AGE_WIDTH-1:0] AGE_STALE = {AGE_WIDTH{1'b1}};
  localparam [AGE_WIDTH-1:0] AGE_ONE = 1;
  localparam integer SIGN_WIDTH = NEAR_WIDTH;
  localparam integer SIGN_PART_WIDTH = 8;
  localparam integer SIGN_LOW_PARTS = 2;

  `include "hl_sign.vh"

  // Intake
  wire [                 CHANNELS-1:0] take;
  wire [                 CHANNELS-1:0] wanted;
  wire                                 active;
  reg  [                 CHANNELS-1:0] union_mask;
  integer                              counter_index;

  // Steps
  wire [                 CHANNELS-1:0] step_valid;
  wire [                 CHANNELS-1:0] step_falling;
  wire [      CHANNELS*NEAR_WIDTH-1:0] step_time;
  wire [      CHANNELS*NEAR_WIDTH-1:0] step_floor;
  wire [                          4:0] lost_step;
  wire                                 step_empty;
  wire                                 step_any;

  reg  [               NEAR_WIDTH-1:0] window_limit_reg;

  // Latest edge per channel and polarity, index 2 * channel + falling
  reg  [   2*CHANNELS*NEAR_WIDTH-1:0]  last_time_reg;
  reg  [    2*CHANNELS*AGE_WIDTH-1:0]  last_age_reg;
  reg  [               2*CHANNELS-1:0] last_seen_reg;

  // Compares of a step, index CHANNELS * i + j for edge i against edge or channel j
  wire [                    PAIRS-1:0] order;
  wire [                    PAIRS-1:0] near;
  wire [                  2*PAIRS-1:0] near_last;
  reg                                  check_valid_reg;
  reg  [                 CHANNELS-1:0] check_edge_reg;
  reg  [                 CHANNELS-1:0] check_falling_reg;
  reg  [                    PAIRS-1:0] check_order_reg;
  reg  [                    PAIRS-1:0] check_near_reg;
  reg  [                  2*PAIRS-1:0] check_last_reg;

  // Decisions
  reg  [      COUNTERS*2*CHANNELS-1:0] used_reg;
  reg  [      COUNTERS*2*CHANNELS-1:0] used_next;
  reg  [                 COUNTERS-1:0] found;
  reg  [                 COUNTERS-1:0] found_reg;
  reg  [                 CHANNELS-1:0] candidate;
  reg  [                 CHANNELS-1:0] complete;
  reg  [                 CHANNELS-1:0] first;
  reg  [                 CHANNELS-1:0] spent;
  reg                                  edge_ok;
  reg                                  all_ok;
  reg                                  earlier;
  integer                              edge_index;
  integer                              lane_index;
  integer                              polarity;
  reg                                  busy_reg;
  wire                                 work_left;

  // Take only the channels that some counter watches
  always @(*) begin
    union_mask = {CHANNELS{1'b0}};
    for (counter_index = 0; counter_index < COUNTERS; counter_index = counter_index + 1) begin
      union_mask = union_mask | mask[counter_index*CHANNELS+:CHANNELS];
    end
  end

  assign wanted = take & union_mask;

  hl_hst_intake #(
      .CHANNELS(CHANNELS)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .run_set    (run_set),
      .run_clear  (run_clear),
      .open_near  (open_near),
      .close_near (close_near),
      .event_valid(event_valid),
      .event_time (event_time),
      .take       (take),
      .running    (running),
      .active     (active)
  );

  hl_hst_step #(
      .CHANNELS(CHANNELS)
  ) u_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .take         (wanted),
      .event_falling(event_falling),
      .event_time   (event_time),
      .horizon      (horizon),
      .window_limit (window_limit_reg),
      .step_valid   (step_valid),
      .step_falling (step_falling),
      .step_time    (step_time),
      .step_floor   (step_floor),
      .lost_step    (lost_step),
      .empty        (step_empty)
  );

  assign step_any = |step_valid;

  // Window plus one, over the compare width
  always @(posedge clk) begin
    if (!rst_n) begin
      window_limit_reg <= {{(NEAR_WIDTH - 1) {1'b0}}, 1'b1};
    end else begin
      window_limit_reg <= {{(NEAR_WIDTH - WINDOW_WIDTH) {1'b0}}, window} + {{(NEAR_WIDTH - 1) {1'b0}}, 1'b1};
    end
  end

  // Compare the edges of the step with each other and with the latest edges
  // before it. An edge that precedes another is never later, so each
  // difference below is small and positive where it is used. The floor of an
  // edge is its time less the window and one, so an edge j lies within the
  // window of edge i when floor i - time j is negative.
  genvar edge_i;
  genvar edge_j;
  generate
    for (edge_i = 0; edge_i < CHANNELS; edge_i = edge_i + 1) begin : g_edge
      for (edge_j = 0; edge_j < CHANNELS; edge_j = edge_j + 1) begin : g_with
        // Edge j comes at or before edge i
        if (edge_i == edge_j) begin : g_self
          assign order[CHANNELS*edge_i+edge_j] = step_valid[edge_j];
        end else begin : g_other
          assign order[CHANNELS*edge_i+edge_j] =
              step_valid[edge_j] && sign_negative(step_time[edge_j*NEAR_WIDTH+:NEAR_WIDTH],
                                                  step_time[edge_i*NEAR_WIDTH+:NEAR_WIDTH], (edge_j < edge_i));
        end

        assign near[CHANNELS*edge_i+edge_j] =
            sign_negative(step_floor[edge_i*NEAR_WIDTH+:NEAR_WIDTH],
                          step_time[edge_j*NEAR_WIDTH+:NEAR_WIDTH], 1'b0);
        assign near_last[2*(CHANNELS*edge_i+edge_j)] =
            last_seen_reg[2*edge_j] && (last_age_reg[(2*edge_j)*AGE_WIDTH+:AGE_WIDTH] != AGE_STALE) &&
            sign_negative(step_floor[edge_i*NEAR_WIDTH+:NEAR_WIDTH],
                          last_time_reg[(2*edge_j)*NEAR_WIDTH+:NEAR_WIDTH], 1'b0);
        assign near_last[2*(CHANNELS*edge_i+edge_j)+1] =
            last_seen_reg[2*edge_j+1] && (last_age_reg[(2*edge_j+1)*AGE_WIDTH+:AGE_WIDTH] != AGE_STALE) &&
            sign_negative(step_floor[edge_i*NEAR_WIDTH+:NEAR_WIDTH],
                          last_time_reg[(2*edge_j+1)*NEAR_WIDTH+:NEAR_WIDTH], 1'b0);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= step_any;
    end
  end

  always @(posedge clk) begin
    check_edge_reg    <= step_valid;
    check_falling_reg <= step_falling;
    check_order_reg   <= order;
    check_near_reg    <= order & near;
    check_last_reg    <= near_last;
  end

  // Move the latest edges on with each step, and age them out long before a
  // low-bit difference could wrap
  genvar slot;
  generate
    for (slot = 0; slot < 2 * CHANNELS; slot = slot + 1) begin : g_last
      wire written;
      assign written = step_valid[slot/2] && (step_falling[slot/2] == ((slot % 2) == 1));

      always @(posedge clk) begin
        if (!rst_n || flush || run_set) begin
          last_seen_reg[slot] <= 1'b0;
          last_age_reg[slot*AGE_WIDTH+:AGE_WIDTH] <= AGE_STALE;
        end else if (written) begin
          last_seen_reg[slot] <= 1'b1;
          last_age_reg[slot*AGE_WIDTH+:AGE_WIDTH] <= {AGE_WIDTH{1'b0}};
        end else if (last_age_reg[slot*AGE_WIDTH+:AGE_WIDTH] != AGE_STALE) begin
          last_age_reg[slot*AGE_WIDTH+:AGE_WIDTH] <= last_age_reg[slot*AGE_WIDTH+:AGE_WIDTH] + AGE_ONE;
        end
      end

      always @(posedge clk) begin
        if (written) begin
          last_time_reg[slot*NEAR_WIDTH+:NEAR_WIDTH] <= step_time[(slot/2)*NEAR_WIDTH+:NEAR_WIDTH];
        end
      end
    end
  endgenerate

  // Decide each counter on one step. A step holds at most one edge per
  // channel, so a counter completes at most one coincidence in it: the
  // completing edge's channel has no later edge in the step.
  always @(*) begin
    used_next = used_reg;
    found = {COUNTERS{1'b0}};
    for (counter_index = 0; counter_index < COUNTERS; counter_index = counter_index + 1) begin
      for (edge_index = 0; edge_index < CHANNELS; edge_index = edge_index + 1) begin
        candidate[edge_index] = check_edge_reg[edge_index] && mask[counter_index*CHANNELS+edge_index] &&
                                (check_falling_reg[edge_index] ? falling[counter_index] : rising[counter_index]);
        all_ok = 1'b1;
        for (lane_index = 0; lane_index < CHANNELS; lane_index = lane_index + 1) begin
          edge_ok = (check_near_reg[CHANNELS*edge_index+lane_index] &&
                     (check_falling_reg[lane_index] ? falling[counter_index] : rising[counter_index])) ||
                    (rising[counter_index] && !used_reg[counter_index*2*CHANNELS+2*lane_index] &&
                     check_last_reg[2*(CHANNELS*edge_index+lane_index)]) ||
                    (falling[counter_index] && !used_reg[counter_index*2*CHANNELS+2*lane_index+1] &&
                     check_last_reg[2*(CHANNELS*edge_index+lane_index)+1]);
          all_ok = all_ok && (edge_ok || !mask[counter_index*CHANNELS+lane_index]);
        end
        complete[edge_index] = candidate[edge_index] && all_ok;
      end

      for (edge_index = 0; edge_index < CHANNELS; edge_index = edge_index + 1) begin
        earlier = 1'b0;
        for (lane_index = 0; lane_index < CHANNELS; lane_index = lane_index + 1) begin
          if (lane_index != edge_index) begin
            earlier = earlier || (complete[lane_index] && check_order_reg[CHANNELS*edge_index+lane_index]);
          end
        end
        first[edge_index] = complete[edge_index] && !earlier;
      end

      for (lane_index = 0; lane_index < CHANNELS; lane_index = lane_index + 1) begin
        spent[lane_index] = 1'b0;
        for (edge_index = 0; edge_index < CHANNELS; edge_index = edge_index + 1) begin
          spent[lane_index] = spent[lane_index] ||
                              (first[edge_index] && check_order_reg[CHANNELS*edge_index+lane_index]);
        end
      end

      found[counter_index] = check_valid_reg && (|complete);

      if (check_valid_reg) begin
        for (lane_index = 0; lane_index < CHANNELS; lane_index = lane_index + 1) begin
          for (polarity = 0; polarity < 2; polarity = polarity + 1) begin
            if (check_edge_reg[lane_index] && (check_falling_reg[lane_index] == (polarity == 1))) begin
              used_next[counter_index*2*CHANNELS+2*lane_index+polarity] =
                  found[counter_index] && spent[lane_index];
            end else begin
              used_next[counter_index*2*CHANNELS+2*lane_index+polarity] =
                  used_reg[counter_index*2*CHANNELS+2*lane_index+polarity] || found[counter_index];
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || run_set) begin
      used_reg  <= {(COUNTERS * 2 * CHANNELS) {1'b1}};
      found_reg <= {COUNTERS{1'b0}};
    end else begin
      used_reg  <= used_next;
      found_reg <= found;
    end
  end

  // Counters
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      hl_hst_counter u_count (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear || flush),
          .increment(found_reg[counter]),
          .value    (counts[counter*COUNTER_WIDTH+:COUNTER_WIDTH])
      );
    end
  endgenerate

  hl_hst_counter #(
      .STEP_WIDTH(5)
  ) u_lost (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear || flush),
      .increment(lost_step),
      .value    (lost)
  );

  // Report the work left after the close, and its end
  assign work_left = active || !step_empty || check_valid_reg || (|found_reg);
  assign busy = !running && work_left;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= busy;
    end
  end

  assign idle_event = busy_reg && !busy;

endmodule
