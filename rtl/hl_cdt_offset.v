// Channel offset calibration

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_offset #(
    parameter integer CHANNELS = 16
) (
    input                                     clk,
    input                                     rst_n,
    input                                     start,
    input                                     run,
    input  [          `HL_CHANNEL_WIDTH-1:0]  reference_channel,
    input  [             `HL_CDT_M_WIDTH-1:0] m,
    input                                     falling,
    input  [        `HL_CDT_SETTLE_WIDTH-1:0] settle,
    input  [         `HL_CDT_LIMIT_WIDTH-1:0] limit,
    input  [                    CHANNELS-1:0] channel_enabled,
    input  [   CHANNELS*`HL_OFFSET_WIDTH-1:0] active_offset,
    input  [                    CHANNELS-1:0] cal_tag_valid,
    input  [                    CHANNELS-1:0] cal_tag_falling,
    input  [  CHANNELS*`HL_CDT_RAW_WIDTH-1:0] cal_tag_time,
    output                                    finished,
    output                                    timed_out,
    output [                    CHANNELS-1:0] missing,
    output [                    CHANNELS-1:0] failed,
    output                                    fail_event,
    output [                            31:0] close_count,
    output [                    CHANNELS-1:0] proposal_mask,
    output [   CHANNELS*`HL_OFFSET_WIDTH-1:0] proposed_offset
);

  localparam integer RAW_WIDTH = `HL_CDT_RAW_WIDTH;
  localparam integer DIFF_WIDTH = `HL_CDT_DIFF_WIDTH;
  localparam integer SUM_WIDTH = `HL_CDT_SUM_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam integer LIMIT_WIDTH = `HL_CDT_LIMIT_WIDTH;
  localparam integer SETTLE_WIDTH = `HL_CDT_SETTLE_WIDTH;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer COUNT_WIDTH = 21;
  localparam integer DELAY = `HL_CDT_TAG_DELAY;
  localparam integer NEAR_STAGES = `HL_CDT_CLOSE_STAGES;
  localparam [RAW_WIDTH-1:0] CLOSE_DISTANCE = `HL_CDT_CLOSE_DISTANCE;
  localparam integer SPAN = `HL_CDT_PAIR_SPAN;
  localparam integer SLOTS = 2 * SPAN + 1;
  localparam integer WIDE_WIDTH = SUM_WIDTH + 1;
  localparam integer PROPOSAL_WIDTH = OFFSET_WIDTH + 2;
  localparam integer LOW_WIDTH = SUM_WIDTH / 2;
  localparam integer HIGH_WIDTH = SUM_WIDTH - LOW_WIDTH;
  localparam [HIGH_WIDTH-1:0] HIGH_ONE = 1;
  localparam signed [RAW_WIDTH-1:0] PAIR_HIGH = `HL_CDT_PAIR_LIMIT;
  localparam signed [RAW_WIDTH-1:0] PAIR_LOW = -`HL_CDT_PAIR_LIMIT;
  localparam signed [PROPOSAL_WIDTH-1:0] OFFSET_HIGH = 32767;
  localparam signed [PROPOSAL_WIDTH-1:0] OFFSET_LOW = -32768;
  localparam [PROPOSAL_WIDTH:0] ROUND_ONE = 1;

  // The last pair of capture cycle b + LIMIT - 1 is summed 32 clocks later and
  // its proposal written within another CHANNELS + 5. Judge the time-out past both.
  localparam [LIMIT_WIDTH:0] TIMEOUT_MARGIN = 64;
  localparam integer LAST_INDEX = CHANNELS - 1;
  localparam [CHANNEL_WIDTH-1:0] LAST_CHANNEL = LAST_INDEX[CHANNEL_WIDTH-1:0];
  localparam [LIMIT_WIDTH-1:0] ELAPSED_ONE = 1;
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  reg                              data_rst_n_reg;

  // Run timing
  reg  [          LIMIT_WIDTH-1:0] elapsed_reg;
  reg  [                DELAY-1:0] use_pipe_reg;
  reg  [                DELAY-1:0] judge_pipe_reg;
  wire                             use_now;
  reg                              timed_out_reg;
  reg  [            LIMIT_WIDTH:0] timeout_at_reg;
  reg                              first_reg;
  reg  [             CHANNELS-1:0] participants_reg;

  // Tags
  reg  [             CHANNELS-1:0] in_valid_reg;
  reg  [             CHANNELS-1:0] in_falling_reg;
  reg  [   CHANNELS*RAW_WIDTH-1:0] in_raw_reg;
  reg  [             CHANNELS-1:0] seen_reg;
  reg  [             CHANNELS-1:0] seen_use_reg;
  reg  [   CHANNELS*RAW_WIDTH-1:0] seen_raw_reg;
  wire [             CHANNELS-1:0] used;
  wire [             CHANNELS-1:0] used_close;
  wire [   CHANNELS*RAW_WIDTH-1:0] used_raw;
  reg  [             CHANNELS-1:0] wait1_close_reg;
  reg  [             CHANNELS-1:0] wait2_close_reg;
  reg  [             CHANNELS-1:0] wait3_close_reg;
  reg  [             CHANNELS-1:0] wait1_reg;
  reg  [             CHANNELS-1:0] wait2_reg;
  reg  [             CHANNELS-1:0] wait3_reg;
  reg  [   CHANNELS*RAW_WIDTH-1:0] wait1_raw_reg;
  reg  [   CHANNELS*RAW_WIDTH-1:0] wait2_raw_reg;
  reg  [   CHANNELS*RAW_WIDTH-1:0] wait3_raw_reg;
  reg  [                SLOTS-1:0] reference_valid_reg;
  reg  [      SLOTS*RAW_WIDTH-1:0] reference_raw_reg;
  wire [                SLOTS-1:0] reference_valid_next;
  wire [      SLOTS*RAW_WIDTH-1:0] reference_raw_next;
  reg  [                SLOTS-1:0] reference_close_reg;
  reg                              reference_used;
  reg                              reference_close;
  reg  [            RAW_WIDTH-1:0] reference_raw;

  // Pairs and sums
  reg  [             CHANNELS-1:0] pair_valid_reg;
  reg  [             CHANNELS-1:0] pair_left_reg;
  reg  [  CHANNELS*DIFF_WIDTH-1:0] pair_difference_reg;
  reg  [   CHANNELS*SUM_WIDTH-1:0] sum_reg;
  reg  [             CHANNELS-1:0] carry_reg;
  reg  [ CHANNELS*COUNT_WIDTH-1:0] count_reg;
  reg  [ CHANNELS*COUNT_WIDTH-1:0] left_count_reg;
  reg  [             CHANNELS-1:0] complete_reg;
  reg  [             CHANNELS-1:0] failed_reg;
  reg                              fail_event_reg;
  reg  [                     31:0] close_count_reg;
  reg  [                      5:0] left_now;
  reg  [                      5:0] left_now_reg;
  wire [                      8:0] close_low_sum;
  wire [                     23:0] close_high_step;
  wire                             close_high_full;
  wire                             close_saturate;
  wire [                     31:0] close_count_next;
  wire [             CHANNELS-1:0] left_counted;
  wire [             CHANNELS-1:0] fail_now;
  wire [          COUNT_WIDTH-1:0] count_last;

  // Proposals
  reg  [        CHANNEL_WIDTH-1:0] scan_reg;
  reg  [             CHANNELS-1:0] issued_reg;
  reg                              select_valid_reg;
  reg  [        CHANNEL_WIDTH-1:0] select_channel_reg;
  reg                              round_valid_reg;
  reg  [        CHANNEL_WIDTH-1:0] round_channel_reg;
  reg  signed [   WIDE_WIDTH-1:0] selected_sum_reg;
  reg                              mean_valid_reg;
  reg  [        CHANNEL_WIDTH-1:0] mean_channel_reg;
  wire signed [     WIDE_WIDTH:0] scaled_wide;
  reg  [       PROPOSAL_WIDTH:0] scaled_reg;
  wire [       PROPOSAL_WIDTH:0] rounded;
  reg                              shift_valid_reg;
  reg  [        CHANNEL_WIDTH-1:0] shift_channel_reg;
  reg  signed [PROPOSAL_WIDTH-1:0] mean_reg;
  reg  [             CHANNELS-1:0] mask_reg;
  reg  [CHANNELS*OFFSET_WIDTH-1:0] proposal_reg;
  reg  [         OFFSET_WIDTH-1:0] reference_offset;
  reg  signed [   WIDE_WIDTH-1:0] scan_sum;
  wire signed [PROPOSAL_WIDTH-1:0] proposal_wide;
  wire [         OFFSET_WIDTH-1:0] proposal;
  wire                             scan_issue;
  wire [             CHANNELS-1:0] scan_mask;
  wire [             CHANNELS-1:0] shift_mask;

  integer index;
  genvar channel;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Count clocks from the start of the run
  always @(posedge clk) begin
    if (!rst_n || start) begin
      elapsed_reg <= {LIMIT_WIDTH{1'b0}};
    end else if (run && (elapsed_reg != {LIMIT_WIDTH{1'b1}})) begin
      elapsed_reg <= elapsed_reg + ELAPSED_ONE;
    end
  end

  // Use tags of capture cycles past the settle time and inside the limit
  assign use_now = run && ({{(LIMIT_WIDTH - SETTLE_WIDTH) {1'b0}}, settle} <= elapsed_reg)
                   && ((limit == {LIMIT_WIDTH{1'b0}}) || (elapsed_reg < limit));

  always @(posedge clk) begin
    if (!rst_n) begin
      use_pipe_reg <= {DELAY{1'b0}};
      judge_pipe_reg <= {DELAY{1'b0}};
    end else begin
      use_pipe_reg <= {use_pipe_reg[DELAY-2:0], use_now};
      judge_pipe_reg <= {judge_pipe_reg[DELAY-2:0], run};
    end
  end

  // Take the participants in the first cycle of the run
  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b0;
      participants_reg <= {CHANNELS{1'b0}};
    end else begin
      first_reg <= start;
      if (first_reg) begin
        participants_reg <= channel_enabled & ~({{(CHANNELS - 1) {1'b0}}, 1'b1} << reference_channel);
      end
    end
  end

  // Register the tags with their raw times
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {CHANNELS{1'b0}};
    end else begin
      in_valid_reg <= cal_tag_valid;
    end
  end

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_input
      always @(posedge clk) begin
        in_falling_reg[channel] <= cal_tag_falling[channel];
        in_raw_reg[channel*RAW_WIDTH+:RAW_WIDTH] <= cal_tag_time[channel*RAW_WIDTH+:RAW_WIDTH]
            - active_offset[channel*OFFSET_WIDTH+:OFFSET_WIDTH];
      end
    end
  endgenerate

  // Keep tags of the calibrated polarity from capture cycle b on, and mark
  // those inside the settle and limit window
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= {CHANNELS{1'b0}};
      seen_use_reg <= {CHANNELS{1'b0}};
    end else begin
      seen_reg <= in_valid_reg & ~(in_falling_reg ^ {CHANNELS{falling}}) & {CHANNELS{judge_pipe_reg[DELAY-1]}};
      seen_use_reg <= {CHANNELS{use_pipe_reg[DELAY-1]}};
    end
  end

  always @(posedge clk) begin
    seen_raw_reg <= in_raw_reg;
  end

  // Mark tags closer than four periods to the previous or next tag of their
  // channel. A channel's tags come in time order, so only neighbours count,
  // and a tag NEAR_STAGES capture cycles or more after another is never close
  // to it. Each tag waits NEAR_STAGES clocks for its successor.
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_near
      reg  [NEAR_STAGES-1:0] near_valid_reg;
      reg  [NEAR_STAGES-1:0] near_use_reg;
      reg  [NEAR_STAGES-1:0] near_close_reg;
      reg  [NEAR_STAGES-1:0] near_last_reg;
      reg  [NEAR_STAGES*RAW_WIDTH-1:0] near_raw_reg;
      reg  [RAW_WIDTH-1:0] last_raw_reg;
      wire [RAW_WIDTH-1:0] seen_raw;
      wire [RAW_WIDTH-1:0] distance;
      wire                 close_now;

      assign seen_raw = seen_raw_reg[channel*RAW_WIDTH+:RAW_WIDTH];
      assign distance = seen_raw - last_raw_reg;
      assign close_now = seen_reg[channel] && (|near_last_reg) && (distance < CLOSE_DISTANCE);

      always @(posedge clk) begin
        if (!rst_n) begin
          near_valid_reg <= {NEAR_STAGES{1'b0}};
          near_last_reg <= {NEAR_STAGES{1'b0}};
        end else begin
          near_valid_reg <= {near_valid_reg[NEAR_STAGES-2:0], seen_reg[channel]};
          near_last_reg <= seen_reg[channel] ? {{(NEAR_STAGES - 1) {1'b0}}, 1'b1}
                           : {near_last_reg[NEAR_STAGES-2:0], 1'b0};
        end
      end

      always @(posedge clk) begin
        near_use_reg <= {near_use_reg[NEAR_STAGES-2:0], seen_use_reg[channel]};
        near_close_reg <= {near_close_reg[NEAR_STAGES-2:0] | (near_last_reg[NEAR_STAGES-2:0] & {(NEAR_STAGES - 1) {close_now}}),
                           close_now};
        near_raw_reg <= {near_raw_reg[(NEAR_STAGES-1)*RAW_WIDTH-1:0], seen_raw};
        if (seen_reg[channel]) begin
          last_raw_reg <= seen_raw;
        end
      end

      assign used[channel] = near_valid_reg[NEAR_STAGES-1] && near_use_reg[NEAR_STAGES-1];
      assign used_close[channel] = near_close_reg[NEAR_STAGES-1];
      assign used_raw[channel*RAW_WIDTH+:RAW_WIDTH] = near_raw_reg[(NEAR_STAGES-1)*RAW_WIDTH+:RAW_WIDTH];
    end
  endgenerate

  // Hold the reference tags of the last five capture cycles
  always @* begin
    reference_used = 1'b0;
    reference_close = 1'b0;
    reference_raw = {RAW_WIDTH{1'b0}};
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (reference_channel == index[CHANNEL_WIDTH-1:0]) begin
        reference_used = used[index];
        reference_close = used_close[index];
        reference_raw = used_raw[index*RAW_WIDTH+:RAW_WIDTH];
      end
    end
  end

  assign reference_valid_next = {reference_valid_reg[SLOTS-2:0], reference_used};
  assign reference_raw_next = {reference_raw_reg[(SLOTS-1)*RAW_WIDTH-1:0], reference_raw};

  always @(posedge clk) begin
    if (!rst_n) begin
      reference_valid_reg <= {SLOTS{1'b0}};
    end else begin
      reference_valid_reg <= reference_valid_next;
    end
  end

  // The oldest slot's valid bit is read only through the reach of each channel
  wire unused_valid = reference_valid_reg[SLOTS-1];

  always @(posedge clk) begin
    reference_raw_reg <= reference_raw_next;
    reference_close_reg <= {reference_close_reg[SLOTS-2:0], reference_close};
  end

  // Delay channel tags until the reference tags two capture cycles later are
  // in. Slot i then holds the reference tag of capture cycle j + 2 - i.
  always @(posedge clk) begin
    if (!rst_n) begin
      wait1_reg <= {CHANNELS{1'b0}};
      wait2_reg <= {CHANNELS{1'b0}};
      wait3_reg <= {CHANNELS{1'b0}};
    end else begin
      wait1_reg <= used;
      wait2_reg <= wait1_reg;
      wait3_reg <= wait2_reg & participants_reg & {CHANNELS{run}};
    end
  end

  always @(posedge clk) begin
    wait1_raw_reg <= used_raw;
    wait2_raw_reg <= wait1_raw_reg;
    wait3_raw_reg <= wait2_raw_reg;
    wait1_close_reg <= used_close;
    wait2_close_reg <= wait1_close_reg;
    wait3_close_reg <= wait2_close_reg;
  end

  // Pair each channel tag with the earliest reference tag in reach
  assign count_last = ({{(COUNT_WIDTH - 1) {1'b0}}, 1'b1} << m) - COUNT_ONE;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_pair
      reg                         found;
      reg                         chosen_close;
      reg  [DIFF_WIDTH-1:0]       difference;
      reg  [DIFF_WIDTH-1:0]       chosen;
      reg  signed [RAW_WIDTH-1:0] next_difference;
      reg  [SLOTS-1:0]            reach_next;
      reg  [SLOTS-1:0]            reach_reg;
      integer                     slot;
      wire [RAW_WIDTH-1:0] channel_raw;
      wire [COUNT_WIDTH-1:0] count;
      wire [COUNT_WIDTH-1:0] left_count;
      wire signed [SUM_WIDTH-1:0] sum;
      wire signed [DIFF_WIDTH-1:0] pair_difference;
      wire                         accumulate;
      wire [LOW_WIDTH:0]           low_sum;
      wire                         borrow;
      wire [HIGH_WIDTH-1:0]        high_up;
      wire [HIGH_WIDTH-1:0]        high_down;

      assign channel_raw = wait3_raw_reg[channel*RAW_WIDTH+:RAW_WIDTH];

      // The reach was judged a clock ahead, so only the low bits of the tag remain in use
      wire unused_raw = ^channel_raw[RAW_WIDTH-1:DIFF_WIDTH];

      // Judge each slot's reach a clock ahead, on the values that shift into the
      // channel tag and the slot, so the pair decision starts from registers
      always @* begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          next_difference = wait2_raw_reg[channel*RAW_WIDTH+:RAW_WIDTH] - reference_raw_next[slot*RAW_WIDTH+:RAW_WIDTH];
          reach_next[slot] = reference_valid_next[slot] && (next_difference <= PAIR_HIGH) && (next_difference >= PAIR_LOW);
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          reach_reg <= {SLOTS{1'b0}};
        end else begin
          reach_reg <= reach_next;
        end
      end

      always @* begin
        found = 1'b0;
        chosen_close = 1'b0;
        chosen = {DIFF_WIDTH{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          difference = channel_raw[DIFF_WIDTH-1:0] - reference_raw_reg[slot*RAW_WIDTH+:DIFF_WIDTH];
          if (reach_reg[slot]) begin
            found = 1'b1;
            chosen_close = reference_close_reg[slot];
            chosen = difference;
          end
        end
      end

      // Leave out a pair with a close tag on either side
      always @(posedge clk) begin
        if (!rst_n || start) begin
          pair_valid_reg[channel] <= 1'b0;
          pair_left_reg[channel] <= 1'b0;
        end else begin
          pair_valid_reg[channel] <= wait3_reg[channel] && run && found && !wait3_close_reg[channel] && !chosen_close;
          pair_left_reg[channel] <= wait3_reg[channel] && run && found && (wait3_close_reg[channel] || chosen_close);
        end
      end

      always @(posedge clk) begin
        pair_difference_reg[channel*DIFF_WIDTH+:DIFF_WIDTH] <= chosen;
      end

      // Sum the first 2^M differences
      assign count = count_reg[channel*COUNT_WIDTH+:COUNT_WIDTH];
      assign left_count = left_count_reg[channel*COUNT_WIDTH+:COUNT_WIDTH];
      assign sum = sum_reg[channel*SUM_WIDTH+:SUM_WIDTH];
      assign pair_difference = pair_difference_reg[channel*DIFF_WIDTH+:DIFF_WIDTH];
      assign accumulate = pair_valid_reg[channel] && run && !complete_reg[channel] && !failed_reg[channel];

      // The low half's carry is registered and enters the high half a clock
      // later, with or without a new difference, so the sum is whole one clock
      // after its last difference. The proposal stages read it later than that.
      assign low_sum = {1'b0, sum[LOW_WIDTH-1:0]}
                       + {1'b0, {(LOW_WIDTH - DIFF_WIDTH) {pair_difference[DIFF_WIDTH-1]}}, pair_difference};

      // Step the high half by the carry less the difference's sign. Both steps
      // are formed from the register, so the late accumulate only selects one.
      assign borrow = accumulate && pair_difference[DIFF_WIDTH-1];
      assign high_up = sum[SUM_WIDTH-1:LOW_WIDTH] + HIGH_ONE;
      assign high_down = sum[SUM_WIDTH-1:LOW_WIDTH] - HIGH_ONE;

      always @(posedge clk) begin
        if (!data_rst_n_reg || start) begin
          sum_reg[channel*SUM_WIDTH+:SUM_WIDTH] <= {SUM_WIDTH{1'b0}};
          carry_reg[channel] <= 1'b0;
        end else begin
          if (carry_reg[channel] && !borrow) begin
            sum_reg[channel*SUM_WIDTH+LOW_WIDTH+:HIGH_WIDTH] <= high_up;
          end else if (!carry_reg[channel] && borrow) begin
            sum_reg[channel*SUM_WIDTH+LOW_WIDTH+:HIGH_WIDTH] <= high_down;
          end
          carry_reg[channel] <= accumulate && low_sum[LOW_WIDTH];
          if (accumulate) begin
            sum_reg[channel*SUM_WIDTH+:LOW_WIDTH] <= low_sum[LOW_WIDTH-1:0];
          end
        end
      end

      always @(posedge clk) begin
        if (!data_rst_n_reg || start) begin
          count_reg[channel*COUNT_WIDTH+:COUNT_WIDTH] <= {COUNT_WIDTH{1'b0}};
        end else if (accumulate) begin
          count_reg[channel*COUNT_WIDTH+:COUNT_WIDTH] <= count + COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || start) begin
          complete_reg[channel] <= 1'b0;
        end else if (accumulate) begin
          complete_reg[channel] <= (count == count_last);
        end
      end

      // Fail the channel at its 2^M-th left-out pair
      assign left_counted[channel] = pair_left_reg[channel] && run && !complete_reg[channel] && !failed_reg[channel];
      assign fail_now[channel] = left_counted[channel] && (left_count == count_last);

      always @(posedge clk) begin
        if (!data_rst_n_reg || start) begin
          left_count_reg[channel*COUNT_WIDTH+:COUNT_WIDTH] <= {COUNT_WIDTH{1'b0}};
        end else if (left_counted[channel]) begin
          left_count_reg[channel*COUNT_WIDTH+:COUNT_WIDTH] <= left_count + COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || start) begin
          failed_reg[channel] <= 1'b0;
        end else if (left_counted[channel]) begin
          failed_reg[channel] <= fail_now[channel];
        end
      end
    end
  endgenerate

  // Count the left-out pairs of every channel, saturating
  always @* begin
    left_now = 6'd0;
    for (index = 0; index < CHANNELS; index = index + 1) begin
      left_now = left_now + {5'd0, left_counted[index]};
    end
  end

  // Add the count to the low byte, and step the upper bits by its carry from
  // their increment and all-ones test formed beside it, so no carry runs the
  // full 32 bits. The counter saturates when the byte carries out of all ones.
  assign close_low_sum = {1'b0, close_count_reg[7:0]} + {3'd0, left_now_reg};
  assign close_high_step = close_count_reg[31:8] + 24'd1;
  assign close_high_full = &close_count_reg[31:8];
  assign close_saturate = close_low_sum[8] && close_high_full;
  assign close_count_next = close_saturate ? 32'hFFFF_FFFF :
                            {close_low_sum[8] ? close_high_step : close_count_reg[31:8], close_low_sum[7:0]};

  // Register the channels' count ahead of the 32-bit add
  always @(posedge clk) begin
    if (!rst_n || start) begin
      left_now_reg <= 6'd0;
      fail_event_reg <= 1'b0;
    end else begin
      left_now_reg <= left_now;
      fail_event_reg <= |fail_now;
    end
  end

  always @(posedge clk) begin
    if (!data_rst_n_reg || start) begin
      close_count_reg <= 32'd0;
    end else begin
      close_count_reg <= close_count_next;
    end
  end

  // Visit the channels in turn and turn each completed sum into a proposal
  assign scan_mask = {{(CHANNELS - 1) {1'b0}}, 1'b1} << scan_reg;
  assign shift_mask = {{(CHANNELS - 1) {1'b0}}, 1'b1} << shift_channel_reg;
  assign scan_issue = |(complete_reg & ~issued_reg & scan_mask);

  always @* begin
    scan_sum = {WIDE_WIDTH{1'b0}};
    reference_offset = {OFFSET_WIDTH{1'b0}};
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (select_channel_reg == index[CHANNEL_WIDTH-1:0]) begin
        scan_sum = {sum_reg[index*SUM_WIDTH+SUM_WIDTH-1], sum_reg[index*SUM_WIDTH+:SUM_WIDTH]};
      end
      if (reference_channel == index[CHANNEL_WIDTH-1:0]) begin
        reference_offset = active_offset[index*OFFSET_WIDTH+:OFFSET_WIDTH];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg <= {CHANNEL_WIDTH{1'b0}};
      issued_reg <= {CHANNELS{1'b0}};
      select_valid_reg <= 1'b0;
      round_valid_reg <= 1'b0;
      mean_valid_reg <= 1'b0;
      shift_valid_reg <= 1'b0;
    end else begin
      scan_reg <= (scan_reg == LAST_CHANNEL) ? {CHANNEL_WIDTH{1'b0}} : scan_reg + 1'b1;
      if (start) begin
        issued_reg <= {CHANNELS{1'b0}};
      end else if (scan_issue) begin
        issued_reg <= issued_reg | scan_mask;
      end
      select_valid_reg <= scan_issue && !start;
      round_valid_reg <= select_valid_reg && !start;
      mean_valid_reg <= round_valid_reg && !start;
      shift_valid_reg <= mean_valid_reg && !start;
    end
  end

  // Shift twice the sum by M, then add one and drop the lowest bit. This equals
  // (D + 2^(M - 1)) >> M, and D for M = 0, and keeps the add as narrow as the mean.
  assign scaled_wide = $signed({selected_sum_reg, 1'b0}) >>> m;
  assign rounded = scaled_reg + ROUND_ONE;

  always @(posedge clk) begin
    select_channel_reg <= scan_reg;
    round_channel_reg <= select_channel_reg;
    selected_sum_reg <= scan_sum;
    mean_channel_reg <= round_channel_reg;
    scaled_reg <= scaled_wide[PROPOSAL_WIDTH:0];
    shift_channel_reg <= mean_channel_reg;
    mean_reg <= rounded[PROPOSAL_WIDTH:1];
  end

  // The mean lies within the pair limit, so the top bits only repeat the sign
  wire unused_scaled = ^{scaled_wide[WIDE_WIDTH:PROPOSAL_WIDTH+1], rounded[0]};

  // Subtract the mean from the reference offset and saturate
  assign proposal_wide = $signed({{2{reference_offset[OFFSET_WIDTH-1]}}, reference_offset})
                         - mean_reg;
  assign proposal = (proposal_wide > OFFSET_HIGH) ? OFFSET_HIGH[OFFSET_WIDTH-1:0]
                    : (proposal_wide < OFFSET_LOW) ? OFFSET_LOW[OFFSET_WIDTH-1:0]
                    : proposal_wide[OFFSET_WIDTH-1:0];

  always @(posedge clk) begin
    if (!rst_n || start) begin
      mask_reg <= {CHANNELS{1'b0}};
    end else if (shift_valid_reg) begin
      mask_reg <= mask_reg | shift_mask;
    end
  end

  always @(posedge clk) begin
    if (!data_rst_n_reg || start) begin
      proposal_reg <= {(CHANNELS * OFFSET_WIDTH) {1'b0}};
    end else if (shift_valid_reg) begin
      proposal_reg[shift_channel_reg*OFFSET_WIDTH+:OFFSET_WIDTH] <= proposal;
    end
  end

  // Time out once the last usable pair has been summed and proposed
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      timeout_at_reg <= {(LIMIT_WIDTH + 1) {1'b0}};
    end else if (start) begin
      timeout_at_reg <= {1'b0, limit} + TIMEOUT_MARGIN;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      timed_out_reg <= 1'b0;
    end else begin
      timed_out_reg <= run && (limit != {LIMIT_WIDTH{1'b0}}) && ({1'b0, elapsed_reg} == timeout_at_reg);
    end
  end

  assign finished = run && !first_reg && (&(mask_reg | failed_reg | ~participants_reg));
  assign timed_out = timed_out_reg && !finished;
  assign missing = participants_reg & ~mask_reg & ~failed_reg;
  assign failed = failed_reg;
  assign fail_event = fail_event_reg;
  assign close_count = close_count_reg;
  assign proposal_mask = mask_reg;
  assign proposed_offset = proposal_reg;

endmodule
