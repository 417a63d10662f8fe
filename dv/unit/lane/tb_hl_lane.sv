// Analysis lane testbench

`include "hl_defs.vh"

module tb_hl_lane;

  localparam int CHANNELS = 16;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam int OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam int SETTLE = `HL_BUS_SETTLE;
  localparam int WM_LAG = `HL_WM_LAG;
  localparam longint PERIOD = `HL_PERIOD_LSB;
  localparam longint TIME_MASK = (64'sd1 <<< TIME_WIDTH) - 1;
  localparam longint COUNT_MASK = (64'sd1 <<< COUNT_WIDTH) - 1;

  // Clocks from sample k to the lane of hl_chq, for the first edge of a
  // sample (HL_CAP_LATENCY + HL_FIN_LATENCY + four hl_chq stages). The held
  // edge follows one clock later.
  localparam int LANE_LATENCY = `HL_CAP_LATENCY + `HL_FIN_LATENCY + 4;
  localparam int BUS_LATENCY = 4;
  localparam int RING = 64;
  localparam int CYCLES = 24000;
  localparam int LIMIT = 200000;

  typedef struct packed {
    logic                  falling;
    logic [TIME_WIDTH-1:0] time_value;
    int                    due;
  } expected_t;

  typedef struct packed {
    int                    cycle;
    int                    channel;
    logic [TIME_WIDTH-1:0] time_value;
  } delivered_t;

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 flush;
  logic [CHANNELS-1:0]                  lane_valid;
  logic [CHANNELS-1:0]                  lane_falling;
  logic [CHANNELS*TIME_WIDTH-1:0]       lane_time;
  logic [CHANNELS*OFFSET_WIDTH-1:0]     active_offset;
  logic [TIME_WIDTH-1:0]                wm_base;
  logic [CHANNELS-1:0]                  bus_valid;
  logic [CHANNELS-1:0]                  bus_falling;
  logic [CHANNELS*TIME_WIDTH-1:0]       bus_time;
  logic [TIME_WIDTH-1:0]                bus_horizon;

  hl_lane #(
    .CHANNELS(CHANNELS)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .lane_valid   (lane_valid),
    .lane_falling (lane_falling),
    .lane_time    (lane_time),
    .active_offset(active_offset),
    .wm_base      (wm_base),
    .bus_valid    (bus_valid),
    .bus_falling  (bus_falling),
    .bus_time     (bus_time),
    .bus_horizon  (bus_horizon)
  );

  always #1 clk = !clk;

  // Stimulus state
  int                    cycle;
  longint                count;
  longint                count_history [RING];
  logic [TIME_WIDTH-1:0] horizon_history [RING];
  int                    edge_percent;
  bit                    generate_edges;
  bit                    enabled [CHANNELS];
  int                    dead_until [CHANNELS];
  int                    offset [CHANNELS];
  bit                    last_valid [CHANNELS];
  longint                last_time [CHANNELS];
  bit                    scheduled [CHANNELS][RING];
  bit                    scheduled_falling [CHANNELS][RING];
  longint                scheduled_time [CHANNELS][RING];
  bit                    flush_request;
  bit                    load_request;
  longint                load_value;

  // Reference model
  expected_t             expected [CHANNELS][$];
  delivered_t            delivered [$];
  int                    errors;
  int                    events_in;
  int                    events_out;
  int                    held_edges;
  int                    offset_changes;
  int                    flushes;
  int                    loads;
  longint                first_slack_min;
  longint                settle_excess_max;
  int                    settle_reached;

  function automatic bit earlier(input longint a, input longint b);
    longint difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  // Signed distance a - b of two times less than 2^57 apart
  function automatic longint distance(input longint a, input longint b);
    longint difference;
    difference = (a - b) & TIME_MASK;
    return difference[TIME_WIDTH-1] ? difference - (64'sd1 <<< TIME_WIDTH) : difference;
  endfunction

  function automatic int delay_of(input int value);
    return ((value + 32768) >> 12) & 15;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("tb_hl_lane: cycle %0d: %s", cycle, message);
  endtask

  // Offsets with the extreme remainders and delays, or any value
  function automatic int random_offset();
    int delay;
    delay = $urandom_range(15);
    case ($urandom_range(3))
      0: return (delay - 8) * 4096;
      1: return (delay - 8) * 4096 + 4095;
      default: return int'($urandom_range(65535)) - 32768;
    endcase
  endfunction

  // Averages at both ends of their range more often than in between
  function automatic int random_average();
    case ($urandom_range(4))
      0: return 8191;
      1: return -3072;
      default: return int'($urandom_range(11263)) - 3072;
    endcase
  endfunction

  // Schedule one edge of sample k on its lane, clamped to the channel order
  task automatic schedule_edge(input int channel, input int lane_cycle, input bit falling, input longint sample_count);
    longint value;
    value = (sample_count * PERIOD - longint'(random_average()) + longint'(offset[channel])) & TIME_MASK;
    if (last_valid[channel] && earlier(value, last_time[channel])) begin
      value = last_time[channel];
    end
    last_valid[channel] = 1'b1;
    last_time[channel] = value;
    scheduled[channel][lane_cycle%RING] = 1'b1;
    scheduled_falling[channel][lane_cycle%RING] = falling;
    scheduled_time[channel][lane_cycle%RING] = value;
  endtask

  // Edges of the sample of this cycle: none, one, or two with the second held
  // and both polarities dead for two samples
  task automatic generate_sample();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (generate_edges && enabled[channel] && cycle >= dead_until[channel] &&
          $urandom_range(99) < edge_percent) begin
        bit falling;
        falling = 1'($urandom_range(1));
        schedule_edge(channel, cycle + LANE_LATENCY, falling, count);
        if ($urandom_range(3) == 0) begin
          schedule_edge(channel, cycle + LANE_LATENCY + 1, !falling, count);
          dead_until[channel] = cycle + 3;
          held_edges++;
        end
      end
    end
  endtask

  // Check the bus of this cycle against the model
  task automatic check_bus();
    logic [TIME_WIDTH-1:0] horizon_expected;

    horizon_expected = TIME_WIDTH'(((count_history[(cycle+RING-1)%RING] - longint'(WM_LAG)) & COUNT_MASK) * PERIOD + 1);
    if (bus_horizon !== horizon_expected) begin
      fail($sformatf("horizon %h, expected %h", bus_horizon, horizon_expected));
    end
    horizon_history[cycle%RING] = bus_horizon;

    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (bus_valid[channel] !== 1'b1) begin
        if (bus_valid[channel] !== 1'b0) begin
          fail($sformatf("channel %0d bus valid unknown", channel));
        end else if (expected[channel].size() != 0 && expected[channel][0].due <= cycle) begin
          fail($sformatf("channel %0d event at %h due in cycle %0d not delivered", channel,
                         expected[channel][0].time_value, expected[channel][0].due));
          void'(expected[channel].pop_front());
        end
        continue;
      end
      events_out++;
      if (expected[channel].size() == 0) begin
        fail($sformatf("channel %0d unexpected event at %h", channel, bus_time[channel*TIME_WIDTH+:TIME_WIDTH]));
        continue;
      end
      begin
        expected_t head;
        logic [TIME_WIDTH-1:0] value;
        head = expected[channel].pop_front();
        value = bus_time[channel*TIME_WIDTH+:TIME_WIDTH];
        if (value !== head.time_value || bus_falling[channel] !== head.falling) begin
          fail($sformatf("channel %0d event %b %h, expected %b %h", channel, bus_falling[channel], value,
                         head.falling, head.time_value));
        end
        if (head.due != cycle) begin
          fail($sformatf("channel %0d event delivered in cycle %0d, due in %0d", channel, cycle, head.due));
        end
        delivered.push_back('{cycle: cycle, channel: channel, time_value: value});
      end
    end
  endtask

  // Check both horizon guarantees, and how close the traffic came to them
  task automatic check_horizon();
    while (delivered.size() != 0 && delivered[0].cycle + SETTLE <= cycle) begin
      delivered_t item;
      longint first_slack;
      longint settle_excess;
      item = delivered.pop_front();
      first_slack = distance(longint'(item.time_value), longint'(horizon_history[(item.cycle+RING-1)%RING]));
      settle_excess = distance(longint'(item.time_value), longint'(horizon_history[(item.cycle+SETTLE-1)%RING]));
      if (first_slack < 0) begin
        fail($sformatf("channel %0d event of cycle %0d at %h before the horizon %h of the clock before",
                       item.channel, item.cycle, item.time_value, horizon_history[(item.cycle+RING-1)%RING]));
      end
      if (!earlier(longint'(item.time_value), longint'(horizon_history[(item.cycle+SETTLE)%RING]))) begin
        fail($sformatf("channel %0d event of cycle %0d at %h not before the horizon %h settle clocks on",
                       item.channel, item.cycle, item.time_value, horizon_history[(item.cycle+SETTLE)%RING]));
      end
      if (first_slack < first_slack_min) begin
        first_slack_min = first_slack;
      end
      if (settle_excess > settle_excess_max) begin
        settle_excess_max = settle_excess;
      end
      if (settle_excess >= 0) begin
        settle_reached++;
      end
    end
  endtask

  // Drive the inputs of this cycle and record what the lanes take
  task automatic drive_inputs();
    flush = flush_request;
    if (flush_request) begin
      flushes++;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        expected[channel].delete();
        last_valid[channel] = 1'b0;
        dead_until[channel] = cycle + 2;
      end
      flush_request = 1'b0;
    end

    if (load_request) begin
      count = load_value;
      loads++;
      load_request = 1'b0;
    end
    count_history[cycle%RING] = count;
    wm_base = TIME_WIDTH'(((count - longint'(WM_LAG)) & COUNT_MASK) * PERIOD);

    generate_sample();

    for (int channel = 0; channel < CHANNELS; channel++) begin
      active_offset[channel*OFFSET_WIDTH+:OFFSET_WIDTH] = OFFSET_WIDTH'(offset[channel]);
      lane_valid[channel] = scheduled[channel][cycle%RING];
      lane_falling[channel] = scheduled_falling[channel][cycle%RING];
      lane_time[channel*TIME_WIDTH+:TIME_WIDTH] = TIME_WIDTH'(scheduled_time[channel][cycle%RING]);
      if (!scheduled[channel][cycle%RING]) begin
        lane_falling[channel] = 1'($urandom_range(1));
        lane_time[channel*TIME_WIDTH+:TIME_WIDTH] = TIME_WIDTH'({$urandom, $urandom});
      end
      scheduled[channel][cycle%RING] = 1'b0;
      if (lane_valid[channel] && !flush) begin
        expected[channel].push_back('{falling: lane_falling[channel],
                                      time_value: lane_time[channel*TIME_WIDTH+:TIME_WIDTH],
                                      due: cycle + BUS_LATENCY + delay_of(offset[channel])});
        events_in++;
      end
    end
  endtask

  // One clock: check this cycle's outputs, then drive its inputs
  task automatic step();
    @(negedge clk);
    check_bus();
    check_horizon();
    drive_inputs();
    count = (count + 1) & COUNT_MASK;
    cycle++;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // Stop a channel, wait until its last edge has reached hl_lane, change its
  // offset and start it again. The other channels keep running.
  task automatic change_offset(input int channel, input int to_offset, input int wait_after);
    int from_offset;
    enabled[channel] = 1'b0;
    run(LANE_LATENCY + 1 + wait_after);
    from_offset = offset[channel];
    $display("cycle %0d: channel %0d offset %0d to %0d with %0d events waiting in its lane", cycle, channel,
             from_offset, to_offset, expected[channel].size());
    offset[channel] = to_offset;
    offset_changes++;
    enabled[channel] = 1'b1;
  endtask

  // Stop every channel, wait for the lanes to empty and load the counter
  task automatic load_counter(input longint value);
    generate_edges = 1'b0;
    run(LANE_LATENCY + 1 + 15 + BUS_LATENCY + SETTLE + 4);
    $display("cycle %0d: counter load of %0d", cycle, value);
    load_value = value;
    load_request = 1'b1;
    flush_request = 1'b1;
    generate_edges = 1'b1;
  endtask

  initial begin
    errors = 0;
    events_in = 0;
    events_out = 0;
    held_edges = 0;
    offset_changes = 0;
    flushes = 0;
    loads = 0;
    first_slack_min = 64'sh7fffffffffffffff;
    settle_excess_max = -(64'sh7fffffffffffffff);
    settle_reached = 0;
    flush_request = 1'b0;
    load_request = 1'b0;
    generate_edges = 1'b1;
    edge_percent = 70;
    count = 0;
    cycle = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      enabled[channel] = 1'b1;
      dead_until[channel] = 0;
      last_valid[channel] = 1'b0;
      offset[channel] = random_offset();
      for (int slot = 0; slot < RING; slot++) begin
        scheduled[channel][slot] = 1'b0;
      end
    end
    offset[0] = -32768;
    offset[1] = 32767;
    offset[2] = 0;
    for (int slot = 0; slot < RING; slot++) begin
      count_history[slot] = 0;
    end

    // Reset, with the watermark base of a counter held at 0
    rst_n = 1'b0;
    flush = 1'b0;
    lane_valid = '0;
    lane_falling = '0;
    lane_time = '0;
    wm_base = TIME_WIDTH'(((64'sd0 - longint'(WM_LAG)) & COUNT_MASK) * PERIOD);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      active_offset[channel*OFFSET_WIDTH+:OFFSET_WIDTH] = OFFSET_WIDTH'(offset[channel]);
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_hl_lane: random traffic on %0d lanes", CHANNELS);
    run(4000);

    $display("tb_hl_lane: full rate");
    edge_percent = 100;
    run(2000);
    edge_percent = 70;

    $display("tb_hl_lane: offset of a disabled channel changes while the others run");
    change_offset(3, -32768, 0);
    run(100);
    change_offset(3, 0, 1);
    run(100);
    change_offset(4, 32767, 0);
    run(100);
    change_offset(4, -32768, 1);
    run(100);
    change_offset(5, 32767, 3);
    run(100);
    for (int round = 0; round < 20; round++) begin
      change_offset($urandom_range(CHANNELS - 1), random_offset(), $urandom_range(8));
      run($urandom_range(100, 20));
    end

    $display("tb_hl_lane: flushes during traffic");
    repeat (8) begin
      run($urandom_range(60, 5));
      flush_request = 1'b1;
    end
    run(500);

    $display("tb_hl_lane: counter load across the wrap");
    load_counter(COUNT_MASK - 1500);
    run(3000);
    load_counter(1000);

    $display("tb_hl_lane: random traffic with new offsets");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      change_offset(channel, random_offset(), $urandom_range(4));
    end
    while (cycle < CYCLES) begin
      edge_percent = $urandom_range(100, 20);
      run(500);
    end

    // Drain
    generate_edges = 1'b0;
    run(LANE_LATENCY + 30);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (expected[channel].size() != 0) begin
        fail($sformatf("channel %0d still expects %0d events", channel, expected[channel].size()));
      end
    end

    $display("tb_hl_lane: %0d events in, %0d out, %0d held, %0d offset changes, %0d flushes, %0d loads",
             events_in, events_out, held_edges, offset_changes, flushes, loads);
    $display("tb_hl_lane: least time after the horizon of the clock before: %0d LSB", first_slack_min);
    $display("tb_hl_lane: most time at or after the horizon %0d clocks on: %0d LSB (%0d events)", SETTLE - 1,
             settle_excess_max, settle_reached);

    // The traffic must reach both bounds, so that neither guarantee holds
    // with any margin to spare
    if (first_slack_min != 0) begin
      fail("no event met the horizon of the clock before exactly");
    end
    if (settle_reached == 0) begin
      fail("no event reached the horizon one clock before the settle time");
    end
    if (held_edges < 100 || offset_changes < 20 || flushes < 8 || loads < 2 || events_out < 100000) begin
      fail("test did not reach every case");
    end

    if (errors == 0) begin
      $display("tb_hl_lane: PASS");
    end else begin
      $error("tb_hl_lane: FAIL, %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(2 * LIMIT);
    $error("tb_hl_lane: FAIL, watchdog at %0d clocks", LIMIT);
    $finish;
  end

endmodule
