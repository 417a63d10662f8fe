  // Storage tests: neighbouring and repeated bins, table loads under traffic

  // Histogram storage: bank b starts on the rising edges of channel 4b and stops on
  // both edges of channels 4b + 1 to 4b + 3, bins one period wide
  localparam int STORAGE_SHIFT = 12;
  localparam int STORAGE_LEAD = 8;
  localparam int STORAGE_GAP = 16;
  localparam int STORAGE_BINS_READ = 64;
  // A sixteenth of a period more bin offset in each bank, well inside the margins of the times below
  localparam int STORAGE_OFFSET_STEP = 256;
  // Starts sit 0.85 clocks before a clock edge, stops half way between two
  localparam real STORAGE_START_FRACTION = 0.15;
  localparam real STORAGE_STOP_FRACTION = 0.5;
  localparam real STORAGE_START_WIDTH = 1.25;

  // One phase: starts at the given clocks of every cycle, a stop in every clock of every bank
  task automatic storage_phase(string name, int cycle, real starts[$], int clocks_run);
    int     cycles = (clocks_run + cycle - 1) / cycle;
    int     slots = cycles * cycle;
    longint base = edge_now() + STORAGE_LEAD;
    real    origin = u_line.edge_time(base);
    string  list = "";
    foreach (starts[index]) list = {list, $sformatf(" %.2f", starts[index])};
    $display("hst-storage: phase %s at edge %0d, %0d cycles of %0d clocks, starts at%s, a stop every clock",
             name, base, cycles, cycle, list);
    note($sformatf("STORAGE_PHASE %s %0d %0d", name, base, base + slots));
    for (int slot = 0; slot < slots; slot++) begin
      real position = real'(slot % cycle);

      // Keep the edges a few clocks ahead of the line
      while (edge_now() + STORAGE_LEAD < base + slot) @(negedge clk);

      // Stops: the three stop channels of a bank take turns
      for (int bank = 0; bank < ANALYSIS_BANKS; bank++) begin
        int channel = 4 * bank + 1 + slot % 3;
        u_line.add_edge(channel, origin + PERIOD * (real'(slot) + STORAGE_STOP_FRACTION),
                        !u_line.current_level(channel));
      end

      // Starts: a rising edge and the falling edge that the edge select drops
      foreach (starts[index]) begin
        if ($floor(starts[index]) != position) continue;
        for (int bank = 0; bank < ANALYSIS_BANKS; bank++) begin
          real at = origin + PERIOD * (real'(slot) - position + starts[index]);
          u_line.add_edge(4 * bank, at, 1);
          u_line.add_edge(4 * bank, at + PERIOD * STORAGE_START_WIDTH, 0);
        end
      end
    end
    wait_clocks(STORAGE_LEAD + STORAGE_GAP);
  endtask

  // Neighbouring bins in consecutive clocks, then one bin hit every 2, 3, 4 and 5 clocks
  task automatic test_hst_storage();
    int     offsets [CHANNELS];
    longint first;
    int     clocks_run = 1200;
    real    starts[$];
    void'($value$plusargs("STORAGE_CLOCKS=%d", clocks_run));
    foreach (offsets[channel]) offsets[channel] = 0;
    u_line.set_scale(1.0);
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);

    // Start channels pass rising edges only, and channel 0 is streamed
    for (int channel = 0; channel < CHANNELS; channel++)
      write_register(channel_register(channel, `HL_CH_CTRL),
                     (channel % 4 != 0) ? 32'h0D : (channel == 0) ? 32'h07 : 32'h05);
    write_register(`HL_REG_APPLY, 32'h1);
    first = edge_now();

    // Open every bank
    bank_clear(4'hF);
    for (int bank = 0; bank < ANALYSIS_BANKS; bank++) begin
      $display("hst-storage: bank %0d start channel %0d, stop channels %0d to %0d, SHIFT %0d, OFFSET %0d", bank,
               4 * bank, 4 * bank + 1, 4 * bank + 3, STORAGE_SHIFT, STORAGE_OFFSET_STEP * bank);
      bank_open(bank, 4 * bank, 0, 16'hE << (4 * bank), 1, 1, STORAGE_SHIFT, 32'(STORAGE_OFFSET_STEP * bank));
    end
    wait_clocks(20);

    // A start every 12 clocks: the stops climb through bins 0 to 11 one clock apart
    starts = '{STORAGE_START_FRACTION};
    storage_phase("neighbours", 12, starts, clocks_run);

    // A start can come only every third sample, so the two-clock spacing alternates with four
    starts = '{0.85, 3.15};
    storage_phase("every2", 6, starts, clocks_run);
    for (int spacing = 3; spacing <= 5; spacing++) begin
      starts = '{STORAGE_START_FRACTION};
      storage_phase($sformatf("every%0d", spacing), spacing, starts, clocks_run);
    end
    note("STORAGE_END");

    // Let the lines settle, close the banks and read every bin that the runs can reach
    traffic_stop();
    wait_clocks(64);
    for (int bank = 0; bank < ANALYSIS_BANKS; bank++) bank_close(bank);
    for (int bank = 0; bank < ANALYSIS_BANKS; bank++) bank_wait_idle(bank);
    u_host.random_delays = 0;
    for (int bank = 0; bank < ANALYSIS_BANKS; bank++) begin
      $display("hst-storage: reading bins 0 to %0d of bank %0d", STORAGE_BINS_READ - 1, bank);
      bank_read(bank, 0, STORAGE_BINS_READ - 1);
    end
    u_host.random_delays = 1;
    drain();
    log_counters("hst-storage");
    segment("hst-storage", first, edge_now(), "exact", 0, 0);
  endtask

  // Narrow pulses whose two edges fall in one sample, on the channels of pulse_mask
  logic [CHANNELS-1:0] pulse_mask = '0;
  real                 pulse_period = 6.0;
  real                 next_pulse [CHANNELS];
  // Pulses start 0.8 clocks and end 0.4 clocks before a clock edge
  localparam real      PULSE_RISE = 0.2;
  localparam real      PULSE_WIDTH = 0.4;

  always @(negedge clk) begin
    if (u_line.origin_set && pulse_mask != 0) begin
      automatic real horizon = u_line.edge_time(edge_now() + 6);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (!pulse_mask[channel]) continue;
        if (next_pulse[channel] < u_line.edge_time(edge_now() + 2))
          next_pulse[channel] = u_line.edge_time(edge_now() + 3) + PERIOD * PULSE_RISE;
        while (next_pulse[channel] < horizon) begin
          u_line.add_edge(channel, next_pulse[channel], 1);
          u_line.add_edge(channel, next_pulse[channel] + PERIOD * PULSE_WIDTH, 0);
          edges_driven[channel] += 2;
          next_pulse[channel] += PERIOD * pulse_period;
        end
      end
    end
  end

  // Swap under traffic, then write the freed version at once: that write's response is held
  // until the freed version is out of use, so TABLE_STATUS must read clear after it
  task automatic storage_swap(logic [15:0] channels, int held_channel, bit version);
    logic [31:0] status;
    longint      written;
    longint      plain;
    longint      held;
    $display("table-load: swap of channels 0x%04h at edge %0d", channels, edge_now());
    note($sformatf("TABLE_LOAD_SWAP %04h", channels));
    u_host.random_delays = 0;
    write_register(`HL_REG_TABLE_SWAP, 32'(channels));
    written = clocks;
    write_register(`HL_REG_TABLE_SELECT, 32'(held_channel));
    plain = clocks - written;
    written = clocks;
    write_register(`HL_REG_TABLE_DATA, 32'(stretched_value(0, 1024, 0)));
    held = clocks - written;
    read_register(`HL_REG_TABLE_STATUS, status);
    u_host.random_delays = 1;
    $display("table-load: first table write to channel %0d after the swap took %0d clocks, TABLE_SELECT %0d",
             held_channel, held, plain);
    $display("table-load: TABLE_STATUS 0x%04h after it", status[15:0]);
    if (status[held_channel])
      fail($sformatf("TABLE_STATUS bit %0d set after the held table write to channel %0d was answered",
                     held_channel, held_channel));
    for (int channel = 0; channel < CHANNELS; channel++)
      if (channels[channel])
        expect_register(channel_register(channel, `HL_CH_STATUS), 32'h2, 32'(version) << 1,
                        $sformatf("CH_STATUS.VERSION of channel %0d after the swap", channel));
  endtask

  // Host table loads and swaps while every channel runs, the loaded ones at their highest rates
  task automatic test_table_load();
    int     offsets [CHANNELS];
    longint first;
    longint started;
    int     settle = 600;
    int     stretch [4];
    int     shift [4];
    int     window [4];
    int     guard [4];
    int     single = 5;
    int     pair [2] = '{2, 13};
    void'($value$plusargs("LOAD_SETTLE=%d", settle));
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    u_line.set_scale(1.0);
    bring_up(17, '1, offsets);
    first = edge_now();

    // Light traffic on every channel, one at the capture limit
    interval_min = 40.0;
    interval_max = 120.0;
    traffic_all(TRAFFIC_RANDOM);
    interval_period[single] = PERIOD * 1.52;
    next_edge[single] = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
    traffic[single] = TRAFFIC_PERIODIC;
    wait_clocks(200);

    // Load version 1, swap, load version 0 at once, swap back
    for (int round = 0; round < 2; round++) begin
      started = edge_now();
      note($sformatf("TABLE_LOAD_BEGIN %0d", single));
      write_random_table(single);
      $display("table-load: channel %0d table %0d written in %0d clocks at the capture limit", single, round,
               edge_now() - started);
      storage_swap(16'(1 << single), single, !round);
      wait_clocks(settle);
    end

    // Two channels on pulses with both edges in one sample, tables written line by line in turn
    traffic[single] = TRAFFIC_RANDOM;
    foreach (pair[index]) traffic[pair[index]] = TRAFFIC_OFF;
    wait_clocks(8);
    foreach (pair[index])
      if (u_line.current_level(pair[index])) u_line.add_edge(pair[index], u_line.edge_time(edge_now() + 2), 0);
    wait_clocks(8);
    foreach (pair[index]) begin
      next_pulse[pair[index]] = 0.0;
      pulse_mask[pair[index]] = 1;
    end
    wait_clocks(100);
    started = edge_now();
    foreach (pair[index]) note($sformatf("TABLE_LOAD_BEGIN %0d", pair[index]));
    u_host.random_delays = 0;
    for (int line = 0; line < 4; line++) begin
      foreach (pair[index]) begin
        int channel = pair[index];
        stretch[line] = 973 + $urandom % 103;
        shift[line] = $urandom % 41;
        window[line] = 150 + $urandom % 43;
        guard[line] = 4 + $urandom % 12;
        write_register(`HL_REG_TABLE_SELECT, 32'(channel) | (32'(line) << 4));
        for (int code = 0; code < 192; code++)
          write_register(`HL_REG_TABLE_DATA, 32'(stretched_value(code, stretch[line], shift[line])));
        write_register(`HL_REG_WINDOW_DATA, 32'(window[line]) | (32'(guard[line]) << 8));
      end
    end
    u_host.random_delays = 1;
    $display("table-load: channels %0d and %0d written in %0d clocks with a pulse every %.0f clocks", pair[0], pair[1],
             edge_now() - started, pulse_period);
    storage_swap(16'((1 << pair[0]) | (1 << pair[1])), pair[1], 1);
    wait_clocks(settle);
    note("TABLE_LOAD_END");

    pulse_mask = '0;
    traffic_stop();
    drain();
    log_counters("table-load");
    segment("table-load", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_storage_test(string name, output bit found);
    found = 1;
    case (name)
      "hst-storage": test_hst_storage();
      "table-load": test_table_load();
      default: found = 0;
    endcase
  endtask
