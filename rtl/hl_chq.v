// Channel filters and queue

`include "hl_defs.vh"

module hl_chq #(
    parameter integer CHANNEL = 0,
    parameter integer CHANNELS = 16,
    parameter integer QUEUE_DEPTH = `HL_QUEUE_DEPTH
) (
    input                                 clk,
    input                                 rst_n,
    input                                 flush,
    input                                 count_load,
    input                                 tag_valid,
    input                                 tag_falling,
    input  [          `HL_TIME_WIDTH-1:0] tag_time,
    input                                 tag_missing,
    input                                 token_in,
    input  [                         1:0] miss_count,
    input                                 active_enable,
    input                                 cal_source,
    input  [                        15:0] pending_ctrl,
    input  [     `HL_DEAD_TIME_WIDTH-1:0] pending_dead_time,
    input  [       `HL_DIVIDER_WIDTH-1:0] pending_divider,
    input  [        `HL_OFFSET_WIDTH-1:0] active_offset,
    input  [          `HL_TIME_WIDTH-1:0] wm_base,
    input  [                CHANNELS-1:0] gate_levels,
    output                                gate_level,
    output                                queue_valid,
    input                                 queue_ready,
    output [          `HL_MREC_WIDTH-1:0] queue_record,
    output [          `HL_TIME_WIDTH-1:0] queue_watermark,
    output                                lane_valid,
    output                                lane_falling,
    output [          `HL_TIME_WIDTH-1:0] lane_time,
    output                                cal_tag_valid,
    output                                cal_tag_falling,
    output [          `HL_TIME_WIDTH-1:0] cal_tag_time,
    input  [`HL_COUNTER_SELECT_WIDTH-1:0] counter_select,
    output [       `HL_COUNTER_WIDTH-1:0] counter_value,
    output [   $clog2(`HL_QUEUE_DEPTH):0] queue_level,
    output                                queue_empty,
    output                                loss_pending,
    output                                loss_event,
    output                                miss_event,
    output                                token_out,
    output                                busy
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer HALF_WIDTH = TIME_WIDTH / 2;
  localparam integer OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam integer DEAD_WIDTH = `HL_DEAD_TIME_WIDTH;
  localparam integer DIVIDER_WIDTH = `HL_DIVIDER_WIDTH;
  localparam integer GATE_WIDTH = `HL_CTRL_GATE_MSB - `HL_CTRL_GATE_LSB + 1;
  localparam integer COUNTER_WIDTH = `HL_COUNTER_WIDTH;
  localparam [DEAD_WIDTH:0] ELAPSED_ONE = 1;
  localparam [DEAD_WIDTH:0] ELAPSED_NONE = {1'b1, {DEAD_WIDTH{1'b0}}};
  localparam [DIVIDER_WIDTH-1:0] DIVIDER_ONE = 1;

  // A tag in the input stage in cycle x has capture cycle x - 16. It goes to
  // calibration when cal_source was high in any of the capture cycles j - 5
  // to j, which the history holds one clock ahead in bits 14 to 19.
  localparam integer SOURCE_HISTORY = 20;
  localparam integer SOURCE_NEWEST = 14;

  // Input stage and order clamp
  reg                                 in_valid_reg;
  reg                                 in_falling_reg;
  reg     [           TIME_WIDTH-1:0] in_time_reg;
  reg                                 in_missing_reg;
  reg                                 in_token_reg;
  reg     [                      1:0] in_miss_reg;
  reg                                 last_valid_reg;
  reg     [           TIME_WIDTH-1:0] last_time_reg;
  wire                                high_equal;
  wire                                high_less;
  wire                                low_less;
  wire                                before_last;
  wire    [           TIME_WIDTH-1:0] clamp_time;

  // Calibration source routing
  reg     [       SOURCE_HISTORY-1:0] source_history_reg;
  reg                                 route_reg;
  reg                                 cal_valid_reg;

  // Pending set
  reg                                 pending_stream_reg;
  reg                                 pending_rising_reg;
  reg                                 pending_falling_reg;
  reg                                 pending_gate_enable_reg;
  reg                                 pending_gate_polarity_reg;
  reg     [           GATE_WIDTH-1:0] pending_gate_channel_reg;
  reg     [           DEAD_WIDTH-1:0] pending_dead_time_reg;
  reg     [        DIVIDER_WIDTH-1:0] pending_divider_reg;
  reg                                 divider_changed_reg;

  // Filter stage: edge select, gate and dead time
  reg                                 filter_valid_reg;
  reg                                 filter_falling_reg;
  reg     [           TIME_WIDTH-1:0] filter_time_reg;
  reg                                 filter_token_reg;
  reg                                 rising_reg;
  reg                                 falling_reg;
  reg                                 gate_enable_reg;
  reg                                 gate_polarity_reg;
  reg     [           GATE_WIDTH-1:0] gate_channel_reg;
  reg     [           DEAD_WIDTH-1:0] dead_time_reg;
  wire                                rising_now;
  wire                                falling_now;
  wire                                gate_enable_now;
  wire                                gate_polarity_now;
  wire    [           GATE_WIDTH-1:0] gate_channel_now;
  wire    [           DEAD_WIDTH-1:0] dead_time_now;
  reg                                 gate_source_active;
  reg                                 gate_source_pending;
  wire                                gate_source;
  wire                                dead_over_active;
  wire                                dead_over_pending;
  wire                                dead_over;
  reg                                 gate_level_reg;
  reg     [             DEAD_WIDTH:0] elapsed_reg;
  wire                                edge_pass;
  wire                                gate_pass;
  wire                                dead_reached;
  wire                                dead_pass;
  wire                                filter_drop;

  // Divider stage
  reg                                 divide_valid_reg;
  reg                                 divide_falling_reg;
  reg     [           TIME_WIDTH-1:0] divide_time_reg;
  reg                                 divide_token_reg;
  reg     [        DIVIDER_WIDTH-1:0] divider_reg;
  reg                                 stream_reg;
  reg     [        DIVIDER_WIDTH-1:0] divide_count_reg;
  wire    [        DIVIDER_WIDTH-1:0] divider_now;
  wire                                stream_now;
  wire                                divide_restart;
  wire    [        DIVIDER_WIDTH-1:0] divide_count;
  wire    [        DIVIDER_WIDTH-1:0] divide_count_plus;
  wire                                divide_on;
  wire                                divide_pass;
  wire                                divide_drop;

  // Lane and queue input
  reg                                 lane_valid_reg;
  reg                                 lane_falling_reg;
  reg     [           TIME_WIDTH-1:0] lane_time_reg;
  reg                                 enqueue_valid_reg;
  reg                                 token_out_reg;
  wire                                queue_busy;

  // Counters
  wire    [        COUNTER_WIDTH-1:0] accepted_count;
  wire    [        COUNTER_WIDTH-1:0] filtered_count;
  wire    [        COUNTER_WIDTH-1:0] lost_count;
  wire    [        COUNTER_WIDTH-1:0] miss_total;
  wire    [        COUNTER_WIDTH-1:0] missing_count;
  reg     [                      1:0] filtered_increment_reg;
  reg     [        COUNTER_WIDTH-1:0] counter_value_reg;
  reg                                 miss_event_reg;

  // Watermark
  reg     [           TIME_WIDTH-1:0] watermark_base_reg;
  reg     [         OFFSET_WIDTH-1:0] watermark_offset_reg;
  reg     [           HALF_WIDTH-1:0] watermark_low_reg;
  reg                                 watermark_carry_reg;
  reg     [TIME_WIDTH-HALF_WIDTH-1:0] watermark_high_reg;
  reg     [TIME_WIDTH-HALF_WIDTH-1:0] watermark_high_up_reg;
  reg     [TIME_WIDTH-HALF_WIDTH-1:0] watermark_high_down_reg;
  reg                                 watermark_sign_reg;
  reg     [           TIME_WIDTH-1:0] watermark_reg;
  wire    [             HALF_WIDTH:0] watermark_low_sum;
  wire    [           HALF_WIDTH-1:0] offset_low;
  wire    [TIME_WIDTH-HALF_WIDTH-1:0] watermark_base_high;
  wire    [TIME_WIDTH-HALF_WIDTH-1:0] watermark_high_up;
  wire    [TIME_WIDTH-HALF_WIDTH-1:0] watermark_high_down;
  wire    [TIME_WIDTH-HALF_WIDTH-1:0] watermark_high;

  integer                             index;

  // Register the tag from the time computation. A flush also drops the tag
  // on the input in its clock, which hl_fin is discarding at the same edge.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
      in_miss_reg  <= 2'd0;
    end else begin
      in_valid_reg <= tag_valid;
      in_miss_reg  <= miss_count;
    end
  end

  // Carry the token through a flush, because the apply that sent it waits
  // for token_out
  always @(posedge clk) begin
    if (!rst_n) begin
      in_token_reg <= 1'b0;
    end else begin
      in_token_reg <= token_in;
    end
  end

  always @(posedge clk) begin
    if (tag_valid) begin
      in_falling_reg <= tag_falling;
      in_time_reg    <= tag_time;
      in_missing_reg <= tag_missing;
    end
  end

  // Clamp to the last tag's time. The sign of the 58-bit difference is the
  // XOR of both top bits with the borrow out of the 57 bits below, and that
  // borrow comes from two narrow compares in parallel, so the loop through
  // last_time_reg closes in one clock.
  assign high_equal = (in_time_reg[TIME_WIDTH-2:HALF_WIDTH] == last_time_reg[TIME_WIDTH-2:HALF_WIDTH]);
  assign high_less = (in_time_reg[TIME_WIDTH-2:HALF_WIDTH] < last_time_reg[TIME_WIDTH-2:HALF_WIDTH]);
  assign low_less = (in_time_reg[HALF_WIDTH-1:0] < last_time_reg[HALF_WIDTH-1:0]);
  assign before_last = last_valid_reg
                       && (in_time_reg[TIME_WIDTH-1] ^ last_time_reg[TIME_WIDTH-1]
                           ^ (high_less || (high_equal && low_less)));
  assign clamp_time = before_last ? last_time_reg : in_time_reg;

  // Forget the last time at a counter load, which finds the channel idle,
  // so the first tag on the new count is not held to a time from the old one
  always @(posedge clk) begin
    if (!rst_n || flush || count_load) begin
      last_valid_reg <= 1'b0;
    end else if (in_valid_reg) begin
      last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      last_time_reg <= clamp_time;
    end
  end

  // Follow cal_source over the capture window
  always @(posedge clk) begin
    if (!rst_n) begin
      source_history_reg <= {SOURCE_HISTORY{1'b0}};
      route_reg <= 1'b0;
    end else begin
      source_history_reg <= {source_history_reg[SOURCE_HISTORY-2:0], cal_source};
      route_reg <= |source_history_reg[SOURCE_HISTORY-1:SOURCE_NEWEST];
    end
  end

  // Advance to the filter stage, or to calibration. A routed tag shares the
  // filter-stage time and edge registers.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      filter_valid_reg <= 1'b0;
      cal_valid_reg <= 1'b0;
    end else begin
      filter_valid_reg <= in_valid_reg && !route_reg;
      cal_valid_reg <= in_valid_reg && route_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      filter_token_reg <= 1'b0;
    end else begin
      filter_token_reg <= in_token_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      filter_falling_reg <= in_falling_reg;
      filter_time_reg    <= clamp_time;
    end
  end

  // Copy the pending set, which is steady long before the token gets here
  // and so can be taken a clock late, to keep the ports off the filter paths.
  // The divider change is found a clock ahead for the same reason, which
  // holds because no second token follows until token_out.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_stream_reg        <= 1'b0;
      pending_rising_reg        <= 1'b1;
      pending_falling_reg       <= 1'b1;
      pending_gate_enable_reg   <= 1'b0;
      pending_gate_polarity_reg <= 1'b0;
      pending_gate_channel_reg  <= {GATE_WIDTH{1'b0}};
      pending_dead_time_reg     <= {DEAD_WIDTH{1'b0}};
      pending_divider_reg       <= {DIVIDER_WIDTH{1'b0}};
      divider_changed_reg       <= 1'b0;
    end else begin
      pending_stream_reg        <= pending_ctrl[`HL_CTRL_STREAM];
      pending_rising_reg        <= pending_ctrl[`HL_CTRL_RISING];
      pending_falling_reg       <= pending_ctrl[`HL_CTRL_FALLING];
      pending_gate_enable_reg   <= pending_ctrl[`HL_CTRL_GATE_ENABLE];
      pending_gate_polarity_reg <= pending_ctrl[`HL_CTRL_GATE_LEVEL];
      pending_gate_channel_reg  <= pending_ctrl[`HL_CTRL_GATE_MSB:`HL_CTRL_GATE_LSB];
      pending_dead_time_reg     <= pending_dead_time;
      pending_divider_reg       <= pending_divider;
      divider_changed_reg       <= (pending_divider_reg != divider_reg);
    end
  end

  // Take the filter settings with the token, which is ahead of a tag
  // beside it
  assign rising_now = filter_token_reg ? pending_rising_reg : rising_reg;
  assign falling_now = filter_token_reg ? pending_falling_reg : falling_reg;
  assign gate_enable_now = filter_token_reg ? pending_gate_enable_reg : gate_enable_reg;
  assign gate_polarity_now = filter_token_reg ? pending_gate_polarity_reg : gate_polarity_reg;
  assign gate_channel_now = filter_token_reg ? pending_gate_channel_reg : gate_channel_reg;
  assign dead_time_now = filter_token_reg ? pending_dead_time_reg : dead_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rising_reg        <= 1'b1;
      falling_reg       <= 1'b1;
      gate_enable_reg   <= 1'b0;
      gate_polarity_reg <= 1'b0;
      gate_channel_reg  <= {GATE_WIDTH{1'b0}};
      dead_time_reg     <= {DEAD_WIDTH{1'b0}};
    end else begin
      rising_reg        <= rising_now;
      falling_reg       <= falling_now;
      gate_enable_reg   <= gate_enable_now;
      gate_polarity_reg <= gate_polarity_now;
      gate_channel_reg  <= gate_channel_now;
      dead_time_reg     <= dead_time_now;
    end
  end

  // Select the gate level for the settings in force and for the pending
  // ones, low for a channel not built. The token only picks between the two
  // results, so it stays off the compare and the channel mux.
  always @* begin
    gate_source_active = 1'b0;
    gate_source_pending = 1'b0;
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (gate_channel_reg == index[GATE_WIDTH-1:0]) begin
        gate_source_active = gate_levels[index];
      end
      if (pending_gate_channel_reg == index[GATE_WIDTH-1:0]) begin
        gate_source_pending = gate_levels[index];
      end
    end
  end

  assign gate_source = filter_token_reg ? gate_source_pending : gate_source_active;

  // Compare the elapsed clocks with both dead times
  assign dead_over_active = (dead_time_reg == {DEAD_WIDTH{1'b0}}) || (elapsed_reg > {1'b0, dead_time_reg});
  assign dead_over_pending = (pending_dead_time_reg == {DEAD_WIDTH{1'b0}})
                             || (elapsed_reg > {1'b0, pending_dead_time_reg});
  assign dead_over = filter_token_reg ? dead_over_pending : dead_over_active;

  // Apply edge select, gate and dead time
  assign edge_pass = filter_falling_reg ? falling_now : rising_now;
  assign gate_pass = !gate_enable_now || (gate_source == gate_polarity_now);
  assign dead_reached = filter_valid_reg && edge_pass && gate_pass;
  assign dead_pass = dead_reached && dead_over;
  assign filter_drop = filter_valid_reg && !dead_pass;

  // Count clocks since the last tag that passed the dead time, up to a value
  // no setting reaches
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      elapsed_reg <= ELAPSED_NONE;
    end else if (dead_pass) begin
      elapsed_reg <= ELAPSED_ONE;
    end else if (!elapsed_reg[DEAD_WIDTH]) begin
      elapsed_reg <= elapsed_reg + ELAPSED_ONE;
    end
  end

  // Follow this channel's edges for the other channels' gates
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gate_level_reg <= 1'b0;
    end else if (filter_valid_reg) begin
      gate_level_reg <= !filter_falling_reg;
    end
  end

  // Advance to the divider
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      divide_valid_reg <= 1'b0;
    end else begin
      divide_valid_reg <= dead_pass;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      divide_token_reg <= 1'b0;
    end else begin
      divide_token_reg <= filter_token_reg;
    end
  end

  always @(posedge clk) begin
    if (dead_pass) begin
      divide_falling_reg <= filter_falling_reg;
      divide_time_reg    <= filter_time_reg;
    end
  end

  // Take the divider and stream settings with the token
  assign divider_now = divide_token_reg ? pending_divider_reg : divider_reg;
  assign stream_now = divide_token_reg ? pending_stream_reg : stream_reg;
  assign divide_restart = divide_token_reg && divider_changed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      divider_reg <= {DIVIDER_WIDTH{1'b0}};
      stream_reg  <= 1'b0;
    end else begin
      divider_reg <= divider_now;
      stream_reg  <= stream_now;
    end
  end

  // Pass the first of every N tags
  assign divide_count = divide_restart ? {DIVIDER_WIDTH{1'b0}} : divide_count_reg;
  assign divide_count_plus = divide_count + DIVIDER_ONE;
  assign divide_on = (divider_now > DIVIDER_ONE);
  assign divide_pass = divide_valid_reg && (!divide_on || (divide_count == {DIVIDER_WIDTH{1'b0}}));
  assign divide_drop = divide_valid_reg && !divide_pass;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      divide_count_reg <= {DIVIDER_WIDTH{1'b0}};
    end else if (divide_valid_reg && divide_on) begin
      divide_count_reg <= (divide_count_plus == divider_now) ? {DIVIDER_WIDTH{1'b0}} : divide_count_plus;
    end else begin
      divide_count_reg <= divide_count;
    end
  end

  // Hand passing tags to the lane and, when streamed, to the queue
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_valid_reg    <= 1'b0;
      enqueue_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg    <= divide_pass;
      enqueue_valid_reg <= divide_pass && stream_now;
    end
  end

  always @(posedge clk) begin
    if (divide_pass) begin
      lane_falling_reg <= divide_falling_reg;
      lane_time_reg    <= divide_time_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      token_out_reg <= 1'b0;
    end else begin
      token_out_reg <= divide_token_reg;
    end
  end

  hl_chq_queue #(
      .CHANNEL    (CHANNEL),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (enqueue_valid_reg),
      .in_falling  (lane_falling_reg),
      .in_time     (lane_time_reg),
      .queue_valid (queue_valid),
      .queue_ready (queue_ready),
      .queue_record(queue_record),
      .queue_level (queue_level),
      .queue_empty (queue_empty),
      .loss_pending(loss_pending),
      .loss_event  (loss_event),
      .busy        (queue_busy)
  );

  // Count channel events
  hl_chq_counter u_accepted (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .increment({1'b0, in_valid_reg}),
      .value    (accepted_count)
  );

  // Count drops a clock late to keep the filter and queue decisions off
  // the counter adders
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      filtered_increment_reg <= 2'd0;
    end else begin
      filtered_increment_reg <= {1'b0, filter_drop} + {1'b0, divide_drop};
    end
  end

  hl_chq_counter u_filtered (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .increment(filtered_increment_reg),
      .value    (filtered_count)
  );

  hl_chq_counter u_lost (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .increment({1'b0, loss_event}),
      .value    (lost_count)
  );

  hl_chq_counter u_miss (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .increment(in_miss_reg),
      .value    (miss_total)
  );

  hl_chq_counter u_missing (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .increment({1'b0, in_valid_reg && in_missing_reg}),
      .value    (missing_count)
  );

  // Read one counter a clock after its select
  always @(posedge clk) begin
    if (!rst_n) begin
      counter_value_reg <= {COUNTER_WIDTH{1'b0}};
      miss_event_reg    <= 1'b0;
    end else begin
      miss_event_reg <= !flush && (in_miss_reg != 2'd0);
      case (counter_select)
        `HL_COUNTER_ACCEPTED: counter_value_reg <= accepted_count;
        `HL_COUNTER_FILTERED: counter_value_reg <= filtered_count;
        `HL_COUNTER_LOST:     counter_value_reg <= lost_count;
        `HL_COUNTER_MISS:     counter_value_reg <= miss_total;
        `HL_COUNTER_MISSING:  counter_value_reg <= missing_count;
        default:              counter_value_reg <= {COUNTER_WIDTH{1'b0}};
      endcase
    end
  end

  // Register the base and offset, then add in two halves over two clocks.
  // A late watermark is still a lower bound, so the latency costs nothing.
  // The upper half only moves by the low carry less the offset sign. Its
  // increment and decrement are registered beside the low add and picked a
  // clock later, which keeps synthesis from folding the sign into a full
  // adder again.
  assign offset_low = {
    {(HALF_WIDTH - OFFSET_WIDTH) {watermark_offset_reg[OFFSET_WIDTH-1]}}, watermark_offset_reg
  };
  assign watermark_low_sum = {1'b0, watermark_base_reg[HALF_WIDTH-1:0]} + {1'b0, offset_low};
  assign watermark_base_high = watermark_base_reg[TIME_WIDTH-1:HALF_WIDTH];
  assign watermark_high_up = watermark_base_high + 1'b1;
  assign watermark_high_down = watermark_base_high - 1'b1;
  assign watermark_high = (watermark_carry_reg == watermark_sign_reg) ? watermark_high_reg
                          : watermark_carry_reg ? watermark_high_up_reg : watermark_high_down_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watermark_base_reg      <= {TIME_WIDTH{1'b0}};
      watermark_offset_reg    <= {OFFSET_WIDTH{1'b0}};
      watermark_low_reg       <= {HALF_WIDTH{1'b0}};
      watermark_carry_reg     <= 1'b0;
      watermark_high_reg      <= {(TIME_WIDTH - HALF_WIDTH) {1'b0}};
      watermark_high_up_reg   <= {(TIME_WIDTH - HALF_WIDTH) {1'b0}};
      watermark_high_down_reg <= {(TIME_WIDTH - HALF_WIDTH) {1'b0}};
      watermark_sign_reg      <= 1'b0;
      watermark_reg           <= {TIME_WIDTH{1'b0}};
    end else begin
      watermark_base_reg      <= wm_base;
      watermark_offset_reg    <= active_offset;
      watermark_low_reg       <= watermark_low_sum[HALF_WIDTH-1:0];
      watermark_carry_reg     <= watermark_low_sum[HALF_WIDTH];
      watermark_high_reg      <= watermark_base_high;
      watermark_high_up_reg   <= watermark_high_up;
      watermark_high_down_reg <= watermark_high_down;
      watermark_sign_reg      <= watermark_offset_reg[OFFSET_WIDTH-1];
      watermark_reg           <= {watermark_high, watermark_low_reg};
    end
  end

  assign gate_level = gate_level_reg;
  assign lane_valid = lane_valid_reg;
  assign lane_falling = lane_falling_reg;
  assign lane_time = lane_time_reg;
  assign cal_tag_valid = cal_valid_reg;
  assign cal_tag_falling = filter_falling_reg;
  assign cal_tag_time = filter_time_reg;
  assign queue_watermark = watermark_reg;
  assign counter_value = counter_value_reg;
  assign miss_event = miss_event_reg;
  assign token_out = token_out_reg;
  assign busy = in_valid_reg || filter_valid_reg || cal_valid_reg || divide_valid_reg || enqueue_valid_reg || queue_busy;

endmodule
