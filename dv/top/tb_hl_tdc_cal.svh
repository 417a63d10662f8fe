  // Calibration, table and filter tests

  // Filter settings of one channel, applied with the next apply
  task automatic set_filters(int channel, logic [31:0] control, int dead_time, int divider);
    write_register(channel_register(channel, `HL_CH_DEAD_TIME), 32'(dead_time));
    write_register(channel_register(channel, `HL_CH_DIVIDER), 32'(divider));
    write_register(channel_register(channel, `HL_CH_CTRL), control);
  endtask

  function automatic logic [31:0] gate_control(int gate, bit level);
    return 32'h0F | (32'h1 << `HL_CTRL_GATE_ENABLE) | (32'(level) << `HL_CTRL_GATE_LEVEL) |
           (32'(gate) << `HL_CTRL_GATE_LSB);
  endfunction

  // Table of one line: the linear table stretched by stretch / 1024 and moved by shift
  function automatic logic [12:0] stretched_value(int code, int stretch, int shift);
    longint linear = ((2 * code + 1) * 64'd1030792 + 64'd32768) >> 16;
    return 13'((linear * stretch) / 1024 + shift);
  endfunction

  // Write the inactive version of one channel's four lines
  task automatic write_table(int channel, int stretch [4], int shift [4], int window [4], int guard [4]);
    for (int line = 0; line < 4; line++) begin
      write_register(`HL_REG_TABLE_SELECT, 32'(channel) | (32'(line) << 4));
      for (int code = 0; code < 192; code++)
        write_register(`HL_REG_TABLE_DATA, 32'(stretched_value(code, stretch[line], shift[line])));
      write_register(`HL_REG_WINDOW_DATA, 32'(window[line]) | (32'(guard[line]) << 8));
    end
  endtask

  task automatic write_random_table(int channel);
    int stretch [4];
    int shift [4];
    int window [4];
    int guard [4];
    for (int line = 0; line < 4; line++) begin
      stretch[line] = 973 + $urandom % 103;
      shift[line] = $urandom % 41;
      window[line] = 150 + $urandom % 43;
      guard[line] = 4 + $urandom % 12;
    end
    write_table(channel, stretch, shift, window, guard);
  endtask

  // Channel filters, host tables and swaps under random traffic
  task automatic test_filters();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] status;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    bring_up(16, '1, offsets);
    interval_min = 8.0;
    interval_max = 40.0;

    // Dead time, divider, gate and edge select
    $display("filters: first settings");
    set_filters(0, 32'h0F, 3, 0);
    set_filters(1, 32'h0F, 10, 0);
    set_filters(2, 32'h0F, 40, 1);
    set_filters(3, 32'h0F, 200, 0);
    set_filters(4, 32'h0F, 0, 2);
    set_filters(5, 32'h0F, 0, 3);
    set_filters(6, 32'h0F, 0, 7);
    set_filters(7, 32'h0F, 12, 4);
    set_filters(8, gate_control(12, 1), 0, 0);
    set_filters(9, gate_control(13, 0), 0, 0);
    set_filters(10, gate_control(0, 1), 0, 0);
    set_filters(11, gate_control(11, 0), 0, 0);
    set_filters(12, 32'h07, 0, 0);
    set_filters(13, 32'h0B, 0, 0);
    set_filters(14, gate_control(15, 1), 5, 3);
    set_filters(15, 32'h0D, 0, 0);
    write_register(`HL_REG_APPLY, 32'h1);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(3000);
    traffic_stop();
    wait_clocks(100);

    // New settings between bursts, one apply that leaves a divider unchanged
    $display("filters: second settings at edge %0d", edge_now());
    set_filters(0, 32'h0F, 0, 0);
    set_filters(4, 32'h0F, 0, 4);
    set_filters(8, gate_control(12, 0), 0, 0);
    set_filters(12, 32'h0F, 0, 5);
    set_filters(15, 32'h0F, 0, 0);
    write_register(`HL_REG_APPLY, 32'h1);
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(3000);
    traffic_stop();
    wait_clocks(100);
    set_filters(1, 32'h0F, 10, 0);
    write_register(`HL_REG_APPLY, 32'h1);
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(2000);

    // Host tables into the inactive version, swapped in mid-traffic
    $display("filters: host tables and swaps at edge %0d", edge_now());
    for (int channel = 0; channel < 4; channel++) write_random_table(channel);
    write_random_table(12);
    write_register(`HL_REG_TABLE_SWAP, 32'h0000_100F);
    wait_clocks(500);
    expect_register(channel_register(0, `HL_CH_STATUS), 32'h2, 32'h2, "CH_STATUS.VERSION after a swap");

    // Write the freed version while the old one may still be in use, then swap back
    read_register(`HL_REG_TABLE_STATUS, status);
    $display("filters: TABLE_STATUS 0x%08h after the swap", status);
    for (int channel = 0; channel < 2; channel++) write_random_table(channel);
    write_register(`HL_REG_TABLE_SWAP, 32'h0000_0003);
    write_register(`HL_REG_TABLE_SWAP, 32'h0000_1000);
    wait_clocks(1000);
    traffic_stop();
    drain();
    log_counters("filters");
    segment("filters", first, edge_now(), "exact", 0, 0);
    expect_register(channel_register(0, `HL_CH_STATUS), 32'h2, 32'h0, "CH_STATUS.VERSION after two swaps");
    expect_register(channel_register(2, `HL_CH_STATUS), 32'h2, 32'h2, "CH_STATUS.VERSION after one swap");
  endtask

  // Edges every jitter_period on average, each gap drawn from 0.75 to 1.25 of it, so the phase wanders
  bit  jitter_on [CHANNELS];
  real jitter_period [CHANNELS];
  real jitter_next [CHANNELS];

  initial begin
    foreach (jitter_on[channel]) begin
      jitter_on[channel] = 0;
      jitter_period[channel] = 4.0 * PERIOD;
      jitter_next[channel] = 0.0;
    end
  end

  always @(negedge clk) begin
    if (u_line.origin_set) begin
      automatic real horizon = u_line.edge_time(edge_now() + 6);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (!jitter_on[channel]) continue;
        if (jitter_next[channel] < u_line.edge_time(edge_now() + 2))
          jitter_next[channel] = u_line.edge_time(edge_now() + 2) + random_real(0.0, PERIOD);
        while (jitter_next[channel] < horizon) begin
          u_line.add_edge(channel, jitter_next[channel], !u_line.current_level(channel));
          edges_driven[channel]++;
          jitter_next[channel] += jitter_period[channel] * random_real(0.75, 1.25);
        end
      end
    end
  end

  localparam logic [19:0] CAL_CTRL = 20'h00800;
  localparam logic [19:0] CAL_CONFIG = 20'h00804;
  localparam logic [19:0] CAL_SETTLE = 20'h00808;
  localparam logic [19:0] CAL_TIME_LIMIT = 20'h0080C;
  localparam logic [19:0] CAL_OFFSET_CONFIG = 20'h00810;
  localparam logic [19:0] CAL_STATUS = 20'h00814;
  localparam logic [19:0] CAL_LINE_COUNT0 = 20'h00818;
  localparam logic [19:0] CAL_RUN_COUNT = 20'h00828;
  localparam logic [19:0] CAL_DONE_MASK = 20'h0082C;
  localparam logic [19:0] CAL_TIMEOUT_MASK = 20'h00830;
  localparam logic [19:0] CAL_OFFSET_MASK = 20'h00834;
  localparam logic [19:0] CAL_PROPOSED = 20'h00840;
  localparam logic [31:0] CAL_IRQS = (32'h1 << `HL_IRQ_CAL_DONE) | (32'h1 << `HL_IRQ_CAL_TIMEOUT);

  // Interrupt rises into the log, so the checker can bound each calibration swap
  logic irq_seen = 0;
  longint irq_rises = 0;

  always @(posedge clk) begin
    if (rst_n && irq && !irq_seen) begin
      irq_rises++;
      note("IRQ");
    end
    irq_seen = rst_n && irq;
  end

  function automatic logic [31:0] cal_config_word(int channel, bit falling, bit source, bit background, int k,
                                                  int guard);
    return 32'(channel) | (32'(falling) << 4) | (32'(source) << 5) | (32'(background) << 6) | (32'(k) << 8) |
           (32'(guard) << 16);
  endfunction

  task automatic cal_configure(int channel, bit falling, bit source, bit background, int k, int guard = 8,
                               int settle = 16, int limit = 0);
    write_register(CAL_CONFIG, cal_config_word(channel, falling, source, background, k, guard));
    write_register(CAL_SETTLE, 32'(settle));
    write_register(CAL_TIME_LIMIT, 32'(limit));
  endtask

  // Wait for a calibration interrupt, note its cause and clear it
  task automatic cal_wait(output logic [31:0] causes, input longint limit = 2000000);
    longint start = edge_now();
    while (!irq && edge_now() - start < limit) @(negedge clk);
    if (!irq) fail($sformatf("no calibration interrupt within %0d clocks", limit));
    read_register(`HL_REG_IRQ_STATUS, causes);
    causes &= CAL_IRQS;
    note($sformatf("CAUSE %0d", causes));
    write_register(`HL_REG_IRQ_STATUS, causes);
    $display("%s: calibration interrupt 0x%03h at edge %0d", test_name, causes, edge_now());
  endtask

  task automatic cal_expect(logic [31:0] expected, string what);
    logic [31:0] causes;
    cal_wait(causes);
    if (causes != expected) fail($sformatf("%s: interrupt causes 0x%03h, expected 0x%03h", what, causes, expected));
  endtask

  // Status and counts into the log, for the checker
  task automatic cal_log_status(string what);
    logic [31:0] data;
    read_register(CAL_STATUS, data);
    read_register(CAL_RUN_COUNT, data);
    read_register(CAL_DONE_MASK, data);
    read_register(CAL_TIMEOUT_MASK, data);
    for (int line = 0; line < 4; line++) read_register(CAL_LINE_COUNT0 + 20'(4 * line), data);
    note($sformatf("STATUS %s", what));
  endtask

  task automatic cal_wait_idle();
    logic [31:0] status;
    int polls = 0;
    do begin
      wait_clocks(50);
      read_register(CAL_STATUS, status);
      polls++;
    end while (status[0] && polls < 2000);
    if (status[0]) fail("calibration unit still busy");
  endtask

  // Start a run with the calibration interrupts alone enabled
  task automatic cal_bring_up(real scale, logic [CHANNELS-1:0] enable);
    int offsets [CHANNELS];
    foreach (offsets[channel]) offsets[channel] = 0;
    u_line.set_scale(scale);
    u_line.set_cal_rate(0.6, 1.6);
    bring_up(16, enable, offsets);
    write_register(`HL_REG_IRQ_ENABLE, CAL_IRQS);
    interval_min = 6.0;
    interval_max = 40.0;
  endtask

  // Code-density runs from reset on the calibration source, then traffic on every channel
  task automatic test_cal_reset();
    real    scale = 1.0;
    longint first;
    void'($value$plusargs("SCALE=%f", scale));
    $display("cal_reset: PVT scale %.3f", scale);
    cal_bring_up(scale, '1);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    for (int channel = 0; channel < 4; channel++) traffic[channel] = TRAFFIC_OFF;
    for (int channel = 0; channel < 4; channel++) begin
      cal_configure(channel, channel % 2, 1, 0, 14);
      write_register(CAL_CTRL, 32'h1);
      cal_expect(32'h1 << `HL_IRQ_CAL_DONE, $sformatf("run of channel %0d", channel));
      cal_wait_idle();
      cal_log_status($sformatf("channel%0d", channel));
    end
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(4000);
    traffic_stop();
    drain();
    log_counters("cal_reset");
    segment("cal_reset", first, edge_now(), "exact", 0, 0);
  endtask

  // Background runs follow a change of the PVT scale
  task automatic test_cal_drift();
    longint first;
    cal_bring_up(1.0, 16'h0003);
    first = edge_now();
    traffic[0] = TRAFFIC_RANDOM;
    traffic[1] = TRAFFIC_RANDOM;
    cal_configure(0, 0, 1, 1, 14);
    write_register(CAL_CTRL, 32'h1);
    for (int run = 0; run < 5; run++) begin
      cal_expect(32'h1 << `HL_IRQ_CAL_DONE, $sformatf("background run %0d", run));
      if (run == 1) begin
        $display("cal_drift: PVT scale 1.3 from edge %0d", edge_now());
        u_line.set_scale(1.3);
      end
    end
    write_register(CAL_CTRL, 32'h2);
    cal_wait_idle();
    cal_log_status("drift");
    wait_clocks(3000);
    traffic_stop();
    drain();
    log_counters("cal_drift");
    segment("cal_drift", first, edge_now(), "exact", 0, 0);
  endtask

  // Live data, an edge every four clocks, PVT scale 1.5
  task automatic test_cal_live();
    longint first;
    cal_bring_up(1.5, '1);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    traffic[6] = TRAFFIC_OFF;
    cal_configure(6, 0, 0, 0, 14);
    wait_clocks(50);
    write_register(CAL_CTRL, 32'h1);

    // The run's first clock is not seen from outside, so its first hits come well after it
    wait_clocks(200);
    jitter_period[6] = 4.0 * PERIOD;
    jitter_on[6] = 1;
    cal_expect(32'h1 << `HL_IRQ_CAL_DONE, "live run of channel 6");
    cal_wait_idle();
    cal_log_status("live");
    wait_clocks(3000);
    jitter_on[6] = 0;
    traffic_stop();
    drain();
    log_counters("cal_live");
    segment("cal_live", first, edge_now(), "exact", 0, 0);
  endtask

  // Background mode with one idle channel: it times out and the unit moves on
  task automatic test_cal_idle();
    longint first;
    logic [31:0] causes;
    logic [31:0] data;
    cal_bring_up(1.0, 16'h0024);
    first = edge_now();
    jitter_period[2] = 1.3 * PERIOD;
    jitter_on[2] = 1;
    cal_configure(5, 1, 0, 1, 14, 8, 16, 50000);
    write_register(CAL_CTRL, 32'h1);
    for (int event_index = 0; event_index < 3; event_index++) begin
      // Live edges on channel 2 stop around each start, which the checker cannot see
      if (event_index != 1) begin
        jitter_on[2] = 0;
        wait_clocks(8);
        if (u_line.current_level(2)) u_line.add_edge(2, u_line.edge_time(edge_now() + 2), 0);
      end
      cal_wait(causes);
      if (event_index != 1 && causes != (32'h1 << `HL_IRQ_CAL_TIMEOUT))
        fail($sformatf("idle channel: causes 0x%03h", causes));
      if (event_index == 1 && causes != (32'h1 << `HL_IRQ_CAL_DONE))
        fail($sformatf("channel 2: causes 0x%03h", causes));
      read_register(CAL_TIMEOUT_MASK, data);
      if (!data[5]) fail("CAL_TIMEOUT_MASK bit 5 clear after the idle channel timed out");
      if (event_index != 1) begin
        wait_clocks(900);
        jitter_on[2] = 1;
      end
    end
    wait_clocks(20000);
    write_register(CAL_CTRL, 32'h2);
    cal_wait_idle();
    cal_log_status("idle");
    jitter_on[2] = 0;
    traffic_stop();
    drain();
    log_counters("cal_idle");
    segment("cal_idle", first, edge_now(), "exact", 0, 0);
  endtask

  // CAL_SELECT, then an offset run on the source with automatic load
  task automatic test_cal_source();
    longint first;
    logic [31:0] data;
    cal_bring_up(1.0, '1);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1500);
    write_register(`HL_REG_CAL_SELECT, 32'h0000_8421);
    wait_clocks(2000);
    write_register(`HL_REG_CAL_SELECT, 32'h0000_0300);
    wait_clocks(2000);
    write_register(`HL_REG_CAL_SELECT, 32'h0);
    wait_clocks(1500);
    traffic_all(TRAFFIC_OFF);
    wait_clocks(100);

    // The offset run needs source edges of one polarity at least four periods apart
    $display("cal_source: offset run, reference 0, M 8, automatic load");
    u_line.set_cal_rate(3.0, 6.0);
    cal_configure(0, 1, 0, 0, 14, 8, 24, 0);
    write_register(CAL_OFFSET_CONFIG, 32'h0001_0800);
    write_register(CAL_CTRL, 32'h4);
    cal_expect(32'h1 << `HL_IRQ_CAL_DONE, "offset run");
    cal_wait_idle();
    read_register(CAL_OFFSET_MASK, data);
    if (data[15:0] != 16'hFFFE) fail($sformatf("CAL_OFFSET_MASK 0x%04h after the offset run", data));
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(channel_register(channel, `HL_CH_OFFSET), data);

    // The loaded offsets take effect on disabled channels
    set_channels('0);
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    set_channels('1);
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(3000);
    traffic_stop();
    drain();
    log_counters("cal_source");
    segment("cal_source", first, edge_now(), "exact", 0, 0);
  endtask

  // Swap of every channel in a burst at the highest rate capture takes
  task automatic test_cal_swap();
    int     offsets [CHANNELS];
    longint first;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    bring_up(20, '1, offsets);
    for (int channel = 0; channel < CHANNELS; channel++) write_random_table(channel);
    first = edge_now();
    for (int round = 0; round < 2; round++) begin
      $display("cal_swap: burst %0d at edge %0d", round, edge_now());
      interval_min = 1.55;
      interval_max = 2.6;
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(300);
      write_register(`HL_REG_TABLE_SWAP, 32'h0000_FFFF);
      wait_clocks(300);
      traffic_stop();
      wait_clocks(200);
      if (round == 0)
        for (int channel = 0; channel < CHANNELS; channel += 3) write_random_table(channel);
    end
    drain();
    log_counters("cal_swap");
    segment("cal_swap", first, edge_now(), "exact", 0, 0);
  endtask

  // Intervals between channels 0 and 1, each noted with its true edges for the accuracy check
  task automatic accuracy_intervals(int intervals);
    real deltas [];
    real starts [];
    real next_start;
    int  sent_first;
    int  sent_second;

    // Intervals in increasing order, so both channels' edges stay in time order and overlap
    deltas = new[intervals];
    starts = new[intervals];
    foreach (deltas[index]) deltas[index] = random_real(10000.0, 1000000.0);
    deltas.sort();
    next_start = u_line.edge_time(edge_now() + 20);
    foreach (starts[index]) begin
      starts[index] = next_start;
      next_start += PERIOD * random_real(12.0, 13.0);
    end
    sent_first = 0;
    sent_second = 0;
    while (sent_second < intervals) begin
      automatic real horizon = u_line.edge_time(edge_now() + 6);
      while (sent_first < intervals && starts[sent_first] < horizon) begin
        u_line.add_edge(0, starts[sent_first], 1);
        u_line.add_edge(0, starts[sent_first] + 3.0 * PERIOD, 0);
        sent_first++;
      end
      while (sent_second < sent_first && starts[sent_second] + deltas[sent_second] < horizon) begin
        u_line.add_edge(1, starts[sent_second] + deltas[sent_second], 1);
        u_line.add_edge(1, starts[sent_second] + deltas[sent_second] + 3.0 * PERIOD, 0);
        note($sformatf("PAIR %0d %.6f %.6f", sent_second, starts[sent_second],
                       starts[sent_second] + deltas[sent_second]));
        sent_second++;
      end
      wait_clocks(1);
      if (edge_now() % 100000 == 0) $display("accuracy: %0d intervals sent at edge %0d", sent_second, edge_now());
    end
  endtask

  // Interval accuracy between channels 0 and 1 after code-density and offset calibration
  task automatic test_accuracy();
    real    scale = 1.0;
    int     k = 18;
    int     m = 10;
    int     intervals = 20000;
    longint first;
    logic [31:0] data;
    void'($value$plusargs("SCALE=%f", scale));
    void'($value$plusargs("K=%d", k));
    void'($value$plusargs("M=%d", m));
    void'($value$plusargs("INTERVALS=%d", intervals));
    if (scale <= 0.0) scale = random_real(0.75, 1.5);
    $display("accuracy: PVT scale %.4f, K %0d, M %0d, %0d intervals", scale, k, m, intervals);
    note($sformatf("ACCURACY %.6f %0d %0d %0d", scale, k, m, intervals));
    cal_bring_up(scale, '1);
    u_line.set_cal_rate(0.5, 1.0);
    first = edge_now();

    // Code density on both channels from the calibration source, then the offsets
    for (int channel = 0; channel < 2; channel++) begin
      cal_configure(channel, 0, 1, 0, k);
      write_register(CAL_CTRL, 32'h1);
      cal_expect(32'h1 << `HL_IRQ_CAL_DONE, $sformatf("run of channel %0d", channel));
      cal_wait_idle();
      cal_log_status($sformatf("channel%0d", channel));
    end
    // Slow the source for the offset run: close edges meet dead time, late acceptance and the
    // order clamp differently on each channel, which biases the pairs by tens of ps
    u_line.set_cal_rate(3.0, 6.0);
    cal_configure(0, 0, 0, 0, k, 8, 32, 0);
    write_register(CAL_OFFSET_CONFIG, (32'(m) << 8) | (32'h1 << 16));
    write_register(CAL_CTRL, 32'h4);
    cal_expect(32'h1 << `HL_IRQ_CAL_DONE, "offset run");
    cal_wait_idle();
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);
    set_channels('0);
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    set_channels('1);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(channel_register(channel, `HL_CH_OFFSET), data);

    accuracy_intervals(intervals);
    wait_clocks(100);
    drain();
    log_counters("accuracy");
    segment("accuracy", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_cal_test(string name, output bit found);
    found = 1;
    case (name)
      "filters": test_filters();
      "cal_reset": test_cal_reset();
      "cal_drift": test_cal_drift();
      "cal_live": test_cal_live();
      "cal_idle": test_cal_idle();
      "cal_source": test_cal_source();
      "cal_swap": test_cal_swap();
      "accuracy": test_accuracy();
      default: found = 0;
    endcase
  endtask
