  // Histogram buffer bounds

  // Put stop channels at the capture limit: each polarity once every three samples
  task automatic capture_limit(logic [CHANNELS-1:0] channels);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!channels[channel]) continue;
      interval_period[channel] = PERIOD * (1.52 + 0.002 * channel);
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
      traffic[channel] = TRAFFIC_PERIODIC;
    end
  endtask

  // Every stop channel of two banks at the capture limit, first with their
  // start channel idle and then with the start channel at the limit too. The
  // bound assertion on the pairing buffers watches every clock of it.
  task automatic test_hst_bounds();
    int     offsets [CHANNELS];
    longint first;
    int     clocks_idle = 1500;
    int     clocks_busy = 1500;
    void'($value$plusargs("BOUNDS_CLOCKS=%d", clocks_idle));
    clocks_busy = clocks_idle;
    foreach (offsets[channel]) offsets[channel] = 0;
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);
    analysis_channels('1, 16'h0001);
    first = edge_now();

    bank_clear(4'h3);
    bank_open(0, 0, 0, 16'hFFFE, 1, 1, 10, 0);
    bank_open(1, 0, 1, 16'hFFFE, 1, 1, 12, 0);
    wait_clocks(20);

    // Start channel idle
    $display("hst-bounds: fifteen stop channels at the capture limit, start channel idle, %0d clocks", clocks_idle);
    note("BOUNDS_IDLE");
    capture_limit(16'hFFFE);
    wait_clocks(clocks_idle);

    // Start channel busy
    $display("hst-bounds: start channel at the capture limit too, %0d clocks", clocks_busy);
    note("BOUNDS_BUSY");
    capture_limit(16'h0001);
    wait_clocks(clocks_busy);
    traffic_stop();
    wait_clocks(64);

    for (int bank = 0; bank < 2; bank++) bank_close(bank);
    for (int bank = 0; bank < 2; bank++) bank_wait_idle(bank);
    // Mark both banks lossy ahead of their reads, since a note between two
    // blocks of reads is taken as part of the first
    note("HST_LOSSY 0");
    note("HST_LOSSY 1");
    for (int bank = 0; bank < 2; bank++) bank_read(bank, 0, 63);
    drain();
    log_counters("hst-bounds");
    segment("hst-bounds", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_bounds_test(string name, output bit found);
    found = 1;
    case (name)
      "hst-bounds": test_hst_bounds();
      default: found = 0;
    endcase
  endtask
