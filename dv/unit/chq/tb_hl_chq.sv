// Channel filter and queue testbench

`include "hl_defs.vh"

module tb_hl_chq_bench #(
  parameter string NAME = "chq",
  parameter int CHANNEL = 2,
  parameter int CHANNELS = 4,
  parameter int QUEUE_DEPTH = 16,
  parameter bit DEEP = 1'b0
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int COUNT_WIDTH = `HL_LOSS_COUNT_WIDTH;
  localparam int COUNTER_WIDTH = `HL_COUNTER_WIDTH;
  localparam int OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam int FIFO_DEPTH = `HL_COUNT_FIFO_DEPTH;
  localparam int COUNTERS = 5;
  localparam int RING = 8;
  localparam logic [COUNT_WIDTH-1:0] COUNT_MAX = '1;
  localparam logic [TIME_WIDTH-1:0] PERIOD = `HL_PERIOD_LSB;

  // Clocks after a tag is on the inputs of the unit. The counters see a tag
  // a clock after the stage that takes it, drops included.
  localparam int COUNT_STAGE = 1;
  localparam int FILTER_STAGE = 2;
  localparam int DIVIDER_STAGE = 3;
  localparam int QUEUE_STAGE = 4;
  localparam int TOKEN_LATENCY = 4;
  localparam int WATERMARK_LATENCY = 3;

  // Clocks from the queue decision to the head of the queue at the latest
  localparam int HEAD_LATENCY = 4;

  typedef enum int {
    READY_LOW,
    READY_HIGH,
    READY_RANDOM,
    READY_CREDIT
  } ready_mode_t;

  typedef struct packed {
    logic        rising;
    logic        falling;
    logic        gate_enable;
    logic        gate_level;
    logic [3:0]  gate;
    logic        stream;
    logic [15:0] dead_time;
    logic [15:0] divider;
  } settings_t;

  typedef struct packed {
    logic                  valid;
    logic                  falling;
    logic                  missing;
    logic [TIME_WIDTH-1:0] time_value;
  } tag_t;

  typedef struct packed {
    logic                  tagless;
    logic                  loss;
    logic                  falling;
    logic [TIME_WIDTH-1:0] time_value;
    int                    decided;
  } entry_t;

  // Unit ports
  logic                                 rst_n;
  logic                                 flush;
  logic                                 tag_valid;
  logic                                 tag_falling;
  logic [TIME_WIDTH-1:0]                tag_time;
  logic                                 tag_missing;
  logic                                 token_in;
  logic [1:0]                           miss_count;
  logic                                 active_enable;
  logic [15:0]                          pending_ctrl;
  logic [`HL_DEAD_TIME_WIDTH-1:0]       pending_dead_time;
  logic [`HL_DIVIDER_WIDTH-1:0]         pending_divider;
  logic [OFFSET_WIDTH-1:0]              active_offset;
  logic [TIME_WIDTH-1:0]                wm_base;
  logic [CHANNELS-1:0]                  gate_levels;
  logic                                 gate_level;
  logic                                 queue_valid;
  logic                                 queue_ready;
  logic [`HL_MREC_WIDTH-1:0]            queue_record;
  logic [TIME_WIDTH-1:0]                queue_watermark;
  logic                                 lane_valid;
  logic                                 lane_falling;
  logic [TIME_WIDTH-1:0]                lane_time;
  logic [`HL_COUNTER_SELECT_WIDTH-1:0]  counter_select;
  logic [COUNTER_WIDTH-1:0]             counter_value;
  logic [$clog2(`HL_QUEUE_DEPTH):0]     queue_level;
  logic                                 queue_empty;
  logic                                 loss_pending;
  logic                                 loss_event;
  logic                                 miss_event;
  logic                                 token_out;
  logic                                 busy;

  // Stimulus state
  logic [CHANNELS-1:0]   other_levels;
  ready_mode_t           ready_mode;
  int                    ready_percent;
  int                    ready_credits;
  int                    level_toggle_percent;
  int                    miss_percent;
  int                    tokens_in_flight;
  logic [TIME_WIDTH-1:0] now_time;
  settings_t             settings;

  // Reference model state
  int                       cycle;
  tag_t                     arrival        [RING];
  logic                     token_at       [RING];
  settings_t                token_settings [RING];
  logic                     filter_pass    [RING];
  logic                     queue_in       [RING];
  settings_t                filter_settings;
  settings_t                divider_settings;
  logic                     own_level;
  logic                     has_last_pass;
  int                       last_pass_cycle;
  int                       divide_count;
  logic                     has_last_time;
  logic [TIME_WIDTH-1:0]    last_time;
  entry_t                   queue_model    [$];
  logic [COUNT_WIDTH-1:0]   fifo_model     [$];
  int                       level;
  logic                     run_pending;
  logic [COUNT_WIDTH-1:0]   run_count;
  logic [TIME_WIDTH-1:0]    run_time;
  logic                     run_falling;
  logic [COUNTER_WIDTH-1:0] counters       [COUNTERS];
  logic [1:0]               miss_held;
  logic [1:0]               filtered_held;
  logic                     lost_held;

  // Expected outputs for the next clock
  logic                     expect_lane_valid;
  logic                     expect_lane_falling;
  logic [TIME_WIDTH-1:0]    expect_lane_time;
  logic                     expect_loss_event;
  logic                     expect_miss_event;
  logic                     expect_counter_valid;
  logic [COUNTER_WIDTH-1:0] expect_counter_value;
  logic [TIME_WIDTH-1:0]    watermark_base_history [WATERMARK_LATENCY];
  logic [OFFSET_WIDTH-1:0]  watermark_offset_history [WATERMARK_LATENCY];
  int                       watermark_warm;

  // Results
  int                       checks;
  int                       pops;
  int                       flagged_pops;
  int                       tagless_pops;
  int                       drops;
  int                       merges;
  int                       lane_tags;
  int                       back_to_back;
  int                       longest_burst;
  logic                     popped_last;
  int                       edge_drops;
  int                       gate_drops;
  int                       dead_drops;
  int                       divider_drops;
  int                       clamps;
  logic [COUNT_WIDTH-1:0]   last_flag_count;
  logic                     model_ready;

  hl_chq #(
    .CHANNEL    (CHANNEL),
    .CHANNELS   (CHANNELS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .tag_valid        (tag_valid),
    .tag_falling      (tag_falling),
    .tag_time         (tag_time),
    .tag_missing      (tag_missing),
    .token_in         (token_in),
    .cal_source       (1'b0),
    .count_load       (1'b0),
    .miss_count       (miss_count),
    .active_enable    (active_enable),
    .pending_ctrl     (pending_ctrl),
    .pending_dead_time(pending_dead_time),
    .pending_divider  (pending_divider),
    .active_offset    (active_offset),
    .wm_base          (wm_base),
    .gate_levels      (gate_levels),
    .gate_level       (gate_level),
    .queue_valid      (queue_valid),
    .queue_ready      (queue_ready),
    .queue_record     (queue_record),
    .queue_watermark  (queue_watermark),
    .lane_valid       (lane_valid),
    .lane_falling     (lane_falling),
    .lane_time        (lane_time),
    .counter_select   (counter_select),
    .counter_value    (counter_value),
    .queue_level      (queue_level),
    .queue_empty      (queue_empty),
    .loss_pending     (loss_pending),
    .loss_event       (loss_event),
    .miss_event       (miss_event),
    .token_out        (token_out),
    .busy             (busy)
  );

  // Feed this channel's own level back as the top level does
  always_comb begin
    gate_levels = other_levels;
    gate_levels[CHANNEL] = gate_level;
  end

  // Reference model

  function automatic logic earlier(input logic [TIME_WIDTH-1:0] a, input logic [TIME_WIDTH-1:0] b);
    logic [TIME_WIDTH-1:0] difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  function automatic logic [COUNT_WIDTH-1:0] add_saturating(input logic [COUNT_WIDTH-1:0] a,
                                                            input logic [COUNT_WIDTH-1:0] b);
    logic [COUNT_WIDTH:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[COUNT_WIDTH] ? COUNT_MAX : sum[COUNT_WIDTH-1:0];
  endfunction

  function automatic settings_t reset_settings();
    settings_t value;
    value = '0;
    value.rising = 1'b1;
    value.falling = 1'b1;
    return value;
  endfunction

  function automatic logic [15:0] ctrl_word(input settings_t value);
    logic [15:0] word;
    word = '0;
    word[`HL_CTRL_ENABLE] = 1'b1;
    word[`HL_CTRL_STREAM] = value.stream;
    word[`HL_CTRL_RISING] = value.rising;
    word[`HL_CTRL_FALLING] = value.falling;
    word[`HL_CTRL_GATE_ENABLE] = value.gate_enable;
    word[`HL_CTRL_GATE_LEVEL] = value.gate_level;
    word[`HL_CTRL_GATE_MSB:`HL_CTRL_GATE_LSB] = value.gate;
    return word;
  endfunction

  function automatic int ring(input int at);
    return (at + RING) % RING;
  endfunction

  function automatic logic [`HL_MREC_WIDTH-1:0] record_of(input entry_t entry,
                                                        input logic [COUNT_WIDTH-1:0] count);
    logic [`HL_MREC_WIDTH-1:0] record;
    record = '0;
    record[`HL_MREC_TAGLESS_BIT] = entry.tagless;
    record[`HL_MREC_LOSS_BIT] = entry.loss;
    record[`HL_MREC_COUNT_MSB:`HL_MREC_COUNT_LSB] = entry.loss ? count : '0;
    record[`HL_REC_EDGE_BIT] = entry.falling;
    record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB] = CHANNEL[`HL_CHANNEL_WIDTH-1:0];
    record[`HL_REC_TIME_MSB:0] = entry.time_value;
    return record;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s: cycle %0d: %s", NAME, cycle, message);
  endtask

  // Clear the tags, queue, loss state, filter state and counters
  task automatic model_clear();
    for (int index = 0; index < RING; index++) begin
      arrival[index] = '0;
      filter_pass[index] = 1'b0;
      queue_in[index] = 1'b0;
    end
    own_level = 1'b0;
    has_last_pass = 1'b0;
    divide_count = 0;
    has_last_time = 1'b0;
    queue_model.delete();
    fifo_model.delete();
    level = 0;
    run_pending = 1'b0;
    run_count = '0;
    miss_held = '0;
    filtered_held = '0;
    lost_held = 1'b0;
    for (int index = 0; index < COUNTERS; index++) begin
      counters[index] = '0;
    end
    expect_lane_valid = 1'b0;
    expect_loss_event = 1'b0;
    expect_miss_event = 1'b0;
  endtask

  task automatic model_reset();
    model_clear();
    for (int index = 0; index < RING; index++) begin
      token_at[index] = 1'b0;
      token_settings[index] = reset_settings();
    end
    filter_settings = reset_settings();
    divider_settings = reset_settings();
    expect_counter_valid = 1'b1;
    expect_counter_value = '0;
    watermark_warm = 0;
  endtask

  function automatic logic model_busy();
    return arrival[ring(cycle - COUNT_STAGE)].valid || arrival[ring(cycle - FILTER_STAGE)].valid
           || filter_pass[ring(cycle - DIVIDER_STAGE)] || queue_in[ring(cycle - QUEUE_STAGE)]
           || (level != 0) || run_pending || (fifo_model.size() != 0);
  endfunction

  // Compare every output of this clock with the model
  task automatic check_outputs();
    logic [TIME_WIDTH-1:0] watermark;

    checks++;
    if (lane_valid !== expect_lane_valid) begin
      fail($sformatf("lane_valid %b, expected %b", lane_valid, expect_lane_valid));
    end else if (lane_valid && ((lane_falling !== expect_lane_falling) || (lane_time !== expect_lane_time))) begin
      fail($sformatf("lane tag %b %h, expected %b %h", lane_falling, lane_time, expect_lane_falling,
                     expect_lane_time));
    end
    if (lane_valid) begin
      lane_tags++;
    end

    if (gate_level !== own_level) begin
      fail($sformatf("gate_level %b, expected %b", gate_level, own_level));
    end
    if (token_out !== token_at[ring(cycle - TOKEN_LATENCY)]) begin
      fail($sformatf("token_out %b, expected %b", token_out, token_at[ring(cycle - TOKEN_LATENCY)]));
    end
    if (queue_level !== level[$bits(queue_level)-1:0]) begin
      fail($sformatf("queue_level %0d, expected %0d", queue_level, level));
    end
    if (queue_empty !== (level == 0)) begin
      fail($sformatf("queue_empty %b with level %0d", queue_empty, level));
    end
    if (loss_pending !== (run_pending || (fifo_model.size() != 0))) begin
      fail($sformatf("loss_pending %b, run %b, counts %0d", loss_pending, run_pending, fifo_model.size()));
    end
    if (loss_event !== expect_loss_event) begin
      fail($sformatf("loss_event %b, expected %b", loss_event, expect_loss_event));
    end
    if (miss_event !== expect_miss_event) begin
      fail($sformatf("miss_event %b, expected %b", miss_event, expect_miss_event));
    end
    if (busy !== model_busy()) begin
      fail($sformatf("busy %b, expected %b", busy, model_busy()));
    end
    if (expect_counter_valid && (counter_value !== expect_counter_value)) begin
      fail($sformatf("counter_value %0d, expected %0d", counter_value, expect_counter_value));
    end

    // Watermark from the base and offset three clocks before
    if (watermark_warm >= WATERMARK_LATENCY) begin
      watermark = watermark_base_history[WATERMARK_LATENCY-1]
                  + {{(TIME_WIDTH - OFFSET_WIDTH){watermark_offset_history[WATERMARK_LATENCY-1][OFFSET_WIDTH-1]}},
                     watermark_offset_history[WATERMARK_LATENCY-1]};
      if (queue_watermark !== watermark) begin
        fail($sformatf("queue_watermark %h, expected %h", queue_watermark, watermark));
      end
    end

    // Head must be there once its entry has had time to arrive
    if (queue_valid && (level == 0)) begin
      fail("queue_valid with an empty model queue");
    end
    if (!queue_valid && (queue_model.size() != 0) && (queue_model[0].decided + HEAD_LATENCY <= cycle)) begin
      fail($sformatf("head decided in cycle %0d still not valid", queue_model[0].decided));
    end
  endtask

  // Check a popped record against the model head
  task automatic check_pop();
    entry_t entry;
    logic [COUNT_WIDTH-1:0] count;
    logic [`HL_MREC_WIDTH-1:0] expected;

    if (queue_model.size() == 0) begin
      fail("pop with an empty model queue");
      return;
    end
    entry = queue_model[0];
    count = (fifo_model.size() != 0) ? fifo_model[0] : '0;
    if (entry.loss && (fifo_model.size() == 0)) begin
      fail("model flag without a count");
    end
    expected = record_of(entry, count);
    if (queue_record !== expected) begin
      fail($sformatf("record %h, expected %h", queue_record, expected));
    end
    pops++;
    if (entry.loss) begin
      flagged_pops++;
      last_flag_count = count;
    end
    if (entry.tagless) begin
      tagless_pops++;
    end
  endtask

  // Queue stage: decide on the tag against the level of this clock
  task automatic queue_stage(output logic written, output logic pushed, output logic dropped);
    int slot;
    logic tag_here;
    logic reported;
    logic tagless_due;
    entry_t entry;

    slot = ring(cycle - QUEUE_STAGE);
    tag_here = queue_in[slot];
    written = 1'b0;
    pushed = 1'b0;
    dropped = 1'b0;
    reported = 1'b0;
    tagless_due = !tag_here && run_pending && (level <= QUEUE_DEPTH / 2);

    if (tag_here && (level == QUEUE_DEPTH)) begin
      // Drop at a full queue and count the run
      dropped = 1'b1;
      drops++;
      run_count = run_pending ? add_saturating(run_count, 1) : 1;
      run_pending = 1'b1;
      run_time = arrival[slot].time_value;
      run_falling = arrival[slot].falling;
    end else if (tag_here || tagless_due) begin
      reported = run_pending;
      entry = '0;
      entry.tagless = !tag_here;
      entry.falling = tag_here ? arrival[slot].falling : run_falling;
      entry.time_value = tag_here ? arrival[slot].time_value : run_time;
      entry.decided = cycle;
      if (reported && (fifo_model.size() < FIFO_DEPTH)) begin
        entry.loss = 1'b1;
        pushed = 1'b1;
      end else if (reported) begin
        fifo_model[fifo_model.size()-1] = add_saturating(fifo_model[fifo_model.size()-1], run_count);
        merges++;
      end
      if (tag_here || entry.loss) begin
        queue_model.push_back(entry);
        written = 1'b1;
      end
      if (pushed) begin
        fifo_model.push_back(run_count);
      end
      if (reported) begin
        run_pending = 1'b0;
        run_count = '0;
      end
    end
  endtask

  // Divider stage, taking new settings from a token first
  task automatic divider_stage(output logic dropped);
    int slot;
    logic pass;
    int divider;

    slot = ring(cycle - DIVIDER_STAGE);
    dropped = 1'b0;
    if (token_at[slot]) begin
      if (token_settings[slot].divider != divider_settings.divider) begin
        divide_count = 0;
      end
      divider_settings = token_settings[slot];
    end

    expect_lane_valid = filter_pass[slot];
    expect_lane_falling = arrival[slot].falling;
    expect_lane_time = arrival[slot].time_value;
    queue_in[slot] = 1'b0;
    if (filter_pass[slot]) begin
      divider = int'(divider_settings.divider);
      pass = (divider <= 1) || (divide_count == 0);
      if (divider > 1) begin
        divide_count = (divide_count + 1) % divider;
      end
      expect_lane_valid = pass;
      queue_in[slot] = pass && divider_settings.stream;
      dropped = !pass;
      if (!pass) begin
        divider_drops++;
      end
    end
  endtask

  // Filter stage: edge select, gate and dead time
  task automatic filter_stage(output logic dropped);
    int slot;
    settings_t value;
    logic edge_ok;
    logic gate_source;
    logic gate_ok;
    logic dead_ok;

    slot = ring(cycle - FILTER_STAGE);
    dropped = 1'b0;
    if (token_at[slot]) begin
      filter_settings = token_settings[slot];
    end
    value = filter_settings;
    filter_pass[slot] = 1'b0;
    if (arrival[slot].valid) begin
      edge_ok = arrival[slot].falling ? value.falling : value.rising;
      if (int'(value.gate) == CHANNEL) begin
        gate_source = own_level;
      end else if (int'(value.gate) < CHANNELS) begin
        gate_source = other_levels[int'(value.gate)];
      end else begin
        gate_source = 1'b0;
      end
      gate_ok = !value.gate_enable || (gate_source == value.gate_level);
      dead_ok = 1'b0;
      if (edge_ok && gate_ok) begin
        dead_ok = (value.dead_time == 0) || !has_last_pass || ((cycle - last_pass_cycle) > int'(value.dead_time));
        if (dead_ok) begin
          has_last_pass = 1'b1;
          last_pass_cycle = cycle;
        end
      end
      filter_pass[slot] = edge_ok && gate_ok && dead_ok;
      if (!edge_ok) begin
        edge_drops++;
      end else if (!gate_ok) begin
        gate_drops++;
      end else if (!dead_ok) begin
        dead_drops++;
      end
      dropped = !filter_pass[slot];
      own_level = !arrival[slot].falling;
    end
  endtask

  // Take the tag of this clock, clamped to the last one
  task automatic arrival_stage();
    int slot;
    tag_t tag;

    slot = ring(cycle);
    tag = '0;
    token_at[slot] = token_in;
    if (token_in) begin
      token_settings[slot].rising = pending_ctrl[`HL_CTRL_RISING];
      token_settings[slot].falling = pending_ctrl[`HL_CTRL_FALLING];
      token_settings[slot].gate_enable = pending_ctrl[`HL_CTRL_GATE_ENABLE];
      token_settings[slot].gate_level = pending_ctrl[`HL_CTRL_GATE_LEVEL];
      token_settings[slot].gate = pending_ctrl[`HL_CTRL_GATE_MSB:`HL_CTRL_GATE_LSB];
      token_settings[slot].stream = pending_ctrl[`HL_CTRL_STREAM];
      token_settings[slot].dead_time = pending_dead_time;
      token_settings[slot].divider = pending_divider;
    end
    if (tag_valid && !flush) begin
      tag.valid = 1'b1;
      tag.falling = tag_falling;
      tag.missing = tag_missing;
      tag.time_value = tag_time;
      if (has_last_time && earlier(tag_time, last_time)) begin
        tag.time_value = last_time;
        clamps++;
      end
      has_last_time = 1'b1;
      last_time = tag.time_value;
    end
    arrival[slot] = tag;
  endtask

  // Step the model at every rising edge
  always @(posedge clk) begin
    logic popped;
    logic popped_flag;
    logic written;
    logic pushed;
    logic lost;
    logic filter_dropped;
    logic divider_dropped;
    logic [COUNTER_WIDTH-1:0] increment [COUNTERS];
    tag_t counted;

    if (model_ready && rst_n) begin
      check_outputs();
    end

    popped = model_ready && queue_valid && queue_ready;
    popped_flag = 1'b0;
    if (popped) begin
      popped_flag = queue_model.size() != 0 && queue_model[0].loss;
      check_pop();
      back_to_back = popped_last ? back_to_back + 1 : 1;
      if (back_to_back > longest_burst) begin
        longest_burst = back_to_back;
      end
    end
    popped_last = popped;

    // Read bus returns the counter as it is in this clock
    expect_counter_valid = 1'b1;
    expect_counter_value = (int'(counter_select) < COUNTERS) ? counters[counter_select] : '0;

    if (!rst_n) begin
      model_reset();
      model_ready = 1'b1;
      expect_counter_value = '0;
    end else if (model_ready) begin
      for (int index = 0; index < COUNTERS; index++) begin
        increment[index] = '0;
      end

      written = 1'b0;
      pushed = 1'b0;
      lost = 1'b0;
      filter_dropped = 1'b0;
      divider_dropped = 1'b0;
      if (!flush) begin
        queue_stage(written, pushed, lost);
      end
      divider_stage(divider_dropped);
      filter_stage(filter_dropped);
      counted = arrival[ring(cycle - COUNT_STAGE)];

      // Count the events of this clock
      increment[`HL_COUNTER_ACCEPTED] = COUNTER_WIDTH'(counted.valid);
      increment[`HL_COUNTER_MISSING] = COUNTER_WIDTH'(counted.valid && counted.missing);
      increment[`HL_COUNTER_MISS] = COUNTER_WIDTH'(miss_held);
      increment[`HL_COUNTER_FILTERED] = COUNTER_WIDTH'(filtered_held);
      increment[`HL_COUNTER_LOST] = COUNTER_WIDTH'(lost_held);
      filtered_held = 2'(filter_dropped) + 2'(divider_dropped);
      lost_held = lost;
      for (int index = 0; index < COUNTERS; index++) begin
        counters[index] = counters[index] + increment[index];
      end

      expect_loss_event = lost;
      expect_miss_event = (miss_held != 0);
      miss_held = miss_count;

      // Pops leave after this clock's decision
      if (popped) begin
        void'(queue_model.pop_front());
        if (popped_flag) begin
          void'(fifo_model.pop_front());
        end
      end
      level = level + int'(written) - int'(popped);

      if (flush) begin
        model_clear();
      end
      arrival_stage();
    end

    // Shift the watermark inputs
    for (int index = WATERMARK_LATENCY - 1; index > 0; index--) begin
      watermark_base_history[index] = watermark_base_history[index-1];
      watermark_offset_history[index] = watermark_offset_history[index-1];
    end
    watermark_base_history[0] = wm_base;
    watermark_offset_history[0] = active_offset;
    watermark_warm = rst_n ? watermark_warm + 1 : 0;

    cycle++;
  end

  // Stimulus

  // Drive the free-running inputs on the falling edge
  always @(negedge clk) begin
    case (ready_mode)
      READY_LOW:    queue_ready = 1'b0;
      READY_HIGH:   queue_ready = 1'b1;
      READY_RANDOM: queue_ready = ($urandom_range(99) < ready_percent);
      default:      queue_ready = (ready_credits > 0);
    endcase
    for (int index = 0; index < CHANNELS; index++) begin
      if ($urandom_range(99) < level_toggle_percent) begin
        other_levels[index] = !other_levels[index];
      end
    end
    miss_count = ($urandom_range(99) < miss_percent) ? 2'($urandom_range(2)) : 2'd0;
    counter_select = 3'($urandom_range(5));
    wm_base = wm_base + PERIOD;
  end

  always @(posedge clk) begin
    if (queue_valid && queue_ready && (ready_credits > 0)) begin
      ready_credits = ready_credits - 1;
    end
    if (rst_n && token_out && (tokens_in_flight > 0)) begin
      tokens_in_flight = tokens_in_flight - 1;
    end
  end

  task automatic tick();
    @(negedge clk);
    tag_valid = 1'b0;
    token_in = 1'b0;
    flush = 1'b0;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  function automatic logic [TIME_WIDTH-1:0] next_time(input int step_max);
    now_time = now_time + TIME_WIDTH'($urandom_range(step_max));
    return now_time;
  endfunction

  // Put a tag on the inputs for the next clock
  task automatic put_tag(input logic falling, input logic [TIME_WIDTH-1:0] time_value);
    tag_valid = 1'b1;
    tag_falling = falling;
    tag_time = time_value;
    tag_missing = ($urandom_range(7) == 0);
  endtask

  task automatic send(input logic falling, input logic [TIME_WIDTH-1:0] time_value);
    put_tag(falling, time_value);
    tick();
  endtask

  // Send an apply token, optionally beside a tag, once the last one has left
  task automatic apply(input settings_t value, input bit with_tag = 1'b0, input bit with_flush = 1'b0);
    while (tokens_in_flight != 0) begin
      tick();
    end
    settings = value;
    pending_ctrl = ctrl_word(value);
    pending_dead_time = value.dead_time;
    pending_divider = value.divider;
    token_in = 1'b1;
    tokens_in_flight = tokens_in_flight + 1;
    if (with_tag) begin
      put_tag(1'($urandom_range(1)), next_time(3000));
    end
    flush = with_flush;
    tick();
  endtask

  // Random tags at a given rate, some out of order, for a number of clocks
  task automatic traffic(input int clocks, input int percent, input int step_max = 6000,
                         input int backward_percent = 0);
    logic [TIME_WIDTH-1:0] time_value;
    for (int index = 0; index < clocks; index++) begin
      if ($urandom_range(99) < percent) begin
        time_value = next_time(step_max);
        if ($urandom_range(99) < backward_percent) begin
          time_value = time_value - TIME_WIDTH'($urandom_range(3 * step_max));
        end
        put_tag(1'($urandom_range(1)), time_value);
      end
      tick();
    end
  endtask

  // Tags far apart, up to 2^56 either way, so both halves of the order
  // compare decide
  task automatic far_traffic(input int clocks);
    logic [TIME_WIDTH-1:0] distance;
    for (int index = 0; index < clocks; index++) begin
      distance = TIME_WIDTH'({$urandom, $urandom} >> $urandom_range(8, 40));
      case ($urandom_range(3))
        0: now_time = now_time + distance;
        1: now_time = now_time - distance;
        2: now_time = {now_time[TIME_WIDTH-1:29] + 29'($urandom_range(1)), 29'($urandom)};
        default: now_time = now_time + TIME_WIDTH'($urandom_range(100));
      endcase
      put_tag(1'($urandom_range(1)), now_time);
      tick();
    end

    // Go on from the newest time, or every later tag would be clamped
    ticks(2);
    now_time = last_time;
  endtask

  // Preload the counters and the run count near a carry or the top, in the
  // unit and in the model at once. Counts of 2^48 cannot be reached by traffic.
  task automatic preload_counters(input logic [COUNTER_WIDTH-1:0] value);
    u_dut.u_accepted.low_reg = value[COUNTER_WIDTH/2-1:0];
    u_dut.u_accepted.high_reg = value[COUNTER_WIDTH-1:COUNTER_WIDTH/2];
    u_dut.u_accepted.carry_reg = 1'b0;
    u_dut.u_filtered.low_reg = value[COUNTER_WIDTH/2-1:0];
    u_dut.u_filtered.high_reg = value[COUNTER_WIDTH-1:COUNTER_WIDTH/2];
    u_dut.u_filtered.carry_reg = 1'b0;
    u_dut.u_lost.low_reg = value[COUNTER_WIDTH/2-1:0];
    u_dut.u_lost.high_reg = value[COUNTER_WIDTH-1:COUNTER_WIDTH/2];
    u_dut.u_lost.carry_reg = 1'b0;
    u_dut.u_miss.low_reg = value[COUNTER_WIDTH/2-1:0];
    u_dut.u_miss.high_reg = value[COUNTER_WIDTH-1:COUNTER_WIDTH/2];
    u_dut.u_miss.carry_reg = 1'b0;
    u_dut.u_missing.low_reg = value[COUNTER_WIDTH/2-1:0];
    u_dut.u_missing.high_reg = value[COUNTER_WIDTH-1:COUNTER_WIDTH/2];
    u_dut.u_missing.carry_reg = 1'b0;
    for (int index = 0; index < COUNTERS; index++) begin
      counters[index] = value;
    end
  endtask

  task automatic preload_run(input logic [COUNT_WIDTH-1:0] value);
    u_dut.u_queue.u_run_count.low_reg = value[COUNT_WIDTH/2-1:0];
    u_dut.u_queue.u_run_count.high_reg = value[COUNT_WIDTH-1:COUNT_WIDTH/2];
    u_dut.u_queue.u_run_count.carry_reg = 1'b0;
    run_count = value;
  endtask

  // Counters across the half carry and the wrap
  task automatic counter_wrap();
    $display("%s: counters across the carry and the wrap", NAME);
    miss_percent = 40;
    apply(random_settings());
    ready_mode = READY_RANDOM;
    preload_counters(COUNTER_WIDTH'(24'hfffffd));
    traffic(40, 90);
    preload_counters('1 - COUNTER_WIDTH'(2));
    traffic(40, 90);
    miss_percent = 0;
    drain("counters");
  endtask

  // Runs whose counts saturate, alone and when merged into a full FIFO
  task automatic saturated_runs();
    $display("%s: saturating loss counts", NAME);
    apply(stream_all());
    ready_mode = READY_LOW;
    for (int index = 0; index < QUEUE_DEPTH + 2; index++) begin
      send(1'($urandom_range(1)), next_time(3000));
    end
    ticks(QUEUE_STAGE + 1);
    preload_run('1 - COUNT_WIDTH'(1));
    for (int index = 0; index < 3; index++) begin
      send(1'($urandom_range(1)), next_time(3000));
    end
    ticks(QUEUE_STAGE + 1);
    ready_mode = READY_HIGH;
    traffic(QUEUE_DEPTH, 50);
    drain("saturated run");
    if (last_flag_count != COUNT_MAX) begin
      fail($sformatf("saturated run: count %h", last_flag_count));
    end
    silent_run(2, 1'b1, 1'b1);
    if (last_flag_count != COUNT_MAX) begin
      fail($sformatf("saturated merge: count %h", last_flag_count));
    end
  endtask

  // Pop everything and wait until the unit and the model are idle
  task automatic drain(input string label);
    int limit;
    ready_mode = READY_HIGH;
    limit = 0;
    while ((model_busy() || busy || (tokens_in_flight != 0)) && (limit < 8 * QUEUE_DEPTH + 100)) begin
      tick();
      limit++;
    end
    tick();
    if (busy || model_busy()) begin
      fail($sformatf("%s: not idle after draining", label));
    end
  endtask

  task automatic pulse_flush();
    flush = 1'b1;
    tick();
  endtask

  task automatic report(input string label);
    $display("%s: %s done, %0d pops (%0d flagged, %0d tagless), %0d drops, %0d merges, %0d errors",
             NAME, label, pops, flagged_pops, tagless_pops, drops, merges, errors);
  endtask

  // Fill the queue with the merge stopped, drop some tags, then let it run
  task automatic full_queue(input int extra);
    int flagged_before;
    int lost_before;
    $display("%s: full queue, %0d drops", NAME, extra);
    ready_mode = READY_LOW;
    flagged_before = flagged_pops;
    lost_before = drops;
    for (int index = 0; index < QUEUE_DEPTH + extra; index++) begin
      send(1'($urandom_range(1)), next_time(3000));
    end
    ticks(QUEUE_STAGE + 2);
    if (level != QUEUE_DEPTH || drops - lost_before != extra) begin
      fail($sformatf("full queue: level %0d, %0d drops", level, drops - lost_before));
    end

    // Pop back to back while more tags arrive
    ready_mode = READY_HIGH;
    longest_burst = 0;
    traffic(2 * QUEUE_DEPTH, 50);
    drain("full queue");
    if (flagged_pops - flagged_before != 1 || last_flag_count != COUNT_WIDTH'(extra)) begin
      fail($sformatf("full queue: %0d flagged entries, last count %0d, expected one of %0d",
                     flagged_pops - flagged_before, last_flag_count, extra));
    end
    if (longest_burst < QUEUE_DEPTH) begin
      fail($sformatf("full queue: longest run of pops %0d, below %0d", longest_burst, QUEUE_DEPTH));
    end
  endtask

  // Runs separated by single pops, more than the count FIFO holds
  task automatic many_runs(input int runs);
    int merges_before;
    $display("%s: %0d runs against a count FIFO of %0d", NAME, runs, FIFO_DEPTH);
    merges_before = merges;
    ready_mode = READY_LOW;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      send(1'($urandom_range(1)), next_time(3000));
    end
    ready_mode = READY_CREDIT;
    for (int run = 0; run < runs; run++) begin
      // Drop a few tags at the full queue
      for (int index = 0; index <= run % 3; index++) begin
        send(1'($urandom_range(1)), next_time(3000));
      end
      ticks(QUEUE_STAGE + 1);

      // Free one entry, which the next tag takes with the run's report
      ready_credits = 1;
      while (ready_credits != 0) begin
        tick();
      end
      ticks(2);
      send(1'($urandom_range(1)), next_time(3000));
      ticks(QUEUE_STAGE + 1);
    end
    drain("runs");
    if (merges - merges_before != runs - FIFO_DEPTH) begin
      fail($sformatf("runs: %0d merged, expected %0d", merges - merges_before, runs - FIFO_DEPTH));
    end
  endtask

  // A run and then silence, reported at half depth by a tagless entry, or
  // merged into the newest count when the count FIFO is full
  task automatic silent_run(input int extra, input bit counts_full, input bit saturate = 1'b0);
    int tagless_before;
    int merges_before;
    int limit;
    $display("%s: run of %0d then silence, count FIFO %s", NAME, extra, counts_full ? "full" : "free");
    ready_mode = READY_LOW;
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      send(1'($urandom_range(1)), next_time(3000));
    end
    if (counts_full) begin
      ready_mode = READY_CREDIT;
      for (int run = 0; run < FIFO_DEPTH; run++) begin
        send(1'($urandom_range(1)), next_time(3000));
        ticks(QUEUE_STAGE + 1);
        ready_credits = 1;
        while (ready_credits != 0) begin
          tick();
        end
        ticks(2);
        send(1'($urandom_range(1)), next_time(3000));
        ticks(QUEUE_STAGE + 1);
      end
      if (fifo_model.size() != FIFO_DEPTH) begin
        fail($sformatf("silent run: %0d counts queued, expected %0d", fifo_model.size(), FIFO_DEPTH));
      end
    end
    for (int index = 0; index < extra; index++) begin
      send(1'($urandom_range(1)), next_time(3000));
    end
    ticks(QUEUE_STAGE + 2);
    if (saturate) begin
      preload_run(COUNT_MAX);
    end

    // Pop slowly with no tags until the report is out
    tagless_before = tagless_pops;
    merges_before = merges;
    ready_mode = READY_RANDOM;
    ready_percent = 30;
    limit = 0;
    while (run_pending && (limit < 20 * QUEUE_DEPTH)) begin
      tick();
      limit++;
    end
    if (run_pending) begin
      fail("silent run: run never reported");
    end
    drain("silent run");
    if (counts_full && (merges - merges_before != 1 || tagless_pops != tagless_before)) begin
      fail($sformatf("silent run: %0d merges, %0d tagless entries", merges - merges_before,
                     tagless_pops - tagless_before));
    end
    if (!counts_full && (tagless_pops - tagless_before != 1 || last_flag_count != COUNT_WIDTH'(extra))) begin
      fail($sformatf("silent run: %0d tagless entries, count %0d", tagless_pops - tagless_before,
                     last_flag_count));
    end
  endtask

  function automatic settings_t stream_all();
    settings_t value;
    value = reset_settings();
    value.stream = 1'b1;
    return value;
  endfunction

  function automatic settings_t random_settings();
    settings_t value;
    value = '0;
    value.rising = ($urandom_range(4) != 0);
    value.falling = ($urandom_range(4) != 0);
    value.gate_enable = ($urandom_range(3) == 0);
    value.gate_level = 1'($urandom_range(1));
    value.gate = 4'($urandom_range(CHANNELS));
    value.stream = ($urandom_range(5) != 0);
    value.dead_time = ($urandom_range(2) == 0) ? 16'($urandom_range(6)) : '0;
    value.divider = ($urandom_range(2) == 0) ? 16'($urandom_range(7)) : '0;
    return value;
  endfunction

  task automatic quick_cases();
    settings_t value;

    // Defaults: both edges on the lane, nothing queued
    $display("%s: reset settings", NAME);
    traffic(100, 60);
    drain("reset settings");
    if (pops != 0) begin
      fail("reset settings queued a tag");
    end

    // Edge select alone
    for (int select = 0; select < 4; select++) begin
      value = stream_all();
      value.rising = select[0];
      value.falling = select[1];
      $display("%s: edge select rising %b falling %b", NAME, value.rising, value.falling);
      apply(value);
      traffic(120, 70);
      drain("edge select");
    end

    // Gate by another channel, by this channel and by a channel not built
    level_toggle_percent = 15;
    for (int gate_case = 0; gate_case < 6; gate_case++) begin
      value = stream_all();
      value.gate_enable = 1'b1;
      value.gate_level = gate_case[0];
      case (gate_case / 2)
        0: value.gate = 4'((CHANNEL + 1) % CHANNELS);
        1: value.gate = 4'(CHANNEL);
        default: value.gate = 4'(CHANNELS);
      endcase
      $display("%s: gate on channel %0d at level %b", NAME, value.gate, value.gate_level);
      apply(value);
      traffic(200, 70);
      drain("gate");
    end
    level_toggle_percent = 0;

    // Dead time alone, with gaps from none up
    for (int dead_case = 0; dead_case < 4; dead_case++) begin
      value = stream_all();
      value.dead_time = (dead_case == 3) ? 16'd5 : 16'(dead_case);
      $display("%s: dead time %0d", NAME, value.dead_time);
      apply(value);
      traffic(150, 100);
      traffic(250, 40);
      drain("dead time");
    end

    // Divider alone, then changed by applies beside tags
    for (int divide_case = 0; divide_case < 5; divide_case++) begin
      value = stream_all();
      case (divide_case)
        0: value.divider = 16'd0;
        1: value.divider = 16'd1;
        2: value.divider = 16'd2;
        3: value.divider = 16'd3;
        default: value.divider = 16'd7;
      endcase
      $display("%s: divider %0d", NAME, value.divider);
      apply(value);
      traffic(200, 60);
      drain("divider");
    end
    $display("%s: divider changed by apply", NAME);
    value = stream_all();
    value.divider = 16'd3;
    apply(value);
    traffic(10, 100);
    apply(value, 1'b1);
    traffic(10, 100);
    value.divider = 16'd5;
    apply(value, 1'b1);
    traffic(20, 100);
    value.divider = 16'd2;
    apply(value);
    traffic(20, 60);
    drain("divider change");

    // Lane only
    $display("%s: stream off", NAME);
    value = stream_all();
    value.stream = 1'b0;
    value.divider = 16'd2;
    apply(value);
    traffic(150, 70);
    drain("stream off");

    // Out-of-order tags, also across the time wrap
    $display("%s: order clamp", NAME);
    apply(stream_all());
    miss_percent = 30;
    traffic(300, 80, 3000, 30);
    now_time = '1 - TIME_WIDTH'(20000);
    traffic(300, 80, 3000, 30);
    far_traffic(400);
    drain("order clamp");

    // Every filter at once, in random combinations
    level_toggle_percent = 10;
    for (int combined = 0; combined < 12; combined++) begin
      value = random_settings();
      $display("%s: combined, edges %b%b gate %b/%0d/%b dead %0d divider %0d stream %b", NAME,
               value.rising, value.falling, value.gate_enable, value.gate, value.gate_level,
               value.dead_time, value.divider, value.stream);
      apply(value, 1'b1);
      ready_mode = READY_RANDOM;
      ready_percent = 70;
      traffic(200, 70, 6000, 5);
    end
    level_toggle_percent = 0;
    miss_percent = 0;
    drain("combined");
    report("filters");

    // Queue and loss reporting
    apply(stream_all());
    full_queue(5);
    many_runs(FIFO_DEPTH + 3);
    silent_run(6, 1'b0);
    silent_run(3, 1'b1);
    saturated_runs();
    counter_wrap();
    report("queue");

    // Random merge pressure at full rate
    $display("%s: random ready", NAME);
    apply(stream_all());
    for (int pressure = 0; pressure < 4; pressure++) begin
      ready_mode = READY_RANDOM;
      ready_percent = 20 + 25 * pressure;
      traffic(500, 95);
    end
    drain("random ready");
    report("random ready");

    // Flush in mid-traffic, with the queue full and beside a token
    $display("%s: flush", NAME);
    apply(stream_all());
    for (int flush_case = 0; flush_case < 16; flush_case++) begin
      ready_mode = READY_RANDOM;
      ready_percent = (flush_case % 3) * 30;
      miss_percent = (flush_case % 2 == 0) ? 100 : 20;
      traffic($urandom_range(20, 4 * QUEUE_DEPTH), 80);
      value = random_settings();
      value.stream = 1'b1;
      case (flush_case % 4)
        0: begin
          put_tag(1'($urandom_range(1)), next_time(3000));
          pulse_flush();
        end
        1: apply(value, 1'b1, 1'b1);
        2: begin
          apply(value, 1'b1);
          traffic($urandom_range(3), 100);
          pulse_flush();
        end
        default: begin
          apply(value);
          put_tag(1'($urandom_range(1)), next_time(3000));
          pulse_flush();
        end
      endcase
      miss_percent = 20;
      traffic(8, 100);
    end
    miss_percent = 0;
    drain("flush");
    report("flush");

    // Watermark with offsets at both ends of the range and a base wrap
    $display("%s: watermark", NAME);
    for (int offset_case = 0; offset_case < 8; offset_case++) begin
      case (offset_case)
        0: active_offset = 16'h8000;
        1: active_offset = 16'h7fff;
        2: active_offset = 16'hffff;
        3: active_offset = 16'h0000;
        default: active_offset = 16'($urandom);
      endcase
      if (offset_case == 4) begin
        wm_base = '1 - 10 * PERIOD;
      end
      traffic(40, 30);
    end
    drain("watermark");

    // Everything at random
    $display("%s: random mix", NAME);
    level_toggle_percent = 5;
    miss_percent = 10;
    for (int block = 0; block < 20; block++) begin
      value = random_settings();
      apply(value, 1'($urandom_range(1)));
      ready_mode = READY_RANDOM;
      ready_percent = $urandom_range(10, 100);
      active_offset = 16'($urandom);
      traffic($urandom_range(50, 300), $urandom_range(10, 100), 6000, 3);
      if ($urandom_range(5) == 0) begin
        pulse_flush();
      end
    end
    level_toggle_percent = 0;
    miss_percent = 0;
    drain("random mix");
    report("random mix");
  endtask

  task automatic deep_cases();
    apply(stream_all());
    full_queue(7);
    silent_run(9, 1'b0);
    report("deep queue");

    $display("%s: random ready", NAME);
    for (int pressure = 0; pressure < 3; pressure++) begin
      ready_mode = READY_RANDOM;
      ready_percent = 40 + 30 * pressure;
      traffic(1500, 90);
    end
    drain("deep random");
    report("deep random");
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    edge_drops = 0;
    gate_drops = 0;
    dead_drops = 0;
    divider_drops = 0;
    clamps = 0;
    checks = 0;
    pops = 0;
    flagged_pops = 0;
    tagless_pops = 0;
    drops = 0;
    merges = 0;
    lane_tags = 0;
    back_to_back = 0;
    longest_burst = 0;
    popped_last = 1'b0;
    last_flag_count = '0;
    model_ready = 1'b0;
    cycle = 0;

    rst_n = 1'b0;
    flush = 1'b0;
    tag_valid = 1'b0;
    tag_falling = 1'b0;
    tag_time = '0;
    tag_missing = 1'b0;
    token_in = 1'b0;
    miss_count = 2'd0;
    active_enable = 1'b1;
    settings = reset_settings();
    pending_ctrl = ctrl_word(settings);
    pending_dead_time = '0;
    pending_divider = '0;
    active_offset = '0;
    wm_base = TIME_WIDTH'({$urandom, $urandom});
    other_levels = '0;
    counter_select = '0;
    ready_mode = READY_LOW;
    ready_percent = 50;
    ready_credits = 0;
    level_toggle_percent = 0;
    miss_percent = 0;
    tokens_in_flight = 0;
    now_time = TIME_WIDTH'({$urandom, $urandom});

    ticks(4);
    rst_n = 1'b1;
    ticks(2);
    $display("%s: channel %0d of %0d, queue depth %0d", NAME, CHANNEL, CHANNELS, QUEUE_DEPTH);

    if (DEEP) begin
      deep_cases();
    end else begin
      quick_cases();
    end

    // Reset in mid-traffic, then traffic from the first clock after it
    $display("%s: reset in mid-traffic", NAME);
    apply(stream_all());
    ready_mode = READY_RANDOM;
    traffic(3 * QUEUE_DEPTH, 90);
    rst_n = 1'b0;
    tokens_in_flight = 0;
    tick();
    rst_n = 1'b1;
    traffic(50, 100);
    apply(stream_all());
    traffic(2 * QUEUE_DEPTH, 90);
    drain("reset");

    // Every rule must have been exercised
    $display("%s: drops by edge %0d, gate %0d, dead time %0d, divider %0d, queue %0d; %0d clamped", NAME,
             edge_drops, gate_drops, dead_drops, divider_drops, drops, clamps);
    if (!DEEP && (edge_drops == 0 || gate_drops == 0 || dead_drops == 0 || divider_drops == 0
                  || clamps == 0 || merges == 0)) begin
      fail("a filter, clamp or merge case was never reached");
    end
    if (drops == 0 || flagged_pops == 0 || tagless_pops == 0) begin
      fail("a loss case was never reached");
    end
    $display("%s: %0d clocks checked, %0d lane tags, %0d pops, %0d errors", NAME, checks, lane_tags, pops,
             errors);
    done = 1'b1;
  end

endmodule

module tb_hl_chq;

  localparam int BENCHES = 2;

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors [BENCHES];
  int                 total_errors;

  initial clk = 1'b0;
  always #1.0415 clk = ~clk;

  // Small queue, every case
  tb_hl_chq_bench #(
    .NAME       ("chq_16"),
    .CHANNEL    (2),
    .CHANNELS   (4),
    .QUEUE_DEPTH(16),
    .DEEP       (1'b0)
  ) u_quick (
    .clk   (clk),
    .done  (done[0]),
    .errors(errors[0])
  );

  // Shipped queue through the RAM macros
  tb_hl_chq_bench #(
    .NAME       ("chq_1024"),
    .CHANNEL    (13),
    .CHANNELS   (16),
    .QUEUE_DEPTH(1024),
    .DEEP       (1'b1)
  ) u_deep (
    .clk   (clk),
    .done  (done[1]),
    .errors(errors[1])
  );

  initial begin
    wait (&done);
    total_errors = 0;
    foreach (errors[index]) total_errors += errors[index];
    if (total_errors == 0) begin
      $display("PASS tb_hl_chq");
    end else begin
      $error("FAIL tb_hl_chq: %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "FAIL tb_hl_chq: timeout");
  end

endmodule
