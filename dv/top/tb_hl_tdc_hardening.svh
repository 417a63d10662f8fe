  // Table soft reset, close tags, counter load and histogram close tests

  localparam logic [19:0] CAL_CLOSE_COUNT = 20'h00838;
  localparam logic [19:0] CAL_CLOSE_MASK = 20'h0083C;
  localparam int          CAL_STATUS_BUSY = 0;
  localparam int          CAL_STATUS_WRITING = 1;
  localparam int          CAL_STATUS_TIMEOUT = 3;
  localparam int          CAL_STATUS_CLEARING = 4;
  localparam int          CAL_STATUS_CLOSE = 5;
  localparam int          CAL_STATUS_STOPPED = 6;
  localparam int          IRQ_CAL_ERROR = 14;
  // Entries of a calibration write phase: four lines of 192 codes and four window pairs
  localparam int          CAL_WRITES = 4 * 192 + 4;

  // Soft reset of the tables alone, its response taken without host delays
  task automatic table_soft_reset(string what);
    logic [31:0] data;
    u_host.random_delays = 0;
    $display("%s: table soft reset at edge %0d", test_name, edge_now());
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_TABLES);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      read_register(channel_register(channel, `HL_CH_STATUS), data);
      if (!data[`HL_CH_STATUS_READY] || data[`HL_CH_STATUS_VERSION])
        fail($sformatf("%s: CH_STATUS 0x%08h of channel %0d after the table soft reset", what, data, channel));
    end
    u_host.random_delays = 1;
  endtask

  // Swap the channels of a mask and wait until their freed versions are out of use
  task automatic swap_and_settle(logic [15:0] channels);
    logic [31:0] status;
    int          polls = 0;
    write_register(`HL_REG_TABLE_SWAP, 32'(channels));
    do begin
      wait_clocks(20);
      read_register(`HL_REG_TABLE_STATUS, status);
      polls++;
    end while ((status[15:0] & channels) != 0 && polls < 100);
  endtask

  // Host tables: every fourth channel on version 1, the next on version 0 after two swaps, the rest linear
  task automatic mixed_tables();
    logic [15:0] once = '0;
    logic [15:0] twice = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (channel % 4 == 0) once[channel] = 1;
      if (channel % 4 == 1) twice[channel] = 1;
    end
    u_host.random_delays = 0;
    for (int channel = 0; channel < CHANNELS; channel++) if (once[channel] || twice[channel]) write_random_table(channel);
    swap_and_settle(once | twice);
    for (int channel = 0; channel < CHANNELS; channel++) if (twice[channel]) write_random_table(channel);
    swap_and_settle(twice);
    u_host.random_delays = 1;
    expect_register(channel_register(0, `HL_CH_STATUS), 32'h2, 32'h2, "CH_STATUS.VERSION of channel 0 before the reset");
    expect_register(channel_register(1, `HL_CH_STATUS), 32'h2, 32'h0, "CH_STATUS.VERSION of channel 1 before the reset");
  endtask

  // Table soft resets during full-rate bursts on every channel
  task automatic test_table_reset();
    int     offsets [CHANNELS];
    longint first;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    bring_up(20, '1, offsets);
    first = edge_now();
    for (int round = 0; round < 2; round++) begin
      mixed_tables();
      $display("table_reset: burst %0d at edge %0d", round, edge_now());
      interval_min = 1.55;
      interval_max = 2.6;
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(200 + $urandom % 200);
      table_soft_reset($sformatf("burst %0d", round));
      expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the table soft reset");
      wait_clocks(300);
      traffic_stop();
      wait_clocks(200);
    end
    drain();
    log_counters("table_reset");
    segment("table_reset", first, edge_now(), "exact", 0, 0);
  endtask

  // Poll CAL_STATUS without host delays until WRITING is set; gives the edge of the last read that saw it clear
  task automatic cal_wait_writing(int hits, output longint clear_edge);
    logic [31:0] status;
    logic [31:0] count;
    int          fewest;
    longint      start = edge_now();

    // Wait in steps until every line is within 200 hits of the end
    do begin
      wait_clocks(100);
      fewest = hits;
      for (int line = 0; line < 4; line++) begin
        read_register(CAL_LINE_COUNT0 + 20'(4 * line), count);
        if (int'(count) < fewest) fewest = int'(count);
      end
      read_register(CAL_STATUS, status);
    end while (fewest < hits - 200 && !status[CAL_STATUS_WRITING] && edge_now() - start < 400000);
    u_host.random_delays = 0;
    clear_edge = edge_now();
    read_register(CAL_STATUS, status);
    while (!status[CAL_STATUS_WRITING] && status[CAL_STATUS_BUSY] && edge_now() - start < 400000) begin
      clear_edge = edge_now();
      read_register(CAL_STATUS, status);
    end
    u_host.random_delays = 1;
    if (!status[CAL_STATUS_WRITING]) fail($sformatf("no write phase seen, CAL_STATUS 0x%08h", status));
  endtask

  // Table soft resets at the first, a middle and the last entry of a calibration write phase
  task automatic test_cal_reset_write();
    localparam int CHANNEL = 3;
    logic [31:0] data;
    logic [31:0] runs;
    logic [31:0] done_mask;
    longint      clear_edge;
    longint      first;
    int          aims [3] = '{0, CAL_WRITES / 2, CAL_WRITES - 6};
    cal_bring_up(1.0, '1);
    u_line.set_cal_rate(0.5, 1.0);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    traffic[CHANNEL] = TRAFFIC_OFF;

    for (int step = 0; step < 3; step++) begin
      // Host tables active on the channel, so the tables before the reset are not the reset table
      write_random_table(CHANNEL);
      swap_and_settle(16'h1 << CHANNEL);
      read_register(CAL_RUN_COUNT, runs);
      read_register(CAL_DONE_MASK, done_mask);
      cal_configure(CHANNEL, step % 2, 1, step == 1, 14);
      write_register(CAL_CTRL, 32'h1);
      cal_wait_writing(1 << 14, clear_edge);

      // The write phase began after clear_edge, and it takes CAL_WRITES entries and the swap
      // In the middle cut a host swap of the channel waits behind the calibration swap, and is dropped
      if (step == 1) write_register(`HL_REG_TABLE_SWAP, 32'h1 << CHANNEL);
      while (edge_now() < clear_edge + aims[step]) @(negedge clk);
      note($sformatf("CAL_CUT %0d", step));
      $display("cal_reset_write: write phase seen after edge %0d, reset aimed at entry %0d", clear_edge, aims[step]);
      table_soft_reset($sformatf("write phase %0d", step));

      // The run ends without its swap, CAL_DONE or a count, and STOPPED tells that it was cut short
      read_register(CAL_STATUS, data);
      if (data != (32'h1 << CAL_STATUS_STOPPED)) fail($sformatf("CAL_STATUS 0x%08h after the cut, expected STOPPED alone", data));
      expect_register(CAL_RUN_COUNT, '1, runs, "CAL_RUN_COUNT after the cut");
      expect_register(CAL_DONE_MASK, '1, done_mask, "CAL_DONE_MASK after the cut");
      for (int line = 0; line < 4; line++)
        expect_register(CAL_LINE_COUNT0 + 20'(4 * line), '1, 32'h0, $sformatf("CAL_LINE_COUNT%0d after the cut", line));
      expect_irq(`HL_IRQ_CAL_DONE, 0, "CAL_DONE after the cut");
      if (cal_select !== '0) fail($sformatf("cal_select 0x%04h after the cut", cal_select));

      // Background mode stays stopped, and no swap follows
      wait_clocks(3000);
      read_register(CAL_STATUS, data);
      if (data[CAL_STATUS_BUSY]) fail($sformatf("CAL_STATUS 0x%08h: the unit restarted after the cut", data));
      expect_register(channel_register(CHANNEL, `HL_CH_STATUS), 32'h2, 32'h0, "CH_STATUS.VERSION after the cut");
      if (cal_select !== '0) fail($sformatf("cal_select 0x%04h after the cut", cal_select));

      // Tags of the channel on the reset table
      traffic[CHANNEL] = TRAFFIC_RANDOM;
      wait_clocks(1500);
      traffic[CHANNEL] = TRAFFIC_OFF;
      wait_clocks(200);
    end

    // A run after the cuts clears STOPPED and finishes as usual
    $display("cal_reset_write: a whole run at edge %0d", edge_now());
    cal_configure(CHANNEL, 0, 1, 0, 14);
    write_register(CAL_CTRL, 32'h1);
    wait_clocks(100);
    read_register(CAL_STATUS, data);
    if (data[CAL_STATUS_STOPPED] || !data[CAL_STATUS_BUSY]) fail($sformatf("CAL_STATUS 0x%08h during a new run", data));
    cal_expect(32'h1 << `HL_IRQ_CAL_DONE, "run after the cuts");
    cal_wait_idle();
    cal_log_status("after_cuts");
    traffic[CHANNEL] = TRAFFIC_RANDOM;
    wait_clocks(2000);
    traffic_stop();
    drain();
    log_counters("cal_reset_write");
    segment("cal_reset_write", first, edge_now(), "exact", 0, 0);
  endtask

  // Write START every few clocks while the unit clears its histograms, until the clear surely runs on;
  // each START must be ignored, and BUSY falls only once CLEARING has
  task automatic cal_clear_starts(int channel, int next_channel, bit timed_out, longint deadline, string what);
    logic [31:0] status;
    int          starts = 0;
    int          clearing = 0;
    int          polls = 0;
    while (edge_now() < deadline) begin
      write_register(CAL_CTRL, 32'h1);
      starts++;
      read_register(CAL_STATUS, status);
      if (status[CAL_STATUS_CLEARING]) clearing++;
      if (!status[CAL_STATUS_BUSY] || status[19:16] != 4'(channel) || status[CAL_STATUS_TIMEOUT] != timed_out)
        fail($sformatf("%s: CAL_STATUS 0x%08h after START %0d, which the clear must ignore", what, status, starts));
      if (cal_select[next_channel]) fail($sformatf("%s: START %0d selected the source of channel %0d", what, starts,
                                                   next_channel));
      wait_clocks(1 + $urandom % 3);
    end
    $display("cal_clear: %s: %0d starts ignored, %0d of them answered with CLEARING set", what, starts, clearing);
    if (clearing < 8) fail($sformatf("%s: only %0d starts came while CLEARING was set", what, clearing));

    // BUSY stays set while CLEARING is
    do begin
      read_register(CAL_STATUS, status);
      polls++;
      if (!status[CAL_STATUS_BUSY] && status[CAL_STATUS_CLEARING])
        fail($sformatf("%s: CAL_STATUS 0x%08h, BUSY clear while the histograms clear", what, status));
    end while (status[CAL_STATUS_BUSY] && polls < 200);
    if (status[19:16] == 4'(next_channel))
      fail($sformatf("%s: CAL_STATUS 0x%08h, a START written while the histograms cleared began a run of channel %0d",
                     what, status, next_channel));
    else if (status[CAL_STATUS_BUSY] || status[19:16] != 4'(channel))
      fail($sformatf("%s: CAL_STATUS 0x%08h, still busy after the clear", what, status));
  endtask

  // Starts during the clear after a time-out and after an abort, each followed by a run whose tables are checked
  task automatic test_cal_clear();
    localparam int IDLE_CHANNEL = 3;
    localparam int ABORT_CHANNEL = 7;
    int          next_channels [2] = '{5, 9};
    logic [31:0] status;
    longint      first;
    longint      seen;
    int          polls;
    cal_bring_up(1.0, '1);
    u_line.set_cal_rate(0.5, 1.0);
    write_register(CAL_TIMEOUT_MASK, 32'hFFFF);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    traffic[IDLE_CHANNEL] = TRAFFIC_OFF;
    foreach (next_channels[index]) traffic[next_channels[index]] = TRAFFIC_OFF;
    traffic[ABORT_CHANNEL] = TRAFFIC_OFF;

    for (int round = 0; round < 2; round++) begin
      int next_channel = next_channels[round];
      if (round == 0) begin
        // A single run on a channel without hits times out
        $display("cal_clear: single run on idle channel %0d with a limit of 2000 at edge %0d", IDLE_CHANNEL,
                 edge_now());
        cal_configure(IDLE_CHANNEL, 0, 0, 0, 14, 8, 16, 2000);
        write_register(CAL_CTRL, 32'h1);
        cal_configure(next_channel, round, 1, 0, 14);
        consumer_pause();
        u_host.random_delays = 0;
        polls = 0;
        do begin
          read_register(CAL_STATUS, status);
          polls++;
        end while (!status[CAL_STATUS_TIMEOUT] && polls < 2000);
        seen = edge_now();
        if (!status[CAL_STATUS_TIMEOUT]) fail($sformatf("CAL_STATUS 0x%08h: no time-out", status));
        cal_clear_starts(IDLE_CHANNEL, next_channel, 1, seen + 150, "after the time-out");
        u_host.random_delays = 1;
        consumer_resume();
        cal_expect(32'h1 << `HL_IRQ_CAL_TIMEOUT, "idle channel");
      end else begin
        // A source run that counts far more hits than it gets is aborted while counting
        $display("cal_clear: run on channel %0d aborted while counting at edge %0d", ABORT_CHANNEL, edge_now());
        cal_configure(ABORT_CHANNEL, 0, 1, 0, 20);
        write_register(CAL_CTRL, 32'h1);
        cal_configure(next_channel, round, 1, 0, 14);
        wait_clocks(1500);
        read_register(CAL_LINE_COUNT0, status);
        if (status == 0) fail("no hit counted before the abort");
        consumer_pause();
        u_host.random_delays = 0;
        write_register(CAL_CTRL, 32'h2);
        seen = edge_now();
        cal_clear_starts(ABORT_CHANNEL, next_channel, 0, seen + 150, "after the abort");
        u_host.random_delays = 1;
        consumer_resume();
        errors_cal_no_interrupt("abort while counting");
      end

      // The next START begins a run, whose tables the model predicts
      write_register(CAL_CTRL, 32'h1);
      read_register(CAL_STATUS, status);
      if (!status[CAL_STATUS_BUSY] || status[19:16] != 4'(next_channel) || status[CAL_STATUS_TIMEOUT])
        fail($sformatf("CAL_STATUS 0x%08h after the START that follows the clear", status));
      cal_expect(32'h1 << `HL_IRQ_CAL_DONE, $sformatf("run of channel %0d", next_channel));
      cal_wait_idle();
      cal_log_status($sformatf("channel%0d", next_channel));
      traffic[next_channel] = TRAFFIC_RANDOM;
      wait_clocks(2000);
    end
    traffic_stop();
    drain();
    log_counters("cal_clear");
    segment("cal_clear", first, edge_now(), "exact", 0, 0);
  endtask

  // Wait for a write phase and check that it writes the channel
  task automatic cal_write_phase(int channel, string what);
    logic [31:0] status;
    longint      clear_edge;
    cal_wait_writing(1 << 14, clear_edge);
    read_register(CAL_STATUS, status);
    $display("cal_write_swaps: %s: write phase seen after edge %0d, CAL_STATUS 0x%08h", what, clear_edge, status);
    if (!status[CAL_STATUS_WRITING] || status[19:16] != 4'(channel))
      fail($sformatf("%s: CAL_STATUS 0x%08h, expected a write phase of channel %0d", what, status, channel));
  endtask

  // Swap the channel being written, then check that its write phase still runs
  task automatic cal_held_swaps(int channel, int count, string what);
    logic [31:0] status;
    u_host.random_delays = 0;
    repeat (count) write_register(`HL_REG_TABLE_SWAP, 32'h1 << channel);
    read_register(CAL_STATUS, status);
    u_host.random_delays = 1;
    if (!status[CAL_STATUS_WRITING] || status[19:16] != 4'(channel))
      fail($sformatf("%s: CAL_STATUS 0x%08h after %0d host swaps, the write phase of channel %0d is over", what,
                     status, count, channel));
  endtask

  // Host swaps of the channel being written: dropped by a calibration soft reset, otherwise each taken
  task automatic test_cal_write_swaps();
    localparam int STREAM_CHANNEL = 0;
    localparam int CUT_CHANNEL = 5;
    localparam int TWICE_CHANNEL = 3;
    localparam int ONCE_CHANNEL = 9;
    logic [31:0] status;
    logic [31:0] runs;
    logic [31:0] done_mask;
    longint      first;
    cal_bring_up(1.0, '1);
    u_line.set_cal_rate(0.5, 1.0);
    first = edge_now();

    // Fill version 1 of the streaming channel with a table that is never swapped in
    for (int line = 0; line < 4; line++) begin
      write_register(`HL_REG_TABLE_SELECT, 32'(STREAM_CHANNEL) | (32'(line) << 4));
      for (int code = 0; code < 192; code++) write_register(`HL_REG_TABLE_DATA, 32'(2000 + 5 * code));
    end
    traffic[STREAM_CHANNEL] = TRAFFIC_RANDOM;

    // Hold a host swap behind the calibration swap, then cut the phase short
    $display("cal_write_swaps: run of channel %0d cut by the calibration soft reset, from edge %0d", CUT_CHANNEL,
             edge_now());
    read_register(CAL_RUN_COUNT, runs);
    read_register(CAL_DONE_MASK, done_mask);
    cal_configure(CUT_CHANNEL, 0, 1, 0, 14);
    write_register(CAL_CTRL, 32'h1);
    cal_write_phase(CUT_CHANNEL, "cut run");
    u_host.random_delays = 0;
    write_register(`HL_REG_TABLE_SWAP, 32'h1 << CUT_CHANNEL);
    read_register(CAL_STATUS, status);
    if (!status[CAL_STATUS_WRITING])
      fail($sformatf("CAL_STATUS 0x%08h before the reset, the write phase is over", status));
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_CALIBRATION);
    u_host.random_delays = 1;
    $display("cal_write_swaps: calibration soft reset at edge %0d", edge_now());

    // Check the cut: no CAL_DONE, no count, and version 0 on both channels
    read_register(CAL_STATUS, status);
    if (status != (32'h1 << CAL_STATUS_STOPPED))
      fail($sformatf("CAL_STATUS 0x%08h after the reset, expected STOPPED alone", status));
    expect_register(CAL_RUN_COUNT, '1, runs, "CAL_RUN_COUNT after the reset");
    expect_register(CAL_DONE_MASK, '1, done_mask, "CAL_DONE_MASK after the reset");
    expect_irq(`HL_IRQ_CAL_DONE, 0, "CAL_DONE after the reset");
    expect_register(channel_register(STREAM_CHANNEL, `HL_CH_STATUS), 32'h2, 32'h0,
                    $sformatf("CH_STATUS.VERSION of channel %0d after the reset", STREAM_CHANNEL));
    expect_register(channel_register(CUT_CHANNEL, `HL_CH_STATUS), 32'h2, 32'h0,
                    $sformatf("CH_STATUS.VERSION of channel %0d after the reset", CUT_CHANNEL));

    // Stream both channels on their version 0 tables
    traffic[CUT_CHANNEL] = TRAFFIC_RANDOM;
    wait_clocks(1500);
    traffic[CUT_CHANNEL] = TRAFFIC_OFF;
    expect_register(channel_register(STREAM_CHANNEL, `HL_CH_STATUS), 32'h2, 32'h0,
                    $sformatf("CH_STATUS.VERSION of channel %0d after its traffic", STREAM_CHANNEL));
    expect_register(channel_register(CUT_CHANNEL, `HL_CH_STATUS), 32'h2, 32'h0,
                    $sformatf("CH_STATUS.VERSION of channel %0d after its traffic", CUT_CHANNEL));

    // Swap twice and once during a whole write phase: version 1 with the new table, then version 0 with the old
    for (int round = 0; round < 2; round++) begin
      int channel = round == 0 ? TWICE_CHANNEL : ONCE_CHANNEL;
      int count = round == 0 ? 2 : 1;
      $display("cal_write_swaps: run of channel %0d with %0d host swaps in its write phase, from edge %0d", channel,
               count, edge_now());
      cal_configure(channel, 0, 1, 0, 14);
      write_register(CAL_CTRL, 32'h1);
      cal_write_phase(channel, $sformatf("run of channel %0d", channel));
      cal_held_swaps(channel, count, $sformatf("run of channel %0d", channel));
      cal_expect(32'h1 << `HL_IRQ_CAL_DONE, $sformatf("run of channel %0d", channel));
      cal_wait_idle();
      cal_log_status($sformatf("channel%0d", channel));
      expect_register(channel_register(channel, `HL_CH_STATUS), 32'h2, 32'(count % 2 == 0) << 1,
                      $sformatf("CH_STATUS.VERSION of channel %0d after CAL_DONE", channel));
      traffic[channel] = TRAFFIC_RANDOM;
      wait_clocks(1500);
      traffic[channel] = TRAFFIC_OFF;
    end

    traffic_stop();
    drain();
    log_counters("cal_write_swaps");
    segment("cal_write_swaps", first, edge_now(), "exact", 0, 0);
  endtask

  // One offset run and the registers that tell its outcome
  task automatic offset_close_run(int k, int m, string what, output logic [31:0] status);
    logic [31:0] data;
    cal_configure(0, 0, 0, 0, k, 8, 32, 0);
    write_register(CAL_OFFSET_CONFIG, (32'(m) << 8) | (32'h1 << 16));
    write_register(CAL_CTRL, 32'h4);
    cal_expect(32'h1 << `HL_IRQ_CAL_DONE, what);
    cal_wait_idle();
    read_register(CAL_STATUS, status);
    read_register(CAL_CLOSE_COUNT, data);
    $display("offset_close: %s: CAL_STATUS 0x%08h, CAL_CLOSE_COUNT %0d", what, status, data);
    read_register(CAL_CLOSE_MASK, data);
    read_register(CAL_OFFSET_MASK, data);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(channel_register(channel, `HL_CH_OFFSET), data);
  endtask

  // Offset runs on a fast source: one where every pair is close, one where only single pulses pair
  task automatic test_offset_close();
    real         scale = 1.0;
    int          k = 14;
    int          m = 10;
    int          intervals = 2000;
    longint      first;
    logic [31:0] status;
    logic [31:0] data;
    int          bursts [$] = '{2, 2, 2, 4};
    void'($value$plusargs("SCALE=%f", scale));
    void'($value$plusargs("K=%d", k));
    void'($value$plusargs("M=%d", m));
    void'($value$plusargs("INTERVALS=%d", intervals));
    if (scale <= 0.0) scale = random_real(0.75, 1.5);
    $display("offset_close: PVT scale %.4f, K %0d, M %0d, %0d intervals", scale, k, m, intervals);
    note($sformatf("ACCURACY %.6f %0d %0d %0d", scale, k, m, intervals));
    cal_bring_up(scale, '1);
    u_line.set_cal_rate(0.5, 1.0);
    first = edge_now();

    for (int channel = 0; channel < 2; channel++) begin
      cal_configure(channel, 0, 1, 0, k);
      write_register(CAL_CTRL, 32'h1);
      cal_expect(32'h1 << `HL_IRQ_CAL_DONE, $sformatf("run of channel %0d", channel));
      cal_wait_idle();
      cal_log_status($sformatf("channel%0d", channel));
    end

    // Same-polarity edges one to two periods apart: every pair is left out and channel 1 fails
    $display("offset_close: offset run on a source toggling every 0.5 to 1 period");
    clear_irq();
    offset_close_run(k, m, "fast source", status);
    if (!status[CAL_STATUS_CLOSE]) fail($sformatf("CAL_STATUS 0x%08h after a failed offset run", status));
    expect_register(CAL_CLOSE_MASK, '1, 32'h2, "CAL_CLOSE_MASK after the fast source");
    expect_register(CAL_OFFSET_MASK, '1, 32'h0, "CAL_OFFSET_MASK after the fast source");
    expect_irq(IRQ_CAL_ERROR, 1, "CAL_ERROR after the fast source");

    // Single pulses, and a double pulse after every third: the two edges of a polarity in a double pulse
    // lie 3 to 3.8 periods apart, past the dead time and close, so their pairs are left out and counted,
    // and the single pulses give the offset
    $display("offset_close: offset run on single pulses between double pulses");
    u_line.set_cal_rate(1.5, 1.9);
    u_line.set_cal_bursts(bursts, 4.6, 6.0);
    offset_close_run(k, m, "single pulses", status);
    if (status[CAL_STATUS_CLOSE]) fail($sformatf("CAL_STATUS 0x%08h after a completed offset run", status));
    expect_register(CAL_CLOSE_MASK, '1, 32'h0, "CAL_CLOSE_MASK after single pulses");
    expect_register(CAL_OFFSET_MASK, '1, 32'h2, "CAL_OFFSET_MASK after single pulses");
    expect_irq(IRQ_CAL_ERROR, 0, "CAL_ERROR after single pulses");
    u_line.set_cal_rate(0.5, 1.0);

    // The loaded offsets take effect on disabled channels
    set_channels('0);
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    set_channels('1);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(channel_register(channel, `HL_CH_OFFSET), data);
    accuracy_intervals(intervals);
    wait_clocks(100);
    drain();
    log_counters("offset_close");
    segment("offset_close", first, edge_now(), "exact", 0, 0);
  endtask

  // Read the coarse count and check it against the load
  task automatic expect_count_after_load(logic [63:0] load);
    logic [31:0] low;
    logic [31:0] high;
    longint      read_edge;
    longint      since;
    read_register(`HL_REG_COARSE_LO, low);
    read_edge = edge_now();
    read_register(`HL_REG_COARSE_HI, high);
    since = longint'({high[13:0], low}) - longint'(load);
    $display("%s: count %0d at edge %0d, %0d after the load value", test_name, {high[13:0], low}, read_edge, since);
    if (since < 0 || since > read_edge - load_edge) fail($sformatf("count %0d after a load of %0d at edge %0d",
                                                                  {high[13:0], low}, load, load_edge));
  endtask

  // A counter load that moves the count back, with tags and analysis results on both sides
  task automatic test_load_back();
    int          offsets [CHANNELS];
    longint      first;
    longint      loaded;
    logic [63:0] load;
    logic [31:0] data;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 8001) - 4000;
    bring_up(15, '0, offsets);
    analysis_channels('1, 16'hFFFF);

    // Start late, so the times after the load lie below every time before it
    wait_clocks(20000);
    first = edge_now();

    // Traffic into a bank and a context ahead of the load, both stopped and idle before it
    bank_clear(4'h1);
    bank_open(0, 0, 0, 16'h0006, 1, 1, 10, 0);
    context_setup(0, 0, 0, 1, 0, 0, 1, 0, 0);
    write_register(msr_register(0, CTX_CONTROL), 32'h1);
    interval_min = 1.6;
    interval_max = 7.0;
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(4000);
    traffic_stop();
    wait_clocks(64);
    write_register(msr_register(0, CTX_CONTROL), 32'h2);
    context_wait_done(0);
    context_read(0);
    bank_close(0);
    bank_wait_idle(0);
    bank_read(0, 0, 383);
    drain();

    // One tag left in the stream writer, with no flush timeout: every channel is idle and the load is refused
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'h0);
    set_channels(16'h0001);
    u_line.add_edge(0, u_line.edge_time(edge_now() + 8), !u_line.current_level(0));
    wait_clocks(200);
    set_channels('0);
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    expect_register(`HL_REG_STATUS, 32'h8, 32'h8, "STATUS every channel idle with a record in the stream writer");
    load = 64'd1000 + 64'($urandom % 1000);
    write_register(`HL_REG_LOAD_LO, load[31:0]);
    write_register(`HL_REG_LOAD_HI, load[63:32]);
    write_register(`HL_REG_LOAD, 32'h1);
    note("LOAD_REFUSED");
    expect_register(`HL_REG_ERROR, 32'h2, 32'h2, "ERROR.LOAD after a load with a record in the stream writer");
    expect_irq(`HL_IRQ_LOAD_ERROR, 1, "LOAD_ERROR after a refused load");
    write_register(`HL_REG_ERROR, 32'h2);
    read_register(`HL_REG_COARSE_LO, data);
    if (data < 32'(load) + 32'd10000) fail($sformatf("count %0d after a refused load of %0d", data, load));
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'd64);
    drain();
    segment("before_load", first, edge_now() - 16, "exact", 0, 0);

    // Every channel idle and the stream empty, then a load back to the first few thousand counts
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    expect_register(`HL_REG_STATUS, 32'h8, 32'h8, "STATUS every channel idle before the load");
    read_register(`HL_REG_COARSE_LO, data);
    $display("load_back: count %0d, load %0d at edge %0d", data, load, edge_now());
    write_register(`HL_REG_LOAD_LO, load[31:0]);
    write_register(`HL_REG_LOAD_HI, load[63:32]);
    write_register(`HL_REG_LOAD, 32'h1);
    loaded = edge_now();
    expect_register(`HL_REG_ERROR, 32'h2, 32'h0, "ERROR.LOAD after a load with every channel idle");
    expect_irq(`HL_IRQ_LOAD_ERROR, 0, "LOAD_ERROR after an accepted load");
    expect_count_after_load(load);
    expect_register(`HL_REG_EPOCH, '1, 32'h0, "EPOCH after a load");

    // The runs were stopped before the load, so the units run again on the new count with no soft reset,
    // and the bank adds to its bins from before the load
    first = edge_now();
    analysis_channels('1, 16'hFFFF);
    bank_open(0, 0, 0, 16'h0006, 1, 1, 10, 0);
    write_register(msr_register(0, CTX_CONTROL), 32'h1);
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(4000);
    traffic_stop();
    wait_clocks(64);
    write_register(msr_register(0, CTX_CONTROL), 32'h2);
    context_wait_done(0);
    context_read(0);
    bank_close(0);
    bank_wait_idle(0);
    bank_read(0, 0, 383);
    drain();
    log_counters("load_back");
    segment("after_load", first, edge_now(), "exact", 0, 0);
    if (first - loaded < 16) fail("the segment after the load starts too close to it");
  endtask

  // Analysis register reads captured in order, to compare results read before and after a load
  bit          guard_capturing = 0;
  logic [19:0] guard_read_address;
  logic [31:0] guard_capture [$];

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) guard_read_address = s_axil_araddr;
    if (s_axil_rvalid && s_axil_rready && guard_capturing && guard_read_address >= `HL_REG_MSR_BASE)
      guard_capture.push_back(s_axil_rdata);
  end

  // Read back the results of the runs that ended before a load, coincidence counters included
  task automatic guard_read_results(int bank, int index, output logic [31:0] values [$]);
    logic [31:0] data;
    guard_capture.delete();
    guard_capturing = 1;
    bank_read(bank, 0, 127);
    context_read(index);
    note("CO_READ");
    for (int address = 'h02810; address <= 'h02824; address += 4) read_register(20'(address), data);
    for (int counter = 0; counter < 16; counter++) begin
      read_register(20'h02900 + 20'(8 * counter), data);
      read_register(20'h02904 + 20'(8 * counter), data);
    end
    wnd_read_results();
    guard_capturing = 0;
    values = guard_capture;
  endtask

  task automatic guard_compare_results(logic [31:0] earlier [$], logic [31:0] later [$], string what);
    int differ = 0;
    if (earlier.size() != later.size()) begin
      fail($sformatf("%s: %0d result words read before the load, %0d after", what, earlier.size(), later.size()));
      return;
    end
    foreach (earlier[index]) if (earlier[index] !== later[index]) differ++;
    $display("load_guard: %0d result words %s, %0d differ", earlier.size(), what, differ);
    if (differ != 0) fail($sformatf("%s: %0d of %0d result words changed", what, differ, earlier.size()));
  endtask

  // Every channel idle and the stream empty, the state in which only an analysis unit can refuse a load
  task automatic guard_quiet();
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    expect_register(`HL_REG_STATUS, 32'h8, 32'h8, "STATUS every channel idle before a load");
    expect_register(`HL_REG_RING_HEAD, '1, 32'(consumed), "RING_HEAD before a load");
  endtask

  // A load that a busy unit must refuse: the count goes on, ERROR.LOAD and LOAD_ERROR are set. The unit's
  // status is read right after the load. A unit that only the host stops must still read busy; a bank that
  // finishes its interval may already read idle, and then its CLOSE tells the checker how long it was busy.
  task automatic guard_refused(logic [63:0] value, logic [19:0] status_address, logic [31:0] busy_mask,
                               bit still_busy, longint count_before, longint edge_before, string what);
    logic [31:0] data;
    longint      count_after;
    longint      edge_after;
    write_register(`HL_REG_LOAD, 32'h1);
    read_register(status_address, data);
    u_host.random_delays = 1;
    $display("load_guard: %s: status 0x%08h right after the load", what, data);
    if (still_busy && (data & busy_mask) == 0)
      fail($sformatf("%s: status 0x%08h right after the load, the unit no longer busy", what, data));
    expect_register(`HL_REG_ERROR, 32'h2, 32'h2, {"ERROR.LOAD after a load with ", what});
    expect_irq(`HL_IRQ_LOAD_ERROR, 1, {"LOAD_ERROR after a load with ", what});
    read_register(`HL_REG_COARSE_LO, data);
    edge_after = edge_now();
    count_after = longint'(data);
    $display("load_guard: %s: count %0d at edge %0d after a load of %0d", what, count_after, edge_after, value);
    if (count_after - count_before < edge_after - edge_before - 16 ||
        count_after - count_before > edge_after - edge_before + 16)
      fail($sformatf("%s: count %0d at edge %0d, %0d at edge %0d before the load of %0d", what, count_after,
                     edge_after, count_before, edge_before, value));
    write_register(`HL_REG_ERROR, 32'h2);
    expect_register(`HL_REG_ERROR, 32'h2, 32'h0, "ERROR.LOAD after its clear");
  endtask

  task automatic guard_load_value(logic [63:0] value, output longint count, output longint edge_number);
    logic [31:0] data;
    write_register(`HL_REG_LOAD_LO, value[31:0]);
    write_register(`HL_REG_LOAD_HI, value[63:32]);
    read_register(`HL_REG_COARSE_LO, data);
    count = longint'(data);
    edge_number = edge_now();
  endtask

  task automatic guard_wander_idle();
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(wnd_register(WND_STATUS), status);
      polls++;
    end while (status != 0 && polls < 200);
    if (status != 0) fail($sformatf("WND_STATUS 0x%08h after the run was stopped", status));
  endtask

  // A load with every unit idle: taken, and the testbench's edge numbers follow the new count
  task automatic guard_accepted(logic [63:0] value, string what);
    guard_quiet();
    $display("load_guard: %s load of %0d at edge %0d", what, value, edge_now());
    write_register(`HL_REG_LOAD_LO, value[31:0]);
    write_register(`HL_REG_LOAD_HI, value[63:32]);
    write_register(`HL_REG_LOAD, 32'h1);
    expect_register(`HL_REG_ERROR, 32'h2, 32'h0, {"ERROR.LOAD after the ", what, " load"});
    expect_irq(`HL_IRQ_LOAD_ERROR, 0, {"LOAD_ERROR after the ", what, " load"});
    expect_count_after_load(value);
    expect_register(`HL_REG_EPOCH, '1, 32'h0, "EPOCH after a load");
    count_offset = longint'(value) - load_edge - 4;
  endtask

  // Runs of a bank, a context, the coincidence counters and the wander unit on traffic, stopped and read
  task automatic guard_runs(int bank, int index, int windows, bit coincidences, string what);
    logic [31:0] masks [16];
    longint      start;
    $display("load_guard: %s: bank %0d, context %0d and %0d wander windows from edge %0d", what, bank, index,
             windows, edge_now());
    analysis_channels('1, 16'hFFFF);
    bank_open(bank, 0, 0, 16'h0006, 1, 1, 12, 0);
    context_setup(index, 0, 0, 1, 0, 0, 1, 0, 0);
    write_register(msr_register(index, CTX_CONTROL), 32'h1);
    if (coincidences) begin
      foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h1 << counter);
      masks[15] = 32'h0001_0007;
      coincidence_open(masks, 16'd4000);
    end
    foreach (wnd_kind[window]) wnd_kind[window] = WND_VALID;
    if (windows > 3) begin
      wnd_kind[1] = WND_NO_REFERENCE;
      wnd_kind[2] = WND_NO_TESTED;
    end
    interval_min = 6.0;
    interval_max = 30.0;
    for (int channel = 0; channel < CHANNELS; channel++)
      if (channel != wnd_tested && channel != wnd_reference) traffic[channel] = TRAFFIC_RANDOM;
    wnd_run(windows, start);
    wnd_wait_until(wnd_tick(windows) + 600);
    traffic_stop();
    wnd_drive_on = 0;
    wait_clocks(64);

    // Stop every run, wait until each unit reads idle, then read the results
    write_register(wnd_register(WND_CTRL), 32'(wnd_tested) << 4 | 32'h100 | 32'(wnd_reference) << 12);
    write_register(msr_register(index, CTX_CONTROL), 32'h2);
    bank_close(bank);
    if (coincidences) write_register(20'h02800, 32'h0);
    context_wait_done(index);
    bank_wait_idle(bank);
    guard_wander_idle();
    wnd_snapshot();
    context_read(index);
    bank_read(bank, 0, 127);
    if (coincidences) coincidence_close_read();
    drain();
    analysis_channels('0, '0);
  endtask

  // Counter loads refused while an analysis unit is busy, then loads back and forth with runs on both sides
  task automatic test_load_guard();
    int          offsets [CHANNELS];
    logic [31:0] masks [16];
    logic [31:0] earlier [$];
    logic [31:0] later [$];
    logic [63:0] value;
    longint      count;
    longint      counted;
    longint      first;
    longint      loaded;
    longint      start;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 8001) - 4000;
    poll_min = 16;
    poll_max = 64;
    wnd_tested = 3 + $urandom % 4;
    wnd_reference = 9 + $urandom % 4;
    bring_up(15, '0, offsets);
    write_register(wnd_register(WND_TAU0), 32'(WND_TAU0_MIN));
    write_register(wnd_register(WND_PERIOD), 32'h0);
    for (int bank = 0; bank < 4; bank++) bank_poll_idle(bank, 20000);

    // A load far forward, so the times of each phase below lie apart
    guard_accepted(64'h100_0000_0000 + 64'($urandom % 100000), "first");

    // Each unit busy alone while every channel is idle and the stream is empty
    guard_quiet();
    consumer_pause();
    $display("load_guard: load while bank 1 is open at edge %0d", edge_now());
    bank_open(1, 0, 0, 16'h0006, 1, 1, 10, 0);
    guard_load_value(64'd5000 + 64'($urandom % 1000), count, counted);
    u_host.random_delays = 0;
    guard_refused(64'd5000, hst_register(1, 8'h10), 32'h3, 1, count, counted, "bank 1 open");
    bank_close(1);
    bank_wait_idle(1);
    bank_read(1, 0, 63);

    $display("load_guard: load while the coincidence counters run at edge %0d", edge_now());
    foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h1 << counter);
    coincidence_open(masks, 16'd100);
    guard_load_value(64'd7000 + 64'($urandom % 1000), count, counted);
    u_host.random_delays = 0;
    guard_refused(64'd7000, 20'h0280C, 32'h3, 1, count, counted, "the coincidence counters running");
    coincidence_close_read();

    $display("load_guard: load while context 1 runs at edge %0d", edge_now());
    context_setup(1, 0, 0, 1, 0, 0, 1, 0, 0);
    write_register(msr_register(1, CTX_CONTROL), 32'h1);
    guard_load_value(64'd9000 + 64'($urandom % 1000), count, counted);
    u_host.random_delays = 0;
    guard_refused(64'd9000, msr_register(1, CTX_STATUS), 32'h1, 1, count, counted, "context 1 running");
    write_register(msr_register(1, CTX_CONTROL), 32'h2);
    context_wait_done(1);
    context_read(1);

    $display("load_guard: load while a wander run is enabled at edge %0d", edge_now());
    foreach (wnd_kind[window]) wnd_kind[window] = WND_EMPTY;
    wnd_run(1, start);
    wnd_drive_on = 0;
    guard_load_value(64'd11000 + 64'($urandom % 1000), count, counted);
    u_host.random_delays = 0;
    guard_refused(64'd11000, wnd_register(WND_STATUS), 32'h7, 1, count, counted, "a wander run enabled");
    write_register(wnd_register(WND_CTRL), 32'(wnd_tested) << 4 | 32'h100 | 32'(wnd_reference) << 12);
    guard_wander_idle();

    // The load follows the close at once, while the bank finishes its interval
    $display("load_guard: load right after bank 2 closed at edge %0d", edge_now());
    bank_open(2, 0, 0, 16'h0006, 1, 1, 10, 0);
    guard_load_value(64'd13000 + 64'($urandom % 1000), count, counted);
    wait_clocks(20);
    u_host.random_delays = 0;
    write_register(hst_register(2, 8'h00), 32'h0000_0A0C);
    guard_refused(64'd13000, hst_register(2, 8'h10), 32'h2, 0, count, counted, "bank 2 busy after its close");
    bank_wait_idle(2);
    bank_read(2, 0, 63);
    consumer_resume();

    // Runs on traffic, stopped and read before the load back
    first = edge_now();
    guard_runs(0, 0, 5, 1, "before the loads");
    guard_read_results(0, 0, earlier);
    segment("before_load", first, edge_now() - 16, "exact", 0, 0);

    // A load back with no analysis soft reset: the results read the same, and new runs start on the new count
    guard_accepted(64'd1000 + 64'($urandom % 1000), "backward");
    loaded = edge_now();
    guard_read_results(0, 0, later);
    guard_compare_results(earlier, later, "after the load back");
    first = edge_now();
    guard_runs(1, 1, 3, 0, "after the load back");
    guard_read_results(1, 1, earlier);
    segment("after_back", first, edge_now() - 16, "exact", 0, 0);
    if (first - loaded < 16) fail("the segment after the load back starts too close to it");

    // A load forward, and runs again
    guard_accepted(64'h1000_0000_0000 + 64'($urandom % 100000), "forward");
    loaded = edge_now();
    guard_read_results(1, 1, later);
    guard_compare_results(earlier, later, "after the load forward");
    first = edge_now();
    guard_runs(3, 2, 3, 1, "after the load forward");
    drain();
    log_counters("load_guard");
    segment("after_forward", first, edge_now(), "exact", 0, 0);
    if (first - loaded < 16) fail("the segment after the load forward starts too close to it");
  endtask

  // Wait until a bank reads idle, polling without host delays
  task automatic bank_poll_idle(int bank, int limit);
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(hst_register(bank, 8'h10), status);
      polls++;
    end while (status[2:0] != 0 && polls < limit);
    if (status[2:0] != 0) fail($sformatf("bank %0d not idle after %0d reads", bank, polls));
  endtask

  // Counters of a bank read in the first access after it reads idle, lost stops first
  task automatic bank_read_counters_first(int bank);
    logic [31:0] data;
    note($sformatf("HST_READ %0d 0 63", bank));
    for (int offset = 'h48; offset >= 'h18; offset -= 8) begin
      read_register(hst_register(bank, 8'(offset)), data);
      read_register(hst_register(bank, 8'(offset + 4)), data);
    end
    read_register(hst_register(bank, 8'h50), data);
    read_register(hst_register(bank, 8'h54), data);
    read_register(hst_register(bank, 8'h00), data);
    read_register(hst_register(bank, 8'h10), data);
    for (int index = 0; index < 64; index++) read_register(bin_register(bank, index), data);
  endtask

  // Histogram intervals closed while stops are still being lost
  task automatic test_hst_close();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] status;
    foreach (offsets[channel]) offsets[channel] = 0;
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);
    analysis_channels('1, 16'h0001);
    first = edge_now();

    for (int round = 0; round < 8; round++) begin
      int bank = round % 4;
      $display("hst_close: round %0d, bank %0d at edge %0d", round, bank, edge_now());
      // Each bank starts cleared, by rst_n or by the clear at the end of its last round
      bank_poll_idle(bank, 20000);
      bank_open(bank, 0, 0, 16'h01FE, 1, 1, 10, 0);
      note($sformatf("HST_LOSSY %0d", bank));

      // Eight stop channels at the capture limit, still running at the close
      for (int channel = 0; channel < 9; channel++) begin
        interval_period[channel] = PERIOD * (1.52 + 0.002 * channel);
        next_edge[channel] = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
        traffic[channel] = TRAFFIC_PERIODIC;
      end
      wait_clocks(400 + $urandom % 200);
      consumer_pause();
      u_host.random_delays = 0;
      bank_close(bank);

      if (round % 2 == 0) begin
        // Counters in the first access after the bank reads idle, and again later
        bank_poll_idle(bank, 2000);
        bank_read_counters_first(bank);
        u_host.random_delays = 1;
        consumer_resume();
        wait_clocks(400);
        bank_read(bank, 0, 63);
        write_register(hst_register(bank, 8'h0C), 32'h1);
      end else begin
        // Clears from the close on, each round a clock later: the first one after the bank is idle is
        // taken, and nothing counts after it
        wait_clocks(round / 2);
        for (int clear = 0; clear < 40; clear++) write_register(hst_register(bank, 8'h0C), 32'h1);
        read_register(hst_register(bank, 8'h10), status);
        if (!status[2]) fail($sformatf("HB_STATUS 0x%08h: no clear taken after the close", status));
        note($sformatf("HST_CLEARED %0d", bank));
        u_host.random_delays = 1;
        consumer_resume();
        bank_poll_idle(bank, 20000);
        bank_read(bank, 0, 63);
      end
      traffic_stop();
      wait_clocks(200);
    end
    drain();
    log_counters("hst_close");
    segment("hst_close", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_hardening_test(string name, output bit found);
    found = 1;
    case (name)
      "table_reset": test_table_reset();
      "cal_reset_write": test_cal_reset_write();
      "cal_clear": test_cal_clear();
      "cal_write_swaps": test_cal_write_swaps();
      "offset_close": test_offset_close();
      "load_back": test_load_back();
      "load_guard": test_load_guard();
      "hst_close": test_hst_close();
      default: found = 0;
    endcase
  endtask
