  // Wander tests

  localparam logic [19:0] WND_BASE = `HL_REG_WND_BASE;
  localparam logic [7:0]  WND_CTRL = 8'h00;
  localparam logic [7:0]  WND_TAU0 = 8'h04;
  localparam logic [7:0]  WND_PERIOD = 8'h08;
  localparam logic [7:0]  WND_SNAPSHOT = 8'h0C;
  localparam logic [7:0]  WND_STATUS = 8'h10;
  localparam logic [7:0]  WND_START_LO = 8'h14;
  localparam logic [7:0]  WND_START_HI = 8'h18;
  localparam logic [7:0]  WND_SELECT = 8'h1C;
  localparam int          WND_TAU0_MIN = 8192;
  localparam int          WND_WINDOWS_MAX = 64;
  localparam int          WND_VALID = 0;
  localparam int          WND_NO_TESTED = 1;
  localparam int          WND_NO_REFERENCE = 2;
  localparam int          WND_EMPTY = 3;

  `ifdef HL_TB_NO_WND
  defparam u_dut.HAS_WND = 0;
  `endif

  function automatic logic [19:0] wnd_register(logic [7:0] offset);
    return WND_BASE + 20'(offset);
  endfunction

  // Every result word, with each selection and one above 9
  task automatic wnd_read_results();
    logic [31:0] data;
    for (int offset = 'h20; offset <= 'h4C; offset += 4) read_register(wnd_register(8'(offset)), data);
    for (int select = 0; select <= 10; select++) begin
      write_register(wnd_register(WND_SELECT), 32'(select));
      for (int offset = 'h50; offset <= 'h74; offset += 4) read_register(wnd_register(8'(offset)), data);
    end
    write_register(wnd_register(WND_SELECT), 32'h0);
  endtask

  task automatic wnd_snapshot();
    logic [31:0] status;
    int          polls = 0;
    write_register(wnd_register(WND_SNAPSHOT), 32'h1);
    do begin
      wait_clocks(64);
      read_register(wnd_register(WND_STATUS), status);
      polls++;
    end while (status[1] && polls < 200);
    if (status[1]) fail("wander snapshot still busy after 200 polls");
    wnd_read_results();
  endtask

  // Window edges, added two thousand clocks ahead of each tick
  bit     wnd_drive_on = 0;
  longint wnd_start = 0;
  int     wnd_next = 0;
  int     wnd_windows = 0;
  int     wnd_kind [WND_WINDOWS_MAX];
  int     wnd_tested = 0;
  int     wnd_reference = 1;

  function automatic void wnd_toggle(int channel, real at);
    u_line.add_edge(channel, at, !u_line.current_level(channel));
    edges_driven[channel]++;
  endfunction

  // The reference rises at a, the tested channel falls te clocks later; the other edges are not counted
  function automatic void wnd_window(longint tick, int kind);
    real base = u_line.edge_time(tick);
    real a = PERIOD * random_real(200.0, 1500.0);
    real te = PERIOD * random_real(150.0, 6000.0 - a / PERIOD);
    bit  early = ($urandom % 2) == 1;
    bit  extra = ($urandom % 3) == 0;
    if (kind == WND_EMPTY) return;
    if (kind == WND_NO_REFERENCE) begin
      wnd_toggle(wnd_tested, base + PERIOD * 1000.0);
      wnd_toggle(wnd_tested, base + PERIOD * 1200.5);
      return;
    end
    if (early || kind == WND_NO_TESTED) begin
      wnd_toggle(wnd_tested, base + PERIOD * 20.3);
      wnd_toggle(wnd_tested, base + PERIOD * 40.7);
    end
    wnd_toggle(wnd_reference, base + a);
    wnd_toggle(wnd_reference, base + a + PERIOD * 300.0);
    if (extra) begin
      wnd_toggle(wnd_reference, base + PERIOD * 6500.0);
      wnd_toggle(wnd_reference, base + PERIOD * 6600.0);
    end
    if (kind == WND_NO_TESTED) begin
      wnd_toggle(wnd_tested, base + a + PERIOD * 100.0);
      wnd_toggle(wnd_tested, u_line.edge_time(tick + WND_TAU0_MIN) + PERIOD * 10.0);
      return;
    end
    wnd_toggle(wnd_tested, base + a + te - PERIOD * 100.0);
    wnd_toggle(wnd_tested, base + a + te);
    if (extra) begin
      wnd_toggle(wnd_tested, base + a + te + PERIOD * 200.0);
      wnd_toggle(wnd_tested, base + a + te + PERIOD * 400.0);
    end
  endfunction

  always @(negedge clk) begin
    if (wnd_drive_on && wnd_next < wnd_windows &&
        edge_now() >= wnd_start + longint'(wnd_next) * WND_TAU0_MIN - 2000) begin
      wnd_window(wnd_start + longint'(wnd_next) * WND_TAU0_MIN, wnd_kind[wnd_next]);
      wnd_next++;
    end
  end

  // Start a run and drive its windows; returns START
  task automatic wnd_run(int windows, output longint start);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] control = 32'(wnd_tested) << 4 | 32'h100 | 32'(wnd_reference) << 12;
    write_register(wnd_register(WND_CTRL), control | 32'h1);
    read_register(wnd_register(WND_START_LO), low);
    read_register(wnd_register(WND_START_HI), high);
    start = longint'({high[13:0], low});
    $display("%s: run from START %0d at edge %0d, %0d windows", test_name, start, edge_now(), windows);
    wnd_start = start - count_offset;
    wnd_next = 0;
    wnd_windows = windows;
    wnd_drive_on = 1;
  endtask

  function automatic longint wnd_tick(int window);
    return wnd_start + longint'(window) * WND_TAU0_MIN;
  endfunction

  task automatic wnd_wait_until(longint edge_number);
    while (edge_now() < edge_number) @(negedge clk);
  endtask

  // Two runs at the minimum tau0 with missing windows, a snapshot while running, a soft reset in
  // mid-run with a read in the first clock after it, then a run that is stopped and read
  task automatic test_wander();
    int          offsets [CHANNELS];
    longint      first;
    longint      start;
    logic [31:0] data;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 40001) - 20000;
    poll_min = 32;
    poll_max = 96;
    wnd_tested = 3 + $urandom % 4;
    wnd_reference = 9 + $urandom % 4;
    bring_up(16, '1, offsets);
    first = edge_now();
    expect_register(`HL_REG_BUILD_ID, 32'h0000_0200, 32'h0000_0200, "BUILD_ID.HAS_WND");

    // Light traffic on the other channels
    interval_min = 30.0;
    interval_max = 120.0;
    for (int channel = 0; channel < CHANNELS; channel++)
      if (channel != wnd_tested && channel != wnd_reference && channel % 3 == 0) traffic[channel] = TRAFFIC_RANDOM;

    write_register(wnd_register(WND_TAU0), 32'h0000_0100);
    expect_register(wnd_register(WND_TAU0), '1, 32'(WND_TAU0_MIN), "WND_TAU0 below the minimum");
    write_register(wnd_register(WND_PERIOD), 32'(3000 * 4096 + 77));
    read_register(wnd_register(WND_STATUS), data);
    for (int offset = 'h78; offset <= 'hFC; offset += 'h44) read_register(wnd_register(8'(offset)), data, `HL_RESP_SLVERR);

    // First run: windows with no tested edge after the reference and with no reference edge
    foreach (wnd_kind[window]) wnd_kind[window] = WND_VALID;
    wnd_kind[5] = WND_NO_TESTED;
    wnd_kind[9] = WND_NO_REFERENCE;
    wnd_kind[13] = WND_NO_TESTED;
    wnd_kind[17] = WND_NO_REFERENCE;
    wnd_run(24, start);
    for (int window = 4; window <= 20; window += 8) begin
      wnd_wait_until(wnd_tick(window) + 300 + $urandom % 2000);
      $display("wander: snapshot after %0d windows at edge %0d", window, edge_now());
      wnd_snapshot();
    end

    // Soft reset in mid-run, then a read in its first clock
    wnd_wait_until(wnd_tick(22) + 3000);
    $display("wander: analysis soft reset in mid-run at edge %0d", edge_now());
    u_host.random_delays = 0;
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_ANALYSIS);
    read_register(wnd_register(WND_CTRL), data);
    $display("wander: first read after the soft reset accepted after %0d clocks, WND_CTRL 0x%08h",
             u_host.last_accept_clocks, data);
    if (data[0]) fail("WND_CTRL.ENABLE set in the first clock after the analysis soft reset");
    u_host.random_delays = 1;
    wnd_drive_on = 0;
    for (int offset = 'h04; offset <= 'h1C; offset += 4) read_register(wnd_register(8'(offset)), data);
    wnd_read_results();
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the analysis soft reset");

    // Second run, stopped in mid-window
    wnd_wait_until(wnd_tick(24) + 200);
    foreach (wnd_kind[window]) wnd_kind[window] = WND_VALID;
    wnd_kind[3] = WND_NO_REFERENCE;
    wnd_kind[6] = WND_NO_TESTED;
    wnd_run(11, start);
    wnd_wait_until(wnd_tick(8) + 300);
    wnd_snapshot();
    wnd_wait_until(wnd_tick(10) + 4000);
    write_register(wnd_register(WND_CTRL), 32'(wnd_tested) << 4 | 32'h100 | 32'(wnd_reference) << 12);
    read_register(wnd_register(WND_STATUS), data);
    wnd_snapshot();
    wnd_drive_on = 0;
    wait_clocks(9000);
    traffic_stop();
    drain();
    log_counters("wander");
    segment("wander", first, edge_now(), "exact", 0, 0);
  endtask

  // Build without the wander unit: its range answers SLVERR and BUILD_ID says so
  task automatic test_wander_absent();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] data;
    foreach (offsets[channel]) offsets[channel] = 0;
    bring_up(13, '1, offsets);
    first = edge_now();
    read_register(`HL_REG_BUILD_ID, data);
    $display("wander-absent: BUILD_ID 0x%08h", data);
    if (data[9]) fail("BUILD_ID.HAS_WND set in the build without the wander unit");
    if (data[15:11] != 5'(CHANNELS)) fail($sformatf("BUILD_ID.CHANNELS %0d", data[15:11]));
    for (int offset = 0; offset < 'h100; offset += 4) begin
      read_register(wnd_register(8'(offset)), data, `HL_RESP_SLVERR);
      write_register(wnd_register(8'(offset)), 32'hFFFF_FFFF, `HL_RESP_SLVERR);
    end
    read_register(wnd_register(WND_CTRL), data, `HL_RESP_SLVERR);
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1000);
    traffic_stop();
    drain();
    log_counters("wander_absent");
    segment("wander_absent", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_wander_test(string name, output bit found);
    found = 1;
    case (name)
      "wander": test_wander();
      "wander-absent": test_wander_absent();
      default: found = 0;
    endcase
  endtask
