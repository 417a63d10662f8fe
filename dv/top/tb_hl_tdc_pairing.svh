  // Histogram pairing tests

  // An edge of one polarity at a time, turning the channel 1.5 clocks ahead when it is at that level already
  function automatic void pairing_edge(int channel, bit level, real at);
    if (u_line.current_level(channel) == level) u_line.add_edge(channel, at - 1.5 * PERIOD, !level);
    u_line.add_edge(channel, at, level);
  endfunction

  function automatic void pairing_toggle(int channel, real at);
    u_line.add_edge(channel, at, !u_line.current_level(channel));
  endfunction

  // An instant clear of every tap of the mirrored lines, some clocks ahead and clear of the last edges
  function automatic real pairing_instant(int lead);
    real when = u_line.edge_time(edge_now() + lead) + random_real(0.0, PERIOD);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (last_edge_ps(channel) + 4.5 * PERIOD > when) when = last_edge_ps(channel) + 4.5 * PERIOD;
    while (!u_line.clear_of_taps(0, when)) when += 3.1;
    return when;
  endfunction

  // Wait until an instant is a few clocks ahead of the line
  task automatic pairing_follow(real at);
    while (u_line.edge_time(edge_now() + 12) < at) @(negedge clk);
  endtask

  task automatic pairing_close_read(logic [3:0] banks, int first_bin [4], int last_bin [4]);
    for (int bank = 0; bank < 4; bank++) if (banks[bank]) bank_close(bank);
    for (int bank = 0; bank < 4; bank++) if (banks[bank]) bank_wait_idle(bank);
    u_host.random_delays = 0;
    for (int bank = 0; bank < 4; bank++) if (banks[bank]) bank_read(bank, first_bin[bank], last_bin[bank]);
    u_host.random_delays = 1;
  endtask

  // Starts and stops at one instant, just before and after each other, with repeated and missing starts
  task automatic pairing_instants(int steps);
    logic [31:0] masks [16];
    int          first_bin [4] = '{0, 0, 0, 0};
    int          last_bin [4] = '{FULL_BINS - 1, 1023, 1023, 1023};
    real         deltas [7] = '{-2.0, -1.0, -0.5, 0.0, 0.5, 1.0, 2.0};
    real         when;
    $display("hst-pairing: %0d steps of starts and stops at one instant, every bank", steps);
    bank_clear(4'hF);
    bank_open(0, 0, 0, 16'hFFFF, 1, 1, 0, 0);
    bank_open(1, 4, 1, 16'h01F0, 1, 0, 8, 0);
    bank_open(2, 8, 0, 16'h1F00, 0, 1, 8, 0);
    bank_open(3, 12, 0, 16'hF001, 1, 1, 8, 256);
    foreach (masks[counter]) masks[counter] = {14'h0, 2'(1 + $urandom % 3), 16'($urandom)};
    masks[0] = 32'h0003_FFFF;
    masks[1] = 32'h0001_000F;
    masks[2] = 32'h0002_00F0;
    masks[3] = 32'h0003_0001;
    masks[4] = 32'h0003_0000;
    masks[5] = 32'h0003_8421;
    masks[6] = 32'h0001_F000;
    masks[7] = 32'h0002_0003;
    coincidence_open(masks, 16'd0);
    wait_clocks(20);

    // Stops with no start in the interval yet
    when = pairing_instant(16);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (channel % 4 != 0) pairing_toggle(channel, when);

    for (int step = 0; step < steps; step++) begin
      // Steps far enough apart for the bank of every channel to bin them at one stop a clock
      when = pairing_instant(40);
      pairing_follow(when);
      case (step % 6)
        // Every channel at one instant, rising and then falling
        0, 1: for (int channel = 0; channel < CHANNELS; channel++) pairing_edge(channel, step % 6 == 0, when);
        // Stops a few tap delays either side of the starts
        2: for (int channel = 0; channel < CHANNELS; channel++)
             pairing_toggle(channel, when + ((channel % 4 == 0) ? 0.0 : deltas[$urandom % 7]));
        // Every channel in two consecutive clocks
        3: for (int channel = 0; channel < CHANNELS; channel++) begin
             pairing_edge(channel, 1, when);
             pairing_edge(channel, 0, when + PERIOD + 0.3);
           end
        // Three start edges before the stops
        4: begin
          for (int bank = 0; bank < 4; bank++) begin
            pairing_toggle(4 * bank, when);
            pairing_toggle(4 * bank, when + 1.5 * PERIOD);
            pairing_toggle(4 * bank, when + 3.0 * PERIOD);
          end
          for (int channel = 0; channel < CHANNELS; channel++)
            if (channel % 4 != 0) pairing_toggle(channel, when + 3.0 * PERIOD + random_real(-0.3, 2.0) * PERIOD);
        end
        // Starts with no stop
        default: for (int bank = 0; bank < 4; bank++) pairing_toggle(4 * bank, when);
      endcase
    end
    wait_clocks(80);
    pairing_close_read(4'hF, first_bin, last_bin);
    coincidence_close_read();
  endtask

  // Bursts into bank 3 that fill its start buffer and two stop buffers to the limit and one past it.
  // Stops of eleven channels ahead of the bursts hold the bank at one binning a clock, so nothing of
  // the bursts can leave its buffer before the last burst edge has arrived.
  task automatic pairing_bursts();
    int  first_bin [4] = '{0, 0, 0, 0};
    int  last_bin [4] = '{0, 0, 0, 3071};
    real first;
    real starts;
    $display("hst-pairing: start buffer to 16 and one past, stop buffers to 8 and one past, in bank 3");
    bank_clear(4'h8);
    bank_open(3, 12, 0, 16'hEFFF, 1, 1, 4, 0);
    wait_clocks(20);
    first = pairing_instant(12);
    pairing_follow(first);
    pairing_edge(12, 1, first - 2.0 * PERIOD);

    // Seven stops on each of channels 0 to 10
    for (int channel = 0; channel <= 10; channel++)
      for (int index = 0; index < 7; index++) pairing_toggle(channel, first + (1.52 * index + 0.01 * channel) * PERIOD);

    // Seventeen starts three clocks apart, nine stops on channel 13 and eight on channel 14 among them
    starts = first + 11.0 * PERIOD;
    for (int index = 0; index < 34; index++) pairing_toggle(12, starts + 1.52 * (index - 1) * PERIOD);
    for (int index = 0; index < 9; index++) pairing_toggle(13, starts + (0.5 + 1.52 * index) * PERIOD);
    for (int index = 0; index < 8; index++) pairing_toggle(14, starts + (0.7 + 1.52 * index) * PERIOD);

    // Two stops after the dropped start, then a kept start and one more stop
    pairing_toggle(15, starts + 49.5 * PERIOD);
    pairing_toggle(15, starts + 51.02 * PERIOD);
    wait_clocks(400);
    first = pairing_instant(12);
    pairing_follow(first);
    pairing_edge(12, 1, first);
    pairing_toggle(15, first + 1.5 * PERIOD);
    wait_clocks(80);
    pairing_close_read(4'h8, first_bin, last_bin);
  endtask

  // Pairs across the 58-bit wrap, and so across every multiple of 2^24 and 2^29 LSB, with differences
  // near both ends of the bin range and near 2^24
  task automatic pairing_wrap(longint wrap_edge);
    logic [31:0] masks [16];
    int          first_bin [4] = '{FULL_BINS - 256, 0, 0, FULL_BINS - 256};
    int          last_bin [4] = '{FULL_BINS - 1, 255, 255, FULL_BINS - 1};
    real         long_start;
    real         when;
    real         wrap_at = u_line.edge_time(wrap_edge);
    $display("hst-pairing: pairs across the wrap at edge %0d, differences at the bin range ends", wrap_edge);
    bank_open(0, 0, 0, 16'h000E, 1, 1, 0, 0);
    bank_open(1, 4, 0, 16'h0020, 1, 1, 0, 32'h00FF_FFC0);
    bank_open(2, 8, 0, 16'h0E00, 1, 1, 5, 8192);
    bank_open(3, 12, 0, 16'hE000, 1, 1, 10, 0);
    foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h1 << counter);
    masks[0] = 32'h0001_0101;
    masks[1] = 32'h0003_FFFF;
    masks[2] = 32'h0003_000E;
    masks[3] = 32'h0001_1111;
    coincidence_open(masks, 16'd3000);
    wait_clocks(20);

    // Two long pairs 4096 clocks apart, the first across the wrap
    for (int round = 0; round < 2; round++) begin
      long_start = pairing_instant(12);
      pairing_follow(long_start);
      pairing_edge(4, 1, long_start);
      pairing_edge(12, 1, long_start);
      note($sformatf("PAIRING_LONG %0d", edge_now()));

      // Short pairs meanwhile: stops about 2 and 4 clocks after their starts
      while (u_line.edge_time(edge_now() + 40) < long_start + 4090.0 * PERIOD) begin
        when = pairing_instant(8);

        // Put one pair astride the wrap
        if (wrap_at - PERIOD > when && wrap_at - PERIOD < when + 16.0 * PERIOD) begin
          when = wrap_at - PERIOD;
          while (!u_line.clear_of_taps(0, when)) when += 3.1;
        end
        pairing_follow(when);
        pairing_edge(0, 1, when);
        pairing_edge(8, 1, when);
        for (int stop = 1; stop < 4; stop++) begin
          pairing_toggle(stop, when + 4.0 * PERIOD + random_real(-40.0, 40.0));
          pairing_toggle(8 + stop, when + 2.0 * PERIOD + random_real(-40.0, 40.0));
        end
        wait_clocks(4);
      end

      // The stops of the long pairs a few tap delays either side of 2^24 LSB
      when = long_start + 4096.0 * PERIOD;
      pairing_follow(when);
      pairing_toggle(5, when + random_real(-30.0, 30.0));
      for (int stop = 13; stop < 16; stop++) pairing_toggle(stop, when + random_real(-30.0, 30.0));
      wait_clocks(20);
    end
    wait_clocks(80);
    if (edge_now() < wrap_edge + 100) fail("the pairs ended before the wrap");
    pairing_close_read(4'hF, first_bin, last_bin);
    coincidence_close_read();
  endtask

  task automatic test_hst_pairing();
    int     offsets [CHANNELS];
    longint first;
    longint start;
    int     steps = 120;
    void'($value$plusargs("PAIRING_STEPS=%d", steps));
    foreach (offsets[channel]) offsets[channel] = 0;
    u_line.mirror(1);
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);

    // Clear the banks, then load the counter 3000 periods ahead of the wrap. The wrap comes first, so that
    // no later time repeats an earlier one.
    bank_clear(4'hF);
    cmp_load((64'd1 << 46) - 64'd3000, '1, 32'h0D, start);

    // Both edges on the bus, channel 12 rising only, channel 0 streamed
    write_register(channel_register(0, `HL_CH_CTRL), 32'h0F);
    write_register(channel_register(12, `HL_CH_CTRL), 32'h05);
    write_register(`HL_REG_APPLY, 32'h1);
    first = edge_now();
    pairing_wrap(start + 3000);
    pairing_instants(steps);
    pairing_bursts();
    traffic_stop();
    drain();
    u_line.mirror(0);
    log_counters("hst-pairing");
    segment("pairing", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_pairing_test(string name, output bit found);
    found = 1;
    case (name)
      "hst-pairing": test_hst_pairing();
      default: found = 0;
    endcase
  endtask
