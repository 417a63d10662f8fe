  // Measurement carries and result bounds

  // Counts at which time bit 39 is set, one region for each run, so that no run meets the times of another
  localparam longint CARRY_WINDOWS = longint'(1) << 27;
  localparam longint CARRY_DIFFERENCES = longint'(3) << 27;
  localparam longint CARRY_LONG = longint'(5) << 27;
  // The tag of an edge placed in clock k carries the count of clock k + 9 (the line's sample, then capture)
  localparam longint CARRY_LAG = 9;
  localparam longint FAR_WINDOW = longint'(1) << 20;
  localparam longint RESULT_BOTTOM = -(longint'(1) << 47);
  // Clocks of the long differences, a little over 1 ms at 480 MHz
  localparam longint LONG_CLOCKS = 481000;

  typedef struct {
    longint clock;
    int     channel;
  } carry_edge_t;

  carry_edge_t carry_plan [$];
  longint      carry_load_start = 0;
  longint      carry_load_count = 0;
  real         carry_phase = 0.0;

  // Clock in which to place an edge whose tag carries a count
  function automatic longint carry_clock(longint count);
    return carry_load_start + (count - carry_load_count) - CARRY_LAG;
  endfunction

  // Rising edge at a count and its falling edge two clocks later
  function automatic void carry_pulse(int channel, longint count);
    carry_edge_t item;
    item.channel = channel;
    item.clock = carry_clock(count);
    carry_plan.push_back(item);
    item.clock = carry_clock(count + 2);
    carry_plan.push_back(item);
  endfunction

  // Drive the planned edges in clock order, each a few clocks ahead of the line
  task automatic carry_play(string phase_name);
    longint last_report;
    carry_plan.sort() with (item.clock);
    last_report = edge_now();
    foreach (carry_plan[index]) begin
      longint clock = carry_plan[index].clock;
      int     channel = carry_plan[index].channel;
      while (edge_now() < clock - 24) begin
        longint step = clock - 24 - edge_now();
        wait_clocks(step > 65536 ? 65536 : step);
        if (edge_now() - last_report >= 65536) begin
          $display("msr-carries: %s at edge %0d, next edge at %0d", phase_name, edge_now(), clock);
          last_report = edge_now();
        end
      end
      if (clock < edge_now() + 4) fail($sformatf("%s: edge of channel %0d planned at %0d, now %0d", phase_name,
                                                 channel, clock, edge_now()));
      u_line.add_edge(channel, u_line.edge_time(clock) + carry_phase, !u_line.current_level(channel));
    end
    carry_plan.delete();
  endtask

  // Load the coarse counter with every channel disabled and nothing held, then enable the roles' channels
  task automatic carry_load(longint count, logic [CHANNELS-1:0] enable);
    logic [63:0] value = 64'(count);
    analysis_channels('0, '0);
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    wait_clocks(64);
    write_register(`HL_REG_LOAD_LO, value[31:0]);
    write_register(`HL_REG_LOAD_HI, value[63:32]);
    write_register(`HL_REG_LOAD, 32'h1);
    expect_register(`HL_REG_ERROR, 32'h2, 32'h0, "ERROR.LOAD after a load with nothing held");
    carry_load_start = load_edge + 4;
    carry_load_count = count;
    analysis_channels(enable, 16'h0002);
    $display("msr-carries: counter loaded with 0x%0h at edge %0d", count, carry_load_start);
  endtask

  task automatic carry_start_all();
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h1);
  endtask

  task automatic carry_stop_read();
    wait_clocks(80);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
  endtask

  // Windows of 2^20 LSB and longer whose ends carry into bits 20, 22 and 39. The trigger (channel 1) and the
  // starts (channel 2) share one phase, offset and line, so a start lies a whole number of clocks after the
  // trigger and the windows of 2^20 - 1, 2^20 and 2^20 + 1 LSB end one LSB either side of a start.
  task automatic carry_windows();
    longint top = CARRY_WINDOWS;
    longint triggers [4] = '{top - 1152, top - 704, top - 128, top + 1000};
    $display("msr-carries: windows around the far threshold, ends carried into bits 20, 22 and 39");
    context_setup(0, 6, 2, 0, 1, 0, 0, FAR_WINDOW - 1, 0);
    context_setup(1, 6, 2, 0, 1, 0, 0, FAR_WINDOW, 0);
    context_setup(2, 6, 2, 0, 1, 0, 0, FAR_WINDOW + 1, 0);
    context_setup(3, 6, 2, 0, 1, 0, 0, 4096 * 252 + 1, 0);
    context_setup(4, 6, 2, 0, 1, 0, 0, 4 * FAR_WINDOW + 2 * FAR_WINDOW, 0);
    context_setup(5, 6, 2, 0, 2, 0, 0, FAR_WINDOW, 0);
    context_setup(6, 6, 3, 0, 1, 0, 0, FAR_WINDOW + 1, 0);
    context_setup(7, 6, 2, 0, 1, 0, 0, 7 * FAR_WINDOW - 1, RESULT_TOP);
    carry_load(top - 2600, 16'h00FE);
    carry_start_all();

    // Starts every four clocks on channels 2 and 3, triggers on the same grid
    for (longint count = top - 1160; count <= top + 1600; count += 4) begin
      carry_pulse(2, count);
      carry_pulse(3, count);
    end
    foreach (triggers[index]) carry_pulse(1, triggers[index]);
    carry_play("windows");
    carry_stop_read();
  endtask

  // Intervals, periods and frequencies whose stop and start straddle 2^20, 2^22 and 2^39 LSB, and
  // offsets that put the 8-clock interval at the top of the result range, one below it and one above it
  task automatic carry_differences(int offsets [CHANNELS]);
    longint top = CARRY_DIFFERENCES;
    longint first = top - 1792;
    longint second = top - 1024;
    longint reference = 4096 * 8 + longint'(offsets[5] - offsets[4]);
    longint starts [8] = '{first - 3, first + 4, first + 100, second - 2, second + 9, top - 5, top + 8, top + 40};
    longint stops [5] = '{first + 2, first + 104, second + 5, top + 3, top + 52};
    $display("msr-carries: differences across bits 20, 22 and 39 and the result bounds");
    context_setup(0, 0, 4, 5, 0, 0, 0, 0, 0);
    context_setup(1, 0, 4, 5, 0, 0, 0, 0, reference - RESULT_TOP);
    context_setup(2, 0, 4, 5, 0, 0, 0, 0, reference - RESULT_TOP + 1);
    context_setup(3, 0, 4, 5, 0, 0, 0, 0, reference - RESULT_TOP - 1);
    context_setup(4, 0, 4, 5, 0, 0, 0, 0, RESULT_BOTTOM);
    context_setup(5, 3, 4, 0, 0, 0, 0, 0, RESULT_TOP);
    context_setup(6, 4, 4, 0, 0, 0, 2, 0, 0);
    context_setup(7, 4, 4, 0, 0, 0, 3, 0, -123456789);
    carry_load(top - 2600, 16'h00FE);
    carry_start_all();
    foreach (starts[index]) carry_pulse(4, starts[index]);
    foreach (stops[index]) carry_pulse(5, stops[index]);
    carry_play("differences");
    carry_stop_read();
  endtask

  // Differences of about 1 ms from just below 2^39 LSB, and a short one across 2^30 LSB in between
  task automatic carry_long(int offsets [CHANNELS]);
    longint top = CARRY_LONG;
    longint late = top + LONG_CLOCKS;
    longint middle = top + (longint'(1) << 18);
    longint long_interval = 4096 * (LONG_CLOCKS + 303) + longint'(offsets[7] - offsets[6]);
    longint long_period = 4096 * (LONG_CLOCKS + 300);
    $display("msr-carries: differences of %0d clocks across bits 30 and 39", LONG_CLOCKS);
    context_setup(0, 0, 6, 7, 0, 0, 0, 0, 0);
    context_setup(1, 3, 6, 0, 0, 0, 0, 0, 0);
    context_setup(2, 4, 6, 0, 0, 0, 2, 0, 0);
    context_setup(3, 4, 6, 0, 0, 0, 0, 0, 0);
    context_setup(4, 0, 4, 5, 0, 0, 0, 0, RESULT_TOP);
    context_setup(5, 3, 4, 0, 0, 0, 0, 0, RESULT_BOTTOM);
    context_setup(6, 0, 6, 7, 0, 0, 0, 0, long_interval - RESULT_TOP);
    context_setup(7, 3, 6, 0, 0, 0, 0, 0, long_period - RESULT_TOP - 1);
    carry_load(top - 1500, 16'h00FE);
    carry_start_all();
    carry_pulse(6, top - 308);
    carry_pulse(7, top - 306);
    carry_pulse(6, top - 300);
    carry_pulse(4, middle - 4);
    carry_pulse(5, middle + 3);
    carry_pulse(4, middle + 7);
    carry_pulse(6, late);
    carry_pulse(7, late + 3);
    carry_pulse(6, late + 6);
    carry_pulse(6, late + 13);
    carry_play("long differences");
    carry_stop_read();
  endtask

  task automatic test_msr_carries();
    int     offsets [CHANNELS];
    longint first;
    foreach (offsets[channel]) offsets[channel] = 0;
    offsets[1] = 1000;
    offsets[2] = 1000;
    offsets[3] = 1001;
    offsets[4] = -2000;
    offsets[5] = -1223;
    offsets[6] = 30000;
    offsets[7] = -31000;
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);

    // Every channel on the lines of channel 0, and one phase clear of their taps
    u_line.mirror(1);
    carry_phase = 0.37 * PERIOD;
    while (!u_line.clear_of_taps(0, u_line.edge_time(edge_now() + 100) + carry_phase)) carry_phase += 3.1;
    $display("msr-carries: mirrored lines, edges at %.1f ps after the clock edge", carry_phase);
    first = edge_now();
    carry_windows();
    carry_differences(offsets);
    carry_long(offsets);
    analysis_channels('0, '0);
    drain();
    log_counters("msr-carries");
    segment("msr-carries", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_msr_carries_test(string name, output bit found);
    found = 1;
    case (name)
      "msr-carries": test_msr_carries();
      default: found = 0;
    endcase
  endtask
