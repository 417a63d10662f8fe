// Histogram unit cases

  localparam longint GAP_CHANNEL = 8192;
  localparam longint GAP_STOP = 4096;

  bit channel_level [CHANNELS];

  task automatic reset_unit(int clocks = 6);
    @(negedge clk);
    rst_n = 0;
    wait_clocks(clocks);
    rst_n = 1;
    $fdisplay(log_file, "RESET %0d", bus_clock);
  endtask

  // One channel's edges, alternating in polarity, from first to last
  function automatic void plan_channel(int channel, longint first, longint last, longint gap_min, longint gap_max);
    longint offset = first;
    while (offset < last) begin
      plan_event(channel, channel_level[channel], offset);
      channel_level[channel] = !channel_level[channel];
      offset += gap_min + longint'($urandom % (gap_max - gap_min + 1));
    end
  endfunction

  // One timeline of edges shared out over several channels in turn
  function automatic void plan_rotation(int channels [$], longint first, longint last, longint gap_min,
                                        longint gap_max);
    longint offset = first;
    int     turn = 0;
    while (offset < last) begin
      int channel = channels[turn % channels.size()];
      plan_event(channel, channel_level[channel], offset);
      channel_level[channel] = !channel_level[channel];
      turn++;
      offset += gap_min + longint'($urandom % (gap_max - gap_min + 1));
    end
  endfunction

  // Open a bank at a known clock and return the horizon offset of its OPEN
  task automatic open_bank(int bank, logic [31:0] control, logic [31:0] stop_mask, logic [31:0] offset);
    if (bank >= HST_BANKS) return;
    write_register(bank_register(bank, HB_STOP_MASK), stop_mask);
    write_register(bank_register(bank, HB_OFFSET), offset);
    write_register(bank_register(bank, HB_CTRL), control | 32'h1);
  endtask

  task automatic close_bank(int bank);
    logic [31:0] control;
    if (bank >= HST_BANKS) return;
    read_register(bank_register(bank, HB_CTRL), control);
    write_register(bank_register(bank, HB_CTRL), control & ~32'h1);
  endtask

  task automatic open_counters(logic [31:0] masks [16], logic [15:0] window);
    write_register(CO_WINDOW, 32'(window));
    for (int counter = 0; counter < 16; counter++) write_register(CO_MASK + 20'(4 * counter), masks[counter]);
    write_register(CO_CTRL, 32'h1);
  endtask

  // Register map, reset values and read-back
  task automatic case_registers();
    logic [31:0] data;
    note("case registers");
    for (int bank = 0; bank < HST_BANKS; bank++) begin
      read_register(bank_register(bank, HB_CTRL), data);
      read_register(bank_register(bank, HB_STOP_MASK), data);
      read_register(bank_register(bank, HB_OFFSET), data);
      read_register(bank_register(bank, HB_STATUS), data);
    end
    for (int bank = 0; bank < HST_BANKS; bank++) wait_bank_idle(bank);
    for (int bank = 0; bank < HST_BANKS; bank++) read_bank(bank, 0);
    read_counters();

    // Read-back of every field, then back to 0
    for (int bank = 0; bank < HST_BANKS; bank++) begin
      write_register(bank_register(bank, HB_CTRL), 32'hFFFF_FFFE);
      read_register(bank_register(bank, HB_CTRL), data);
      write_register(bank_register(bank, HB_STOP_MASK), 32'hFFFF_FFFF);
      read_register(bank_register(bank, HB_STOP_MASK), data);
      write_register(bank_register(bank, HB_OFFSET), 32'hA5A5_5A5A);
      read_register(bank_register(bank, HB_OFFSET), data);
      write_register(bank_register(bank, HB_STATUS), 32'hFFFF_FFFF);
      read_register(bank_register(bank, HB_STATUS), data);
      write_register(bank_register(bank, HB_HITS), 32'hFFFF_FFFF);
      read_wide(bank_register(bank, HB_HITS));
      write_register(bank_register(bank, HB_CTRL), 32'h0);
      write_register(bank_register(bank, HB_STOP_MASK), 32'h0);
      write_register(bank_register(bank, HB_OFFSET), 32'h0);
    end
    write_register(CO_WINDOW, 32'hFFFF_FFFF);
    read_register(CO_WINDOW, data);
    for (int counter = 0; counter < 16; counter++) begin
      write_register(CO_MASK + 20'(4 * counter), 32'hFFFF_FFFF);
      read_register(CO_MASK + 20'(4 * counter), data);
      write_register(CO_MASK + 20'(4 * counter), 32'h0);
    end
    write_register(CO_STATUS, 32'hFFFF_FFFF);
    read_register(CO_STATUS, data);
    write_register(CO_CTRL, 32'hFFFF_FFFE);
    read_register(CO_CTRL, data);

    // Unmapped offsets, absent banks, bins out of range and bin writes
    read_register(bank_register(0, 8'h14), data, 1);
    read_register(bank_register(0, 8'h58), data, 1);
    read_register(bank_register(0, 8'hFC), data, 1);
    write_register(bank_register(0, 8'h58), 32'h1, 1);
    read_register(bank_register(HST_BANKS, HB_CTRL), data, 1);
    write_register(bank_register(HST_BANKS, HB_CTRL), 32'h1, 1);
    read_register(BANK_BASE + 20'h700, data, 1);
    read_register(20'h02824 + 20'h4, data, 1);
    read_register(20'h02840, data, 1);
    read_register(20'h02980, data, 1);
    read_register(20'h02FFC, data, 1);
    write_register(bin_address(0, 0), 32'h1234, 1);
    read_register(bin_address(0, 0), data);
    if (BINS < 16384) read_register(bin_address(0, BINS), data, 1);
    if (HST_BANKS < 4) read_register(bin_address(HST_BANKS, 0), data, 1);
    read_register(bin_address(HST_BANKS - 1, BINS - 1), data);
  endtask

  // The bank clears its bins after rst_n, and a run request meanwhile is ignored
  task automatic case_reset_clear();
    logic [31:0] data;
    note("case reset clear");
    read_register(bank_register(0, HB_STATUS), data);
    write_register(bank_register(0, HB_CTRL), 32'h0000_0011);
    read_register(bank_register(0, HB_CTRL), data);
    read_register(bank_register(0, HB_STATUS), data);
    wait_bank_idle(0);
    for (int bank = 1; bank < HST_BANKS; bank++) wait_bank_idle(bank);
    write_register(bank_register(0, HB_CTRL), 32'h0);
  endtask

  // Each _LO read loads the snapshot, whatever wide register was read before it. Run
  // before the horizon wraps, so that time high words differ from count high words.
  task automatic case_snapshot();
    localparam int BANK = HST_BANKS - 1;
    longint      first;
    logic [31:0] masks [16];
    note("case snapshot");

    // Open the counters and one bank on a few fixed edges of channels 0 and 1
    foreach (masks[counter]) masks[counter] = 32'h0;
    masks[0] = 32'h0003_0003;
    masks[1] = 32'h0001_0001;
    open_counters(masks, 16'd200);
    open_bank(BANK, bank_control(0, 0, 1, 1, 0, 6), 32'h0000_0002, 32'd0);
    first = plan_start();
    for (int step = 0; step < 8; step++) begin
      plan_event(0, channel_level[0], first + step * 4 * BUS_PERIOD);
      plan_event(1, channel_level[1], first + step * 4 * BUS_PERIOD + 100);
      channel_level[0] = !channel_level[0];
      channel_level[1] = !channel_level[1];
    end
    plan_sort();
    wait_plan();
    write_register(CO_CTRL, 32'h0);
    close_bank(BANK);
    wait_counters_idle();
    wait_bank_idle(BANK);

    // Alternate small counts with times near the wrap
    read_wide(CO_COUNT);
    read_wide(CO_CLOSE);
    read_wide(CO_LOST);
    read_wide(CO_OPEN);
    read_wide(CO_COUNT + 20'h8);
    read_wide(CO_CLOSE);
    read_wide(CO_OPEN);
    read_wide(bank_register(BANK, HB_HITS));
    read_wide(bank_register(BANK, HB_CLOSE));
    read_wide(bank_register(BANK, HB_NO_START));
    read_wide(bank_register(BANK, HB_OPEN));
    read_wide(bank_register(BANK, HB_HITS));

    // Leave the counters and the bank empty for the cases that follow
    write_register(CO_COMMAND, 32'h1);
    wait_counters_idle();
    clear_bank(BANK);
  endtask

  // Start and stop on two channels with random traffic and random lags
  task automatic case_basic();
    longint first;
    note("case basic");
    set_lags(3);
    open_bank(0, bank_control(0, 0, 1, 1, 0, 6), 32'h0000_0002, 32'd0);
    first = plan_start();
    plan_channel(0, first, first + 4096 * 400, 8192, 40000);
    plan_channel(1, first + 100, first + 4096 * 400, 8192, 30000);
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);
  endtask

  // Four banks at one stop per clock each, and the coincidence counters on the same traffic
  task automatic case_four_banks(int rounds);
    longint      first;
    longint      last;
    int          stops [$];
    logic [31:0] masks [16];
    note($sformatf("case four banks, %0d rounds", rounds));
    for (int round = 0; round < rounds; round++) begin
      set_lags(round == 0 ? 2 : 3);
      // Bank 0: every hit in bin 0; bank 1: two neighbouring bins in turn
      open_bank(0, bank_control(0, 0, 1, 1, 0, 20), 32'h0000_000E, 32'd0);
      open_bank(1, bank_control(0, 1, 1, 1, 4, 12), 32'h0000_00E0, 32'd0);
      open_bank(2, bank_control(0, 0, 1, 1, 8, 6), 32'h0000_0E00, 32'd2000 + $urandom % 3000);
      open_bank(3, bank_control(0, 1, 1, 1, 12, $urandom % 4), 32'h0000_E000, $urandom % 9000);
      foreach (masks[counter]) masks[counter] = 32'h0003_0000 | ($urandom & 32'hFFFF);
      masks[0] = 32'h0001_0003;
      masks[1] = 32'h0003_0070;
      masks[2] = 32'h0003_FFFF;
      masks[3] = 32'h0002_0100;
      masks[4] = 32'h0003_0000;
      masks[5] = 32'h0003_1111;
      open_counters(masks, 16'(4096 + $urandom % 30000));
      first = plan_start();
      last = first + 4096 * (600 + $urandom % 400);
      for (int bank = 0; bank < 4; bank++) begin
        plan_channel(4 * bank, first + $urandom % 4096, last, GAP_CHANNEL, 2 * GAP_CHANNEL);
        stops = {4 * bank + 1, 4 * bank + 2, 4 * bank + 3};
        plan_rotation(stops, first + $urandom % 4096, last, GAP_STOP, GAP_STOP + $urandom % 64);
      end
      plan_sort();
      wait_plan();
      for (int bank = 0; bank < 4 && bank < HST_BANKS; bank++) close_bank(bank);
      write_register(CO_CTRL, 32'h0);
      for (int bank = 0; bank < 4 && bank < HST_BANKS; bank++) begin
        wait_bank_idle(bank);
        read_bank(bank);
      end
      wait_counters_idle();
      read_counters();
    end
  endtask

  // Stops that arrive before their start by the most the bus allows
  task automatic case_reorder();
    longint first;
    note("case reorder");
    for (int channel = 0; channel < CHANNELS; channel++) lane_lag[channel] = 0;
    lane_lag[0] = BUS_SETTLE;
    open_bank(0, bank_control(0, 0, 1, 1, 0, 6), 32'h0000_0006, 32'd0);
    first = plan_start();
    first = first - first % BUS_PERIOD + 4 * BUS_PERIOD;
    for (int step = 0; step < 60; step++) begin
      longint at = first + step * 12 * BUS_PERIOD;
      // Start at a horizon value, stop just before the horizon four clocks on
      plan_event(0, 0, at);
      plan_event(1, step % 2, at + BUS_SETTLE * BUS_PERIOD - 1);
      // Start late in its block and the stop at the end of the same block
      plan_event(0, 0, at + 6 * BUS_PERIOD + 4000);
      plan_event(2, step % 2, at + 6 * BUS_PERIOD + 4095);
    end
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);
    set_lags(0);
  endtask

  // Equal times, an edge that is both start and stop, and intervals longer than 2^24 LSB
  task automatic case_equal_and_long();
    longint first;
    note("case equal times and long intervals");
    set_lags(3);
    open_bank(0, bank_control(0, 0, 1, 1, 0, 4), 32'h0000_0007, 32'd0);
    open_bank(1, bank_control(0, 0, 1, 0, 5, 4), 32'h0000_0040, 32'd5000 * 4096);
    first = plan_start();
    for (int step = 0; step < 40; step++) begin
      longint at = first + step * 5 * BUS_PERIOD + $urandom % 4096;
      plan_event(0, step % 2, at);
      plan_event(1, 0, at);
      plan_event(2, 1, at + (step % 3));
    end
    plan_event(5, 0, first);
    plan_event(6, 0, first + 5000 * 4096 + 77);
    plan_event(6, 0, first + 5000 * 4096 + 3 * 4096 + 1000);
    plan_event(6, 0, first + 5100 * 4096 + 7);
    plan_sort();
    wait_plan();
    close_bank(0);
    close_bank(1);
    wait_bank_idle(0);
    wait_bank_idle(1);
    read_bank(0);
    read_bank(1);
  endtask

  // Starts 2^22 to 2^25 LSB before their stops, beyond any short time compare
  task automatic case_long_intervals();
    longint first;
    note("case long intervals");
    set_lags(3);
    for (int power = 22; power <= 25; power++) begin
      longint span = longint'(1) << power;
      open_bank(2, bank_control(0, 0, 1, 1, 9, 12), 32'h0000_0400, 32'(span - 3 * 4096));
      first = plan_start();
      plan_event(9, 0, first);
      for (int step = 0; step < 12; step++) plan_event(10, step % 2, first + span - 5 * 4096 + step * 4096 + 100 * step);
      plan_sort();
      wait_plan();
      close_bank(2);
      wait_bank_idle(2);
      read_bank(2);
    end
  endtask

  // Five stops of one bank in one clock, within the loss-free rate, then bursts beyond it
  task automatic case_many_stops();
    longint first;
    note("case several stops in one clock");
    for (int channel = 0; channel < CHANNELS; channel++) lane_lag[channel] = 0;
    for (int index = 0; index < 5; index++) lane_lag[1 + index] = BUS_SETTLE - index;
    open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_003E, 32'd0);
    first = plan_start();
    first = first - first % BUS_PERIOD + 8 * BUS_PERIOD;
    for (int step = 0; step < 50; step++) begin
      longint at = first + step * 8 * BUS_PERIOD;
      plan_event(0, 0, at - 3 * BUS_PERIOD);
      for (int index = 0; index < 5; index++) plan_event(1 + index, step % 2, at + index * BUS_PERIOD + 17);
    end
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);

    // Every channel at once, beyond the loss-free rate: the counters must still add up
    note("case bursts beyond the loss-free rate");
    set_lags(3);
    $fdisplay(log_file, "RELAXED %0d 1", bus_clock);
    open_bank(1, bank_control(0, 0, 1, 1, 0, 9), 32'h0000_FFFF, 32'd0);
    first = plan_start();
    for (int step = 0; step < 30; step++) begin
      longint at = first + step * 20 * BUS_PERIOD;
      for (int channel = 0; channel < CHANNELS; channel++)
        for (int repeat_index = 0; repeat_index < 3; repeat_index++)
          plan_event(channel, repeat_index % 2, at + repeat_index * BUS_PERIOD + channel * 37);
    end
    plan_sort();
    wait_plan();
    close_bank(1);
    wait_bank_idle(1);
    read_bank(1);
    clear_bank(1);
    read_bank(1);
  endtask

  // Sixteen channels at one instant and coincidence windows of 0 and the largest value
  task automatic case_coincidence();
    longint      first;
    logic [31:0] masks [16];
    note("case coincidence");
    write_register(CO_COMMAND, 32'h1);
    read_counters();
    for (int round = 0; round < 3; round++) begin
      set_lags(3);
      foreach (masks[counter]) masks[counter] = {14'h0, 2'($urandom % 3 + 1), 16'($urandom)};
      masks[0] = 32'h0003_FFFF;
      masks[1] = 32'h0001_FFFF;
      masks[2] = 32'h0002_00FF;
      masks[3] = 32'h0003_8001;
      open_counters(masks, (round == 0) ? 16'h0 : (round == 1) ? 16'hFFFF : 16'(100 + $urandom % 2000));
      first = plan_start();
      for (int step = 0; step < 40; step++) begin
        longint at = first + step * 6 * BUS_PERIOD + $urandom % 4096;
        for (int channel = 0; channel < CHANNELS; channel++)
          plan_event(channel, channel_level[channel], at + ((step % 3 == 0) ? 0 : $urandom % 3000));
        for (int channel = 0; channel < CHANNELS; channel++) channel_level[channel] = !channel_level[channel];
      end
      plan_sort();
      wait_plan();
      write_register(CO_CTRL, 32'h0);
      wait_counters_idle();
      read_counters();
    end
  endtask

  // Events just inside and outside OPEN and CLOSE
  task automatic case_boundaries();
    longint first;
    longint open_clock;
    longint close_clock;
    longint opened;
    longint closed;
    logic [31:0] masks [16];
    note("case interval boundaries");
    set_lags(3);
    write_register(bank_register(2, HB_STOP_MASK), 32'h0000_0300);
    write_register(bank_register(2, HB_OFFSET), 32'h0);
    foreach (masks[counter]) masks[counter] = 32'h0;
    masks[7] = 32'h0003_0200;
    write_register(CO_WINDOW, 32'd100);
    for (int counter = 0; counter < 16; counter++) write_register(CO_MASK + 20'(4 * counter), masks[counter]);
    open_clock = bus_clock + 40;
    close_clock = open_clock + 200;
    opened = horizon_offset(open_clock) + 32768;
    closed = horizon_offset(close_clock) + 32768;
    foreach (channel_level[channel]) channel_level[channel] = 0;
    plan_event(8, 0, opened - 5000);
    plan_event(9, 0, opened - 1);
    plan_event(8, 0, opened);
    plan_event(9, 0, opened);
    plan_event(9, 0, opened + 20000);
    plan_event(8, 0, closed - 20000);
    plan_event(9, 0, closed - 1);
    plan_event(8, 0, closed);
    plan_event(9, 0, closed + 1);
    plan_event(9, 0, closed + 12000);
    plan_sort();
    while (bus_clock < open_clock) @(negedge clk);
    write_register(bank_register(2, HB_CTRL), bank_control(1, 0, 1, 1, 8, 0));
    while (bus_clock < open_clock + 4) @(negedge clk);
    write_register(CO_CTRL, 32'h1);
    while (bus_clock < close_clock) @(negedge clk);
    write_register(bank_register(2, HB_CTRL), bank_control(0, 0, 1, 1, 8, 0));
    while (bus_clock < close_clock + 4) @(negedge clk);
    write_register(CO_CTRL, 32'h0);
    wait_plan();
    wait_bank_idle(2);
    wait_counters_idle();
    read_bank(2);
    read_counters();
  endtask

  // Out-of-range stops on a bank of few bins
  task automatic case_out_of_range();
    longint first;
    note("case out of range");
    set_lags(3);
    open_bank(3, bank_control(0, 0, 1, 1, 10, 2), 32'h0000_0800, 32'd1000);
    first = plan_start();
    plan_channel(10, first, first + 4096 * 500, 8192, 16384);
    plan_channel(11, first + 2000, first + 4096 * 500, 8192, 12000);
    plan_sort();
    wait_plan();
    close_bank(3);
    wait_bank_idle(3);
    read_bank(3);
  endtask

  // Bins read while running, writes that must be ignored, and the clear
  task automatic case_clear();
    logic [31:0] data;
    longint      first;
    note("case readout and clear");
    set_lags(3);
    open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_0002, 32'd0);
    read_register(bin_address(0, 1), data, 1);
    write_register(bank_register(0, HB_CTRL), bank_control(1, 1, 0, 0, 3, 2));
    write_register(bank_register(0, HB_STOP_MASK), 32'h0000_FFFF);
    write_register(bank_register(0, HB_OFFSET), 32'h0000_1234);
    write_register(bank_register(0, HB_COMMAND), 32'h1);
    read_register(bank_register(0, HB_CTRL), data);
    read_register(bank_register(0, HB_STOP_MASK), data);
    read_register(bank_register(0, HB_OFFSET), data);
    first = plan_start();
    plan_channel(0, first, first + 4096 * 200, 8192, 20000);
    plan_channel(1, first + 1000, first + 4096 * 200, 8192, 20000);
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);

    // Clear, with a run request and a bin read while it runs
    write_register(bank_register(0, HB_COMMAND), 32'h1);
    read_register(bank_register(0, HB_STATUS), data);
    write_register(bank_register(0, HB_CTRL), bank_control(1, 0, 1, 1, 0, 8));
    read_register(bin_address(0, 0), data, 1);
    read_register(bank_register(0, HB_STATUS), data);
    wait_bank_idle(0);
    read_bank(0);

    // A clear of a running bank is ignored
    open_bank(1, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_0002, 32'd0);
    first = plan_start();
    plan_channel(0, first, first + 4096 * 100, 8192, 20000);
    plan_channel(1, first + 1000, first + 4096 * 100, 8192, 20000);
    plan_sort();
    wait_plan();
    write_register(bank_register(1, HB_COMMAND), 32'h1);
    close_bank(1);
    wait_bank_idle(1);
    read_bank(1);

    // Coincidence settings and clear are held while running
    write_register(CO_CTRL, 32'h1);
    write_register(CO_WINDOW, 32'h0000_0777);
    write_register(CO_MASK, 32'h0003_0001);
    write_register(CO_COMMAND, 32'h1);
    read_register(CO_WINDOW, data);
    read_register(CO_MASK, data);
    write_register(CO_CTRL, 32'h0);
    wait_counters_idle();
    read_counters();
  endtask

  // Analysis soft reset in mid-traffic, then an access in the first clock after it
  task automatic case_soft_reset();
    longint      first;
    longint      start;
    longint      finish;
    logic [31:0] data;
    logic [31:0] masks [16];
    note("case soft reset");
    set_lags(3);
    foreach (masks[counter]) masks[counter] = 32'h0003_0003;
    open_counters(masks, 16'd3000);
    open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_0006, 32'd0);
    open_bank(1, bank_control(0, 0, 1, 1, 0, 12), 32'h0000_0006, 32'd0);
    first = plan_start();
    plan_channel(0, first, first + 4096 * 800, 8192, 16384);
    plan_rotation('{1, 2}, first + 2000, first + 4096 * 800, 4096, 5000);
    plan_sort();
    wait_clocks(300);
    soft_reset_pulse(start, finish);
    read_register(bank_register(0, HB_HITS), data);
    note($sformatf("soft reset from clock %0d to %0d, first access after it answered in %0d clocks", start, finish,
                   unit_last_clocks));
    read_register(bank_register(0, HB_CTRL), data);
    read_register(CO_CTRL, data);
    read_register(bank_register(1, HB_STATUS), data);
    read_bank(0);
    read_bank(1);
    read_counters();

    // An access during the reset is answered after it
    wait_plan();
    fork
      soft_reset_pulse(start, finish);
      begin
        wait_clocks(3);
        read_register(bank_register(0, HB_OFFSET), data);
      end
    join

    // Traffic after the reset
    open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_0006, 32'd0);
    first = plan_start();
    plan_channel(0, first, first + 4096 * 300, 8192, 16384);
    plan_rotation('{1, 2}, first + 2000, first + 4096 * 300, 4096, 5000);
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);
  endtask

  // A setting and a bin a few clocks either side of the soft reset, and as it ends. The first reset zeroes
  // the bins and the offset is kept, so every read has one right answer.
  task automatic case_access_near_reset();
    logic [19:0] address = bank_register(0, HB_OFFSET);
    logic [31:0] value = 32'h0000_1234;
    logic [31:0] data;
    bit          error;
    longint      start;
    longint      finish;
    int          leads [$];
    note("case accesses next to the soft reset");
    wait_plan();
    write_register(address, value);
    soft_reset_pulse(start, finish);
    reset_leads(finish - start, leads);
    foreach (leads[index]) begin
      unit_access_near_reset(0, address, '0, leads[index], data, error);
      if (error || data !== value)
        fail($sformatf("offset read %0d clocks ahead of the soft reset: 0x%08h, error %0d, expected 0x%08h",
                       leads[index], data, error, value));
      unit_access_near_reset(0, bin_address(0, 5), '0, leads[index], data, error);
      if (error || data !== 32'h0)
        fail($sformatf("bin read %0d clocks ahead of the soft reset: 0x%08h, error %0d", leads[index], data, error));
      value = value + 32'h1_0001;
      unit_access_near_reset(1, address, value, leads[index], data, error);
      read_register(address, data);
      if (data !== value)
        fail($sformatf("offset write %0d clocks ahead of the soft reset: read back 0x%08h, expected 0x%08h",
                       leads[index], data, value));
    end
    note($sformatf("%0d request clocks next to a soft reset of %0d clocks", leads.size(), finish - start));
  endtask

  // Bins of one RAM word in consecutive clocks: rising runs of bins, and
  // bursts of stops a few LSB apart that the bank bins one clock after another
  task automatic case_neighbour_bins();
    longint first;
    longint at;
    note("case neighbouring bins in consecutive clocks");
    set_lags(0);
    open_bank(0, bank_control(0, 0, 1, 1, 0, 12), 32'h0000_000E, 32'd0);
    first = plan_start();
    for (int round = 0; round < 30; round++) begin
      at = first + round * 16 * BUS_PERIOD;
      plan_event(0, 0, at);
      for (int bin = 6; bin < 14; bin++) plan_event(1 + bin % 3, bin % 2, at + bin * BUS_PERIOD + 100);
    end
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);

    open_bank(0, bank_control(0, 0, 1, 1, 0, 0), 32'h0000_000E, 32'd0);
    first = plan_start();
    for (int round = 0; round < 40; round++) begin
      at = first + round * 6 * BUS_PERIOD;
      plan_event(0, 0, at);
      plan_event(1, 0, at + 6);
      plan_event(2, 1, at + 7);
      plan_event(3, round % 2, at + 6 + round % 2);
    end
    plan_sort();
    wait_plan();
    close_bank(0);
    wait_bank_idle(0);
    read_bank(0);
    set_lags(3);
  endtask

  // One bin hit every period clocks, with random other bins in between. One
  // start leads each group of stops by less than a clock. At a bin width of
  // 256 LSB the first stop of every group falls into the same bin, and the
  // others, one per clock, into random bins further on.
  task automatic case_bin_periods();
    longint first;
    longint lead;
    longint at;
    for (int period = 2; period <= 5; period++) begin
      note($sformatf("case one bin every %0d clocks", period));
      set_lags(0);
      clear_bank(0);
      open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_000E, 32'd0);
      first = plan_start() + BUS_PERIOD;
      lead = 1 + $urandom % (BUS_PERIOD - 2);
      for (int group = 0; group < 80; group++) begin
        at = first + group * period * BUS_PERIOD;
        plan_event(0, 0, at - lead);
        plan_event(1 + (group * period) % 3, 0, at);
        for (int step = 1; step < period; step++)
          plan_event(1 + (group * period + step) % 3, step % 2, at + step * BUS_PERIOD + $urandom % BUS_PERIOD);
      end
      plan_sort();
      wait_plan();
      close_bank(0);
      wait_bank_idle(0);
      read_bank(0);
    end
    set_lags(3);
  endtask

  // rst_n of two and three clocks while a bank and the coincidence counters
  // count. Every count, interval edge and the high-word snapshot reads 0 in
  // the first accesses after it, and counting then starts again from 0.
  task automatic case_reset_in_traffic();
    longint      first;
    logic [31:0] data;
    logic [31:0] masks [16];
    note("case rst_n in mid-traffic");
    set_lags(3);
    foreach (masks[counter]) masks[counter] = 32'h0003_0003;
    for (int clocks = 2; clocks <= 3; clocks++) begin
      wait_plan();
      for (int bank = 0; bank < HST_BANKS; bank++) wait_bank_idle(bank);
      open_counters(masks, 16'd3000);
      open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_0006, 32'd0);
      open_bank(1, bank_control(0, 0, 1, 1, 0, 12), 32'h0000_0006, 32'd0);
      first = plan_start();
      plan_channel(0, first, first + 4096 * 800, 8192, 16384);
      plan_rotation('{1, 2}, first + 2000, first + 4096 * 800, 4096, 5000);
      plan_sort();
      wait_clocks(200);

      // Leave a closed interval and a loaded snapshot behind
      close_bank(1);
      wait_bank_idle(1);
      read_register(bank_register(1, HB_CLOSE), data);
      wait_clocks(50);
      reset_unit(clocks);
      note($sformatf("rst_n for %0d clocks with bank 0 and the counters running", clocks));
      read_register(bank_register(1, HB_CLOSE) + 20'h4, data);
      read_register(CO_COUNT + 20'h4, data);
      for (int bank = 0; bank < HST_BANKS; bank++) read_bank(bank, 0);
      read_counters();
    end

    // Counting after the reset
    wait_plan();
    for (int bank = 0; bank < HST_BANKS; bank++) wait_bank_idle(bank);
    open_counters(masks, 16'd3000);
    open_bank(0, bank_control(0, 0, 1, 1, 0, 8), 32'h0000_0006, 32'd0);
    first = plan_start();
    plan_channel(0, first, first + 4096 * 300, 8192, 16384);
    plan_rotation('{1, 2}, first + 2000, first + 4096 * 300, 4096, 5000);
    plan_sort();
    wait_plan();
    close_bank(0);
    write_register(CO_CTRL, 32'h0);
    wait_bank_idle(0);
    wait_counters_idle();
    read_bank(0);
    read_counters();
  endtask

  task automatic run_cases();
    int rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    foreach (channel_level[channel]) channel_level[channel] = 0;
    reset_unit();
    case_reset_clear();
    case_registers();
    case_snapshot();
    case_basic();
    case_reorder();
    case_equal_and_long();
    case_boundaries();
    case_out_of_range();
    case_long_intervals();
    case_four_banks(rounds);
    case_many_stops();
    case_coincidence();
    case_clear();
    case_soft_reset();
    case_access_near_reset();
    case_neighbour_bins();
    case_bin_periods();
    case_reset_in_traffic();
  endtask
