// Measurement corner cases on the analysis bus

`timescale 1ns/1ps

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module tb_hl_msr_cases #(
  parameter int CHANNELS = 16
);

  localparam longint LIMIT_CLOCKS = 200000;
  localparam longint RESULT_MAX = (longint'(1) << 47) - 1;
  localparam longint RESULT_MIN = -(longint'(1) << 47);
  localparam longint SLOT = 4 * `HL_PERIOD_LSB;

  localparam int INTERVAL = 0;
  localparam int ARMED = 1;
  localparam int PULSE_WIDTH = 2;
  localparam int PERIOD = 3;
  localparam int FREQUENCY = 4;
  localparam int TOTAL_WINDOW = 6;

  localparam logic [31:0] DONE = 32'h1 << `HL_MSR_STATUS_DONE;
  localparam logic [31:0] LIMIT = 32'h1 << `HL_MSR_STATUS_LIMIT;
  localparam logic [31:0] HOST = 32'h1 << `HL_MSR_STATUS_HOST;
  localparam logic [31:0] OVERRANGE = 32'h1 << `HL_MSR_STATUS_OVERRANGE;

  logic clk = 0;
  logic rst_n = 0;

  always #1.0416 clk = !clk;

  logic                               unit_request = 0;
  logic                               unit_write = 0;
  logic [`HL_AXIL_ADDR_WIDTH-1:0]     unit_address = '0;
  logic [`HL_AXIL_DATA_WIDTH-1:0]     unit_write_data = '0;
  logic [`HL_AXIL_DATA_WIDTH/8-1:0]   unit_write_strobe = '0;
  logic                               unit_done;
  logic [`HL_AXIL_DATA_WIDTH-1:0]     unit_read_data;
  logic                               unit_error;
  logic                               soft_reset = 0;
  logic                               reset_busy;
  logic                               irq_event;
  logic [CHANNELS-1:0]                bus_valid;
  logic [CHANNELS-1:0]                bus_falling;
  logic [CHANNELS*`HL_TIME_WIDTH-1:0] bus_time;
  logic [`HL_TIME_WIDTH-1:0]          bus_horizon;

  hl_msr #(
    .CHANNELS(CHANNELS)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .unit_request     (unit_request),
    .unit_write       (unit_write),
    .unit_address     (unit_address),
    .unit_write_data  (unit_write_data),
    .unit_write_strobe(unit_write_strobe),
    .unit_done        (unit_done),
    .unit_read_data   (unit_read_data),
    .unit_error       (unit_error),
    .soft_reset       (soft_reset),
    .reset_busy       (reset_busy),
    .irq_event        (irq_event),
    .bus_valid        (bus_valid),
    .bus_falling      (bus_falling),
    .bus_time         (bus_time),
    .bus_horizon      (bus_horizon)
  );

  `include "hl_bus_driver.svh"
  `include "hl_unit_driver.svh"

  int          seed = 1;
  string       out_dir = ".";
  int          errors = 0;
  int          log_file = 0;
  bus_event_t  plan [$];
  int          lane_lag [CHANNELS];
  longint      base;
  logic [31:0] snap [int];
  longint      none [$];

  function automatic void fail(string text);
    errors++;
    $error("tb_hl_msr_cases: %s", text);
  endfunction

  function automatic void note(string text);
    $fdisplay(log_file, "X %0d %s", bus_clock, text);
    $display("tb_hl_msr_cases: clock %0d: %s", bus_clock, text);
  endfunction

  task automatic wait_clocks(longint count);
    repeat (count) @(negedge clk);
  endtask

  always @(negedge clk) begin
    if (rst_n && irq_event === 1'b1 && log_file != 0) $fdisplay(log_file, "I %0d", bus_clock);
    if (bus_clock > LIMIT_CLOCKS) $fatal(1, "tb_hl_msr_cases: watchdog after %0d clocks", bus_clock);
  end

  // Refuse an answer while the soft reset runs
  always @(negedge clk) begin
    if (rst_n && unit_done === 1'b1 && reset_busy === 1'b1) fail("register access answered during the soft reset");
  end

  // Hand planned events to the bus driver once they are due
  always @(negedge clk) begin : feed_plan
    bus_event_t item;
    while (plan.size() != 0 && plan[0].offset < horizon_offset(bus_clock + BUS_SETTLE + 2)) begin
      item = plan.pop_front();
      if (!post(item.channel, item.falling, item.offset, lane_lag[item.channel]))
        fail("bus plan breaks the lane rules");
    end
  end

  // Plan an edge a number of slots and LSB after the scenario's base
  function automatic void edge_at(int channel, bit falling, int slot, longint extra = 0);
    plan.push_back('{channel, falling, base + SLOT * slot + extra});
  endfunction

  function automatic void plan_sorted();
    plan.sort() with (item.offset);
  endfunction

  // Take a base past the start time of every run started so far
  function automatic void new_base();
    base = horizon_offset(bus_clock + `HL_MSR_START_LEAD + 20);
  endfunction

  // Wait until the horizon has passed a slot by a margin
  task automatic wait_slot(int slot);
    while (horizon_offset(bus_clock) < base + SLOT * slot + 8 * BUS_PERIOD) @(negedge clk);
  endtask

  task automatic wait_plan();
    while (plan.size() != 0 || arrivals.size() != 0) @(negedge clk);
    wait_clocks(BUS_SETTLE + 4);
  endtask

  function automatic logic [19:0] context_register(int index, logic [7:0] offset);
    return `HL_REG_MSR_BASE + 20'h100 * 20'(index) + 20'(offset);
  endfunction

  task automatic configure(int index, int mode, int start, int stop, int ready, int limit, int periods,
                           longint window, longint offset);
    unit_write_register(context_register(index, `HL_MSR_CTX_MODE), 32'(mode));
    unit_write_register(context_register(index, `HL_MSR_CTX_START_SOURCE), 32'(start));
    unit_write_register(context_register(index, `HL_MSR_CTX_STOP_SOURCE), 32'(stop));
    unit_write_register(context_register(index, `HL_MSR_CTX_READY_SOURCE), 32'(ready));
    unit_write_register(context_register(index, `HL_MSR_CTX_COUNT_LIMIT), 32'(limit));
    unit_write_register(context_register(index, `HL_MSR_CTX_PERIODS), 32'(periods));
    unit_write_register(context_register(index, `HL_MSR_CTX_WINDOW_LO), window[31:0]);
    unit_write_register(context_register(index, `HL_MSR_CTX_WINDOW_HI), {16'h0, window[47:32]});
    unit_write_register(context_register(index, `HL_MSR_CTX_OFFSET_LO), offset[31:0]);
    unit_write_register(context_register(index, `HL_MSR_CTX_OFFSET_HI), {16'h0, offset[47:32]});
  endtask

  task automatic control(int index, logic [31:0] value);
    unit_write_register(context_register(index, `HL_MSR_CTX_CONTROL), value);
  endtask

  task automatic wait_done(int index);
    logic [31:0] status;
    int          polls = 0;
    do begin
      unit_read_register(context_register(index, `HL_MSR_CTX_STATUS), status);
      polls++;
    end while (!status[`HL_MSR_STATUS_DONE] && polls < 400);
    if (!status[`HL_MSR_STATUS_DONE]) fail($sformatf("context %0d not done", index));
  endtask

  // Read every register of a context; the log block is checked against the model afterwards
  task automatic read_context(int index);
    logic [31:0] data;
    $fdisplay(log_file, "M %0d %0d", bus_clock, index);
    snap.delete();
    for (int offset = 'h04; offset <= 'h88; offset += 4) begin
      if (offset == 'h2C) continue;
      unit_read_register(context_register(index, 8'(offset)), data);
      snap[offset] = data;
    end
  endtask

  function automatic void expect_word(string what, int offset, logic [31:0] expected);
    if (snap[offset] !== expected)
      fail($sformatf("%s: offset 0x%02h read 0x%08h, expected 0x%08h", what, offset, snap[offset], expected));
  endfunction

  // Expect 0 in every status, counter and snapshot register
  function automatic void expect_cleared(string what);
    for (int offset = 'h30; offset <= 'h88; offset += 4) expect_word(what, offset, 32'h0);
    $display("tb_hl_msr_cases: %s: cleared", what);
  endfunction

  // Compare the snapshot just read with the accepted results worked out by hand
  function automatic void expect_run(string what, longint results [$], int overrange, logic [31:0] status);
    logic signed [71:0]  total = '0;
    logic [119:0]        squares = '0;
    logic signed [127:0] value;
    logic [127:0]        square;
    longint              minimum = RESULT_MAX;
    longint              maximum = RESULT_MIN;
    foreach (results[index]) begin
      value = results[index];
      square = value * value;
      total += value[71:0];
      squares += square[119:0];
      if (results[index] < minimum) minimum = results[index];
      if (results[index] > maximum) maximum = results[index];
    end
    expect_word(what, `HL_MSR_CTX_STATUS, status);
    expect_word(what, `HL_MSR_CTX_LIVE_COUNT, 32'(results.size()));
    expect_word(what, `HL_MSR_CTX_OVERRANGE, 32'(overrange));
    expect_word(what, `HL_MSR_SNAP_COUNT, 32'(results.size()));
    expect_word(what, `HL_MSR_SNAP_SUM_0, total[31:0]);
    expect_word(what, `HL_MSR_SNAP_SUM_1, total[63:32]);
    expect_word(what, `HL_MSR_SNAP_SUM_2, {{24{total[71]}}, total[71:64]});
    expect_word(what, `HL_MSR_SNAP_SQUARES_0, squares[31:0]);
    expect_word(what, `HL_MSR_SNAP_SQUARES_1, squares[63:32]);
    expect_word(what, `HL_MSR_SNAP_SQUARES_2, squares[95:64]);
    expect_word(what, `HL_MSR_SNAP_SQUARES_3, {8'h0, squares[119:96]});
    expect_word(what, `HL_MSR_SNAP_MIN_LO, minimum[31:0]);
    expect_word(what, `HL_MSR_SNAP_MIN_HI, {{16{minimum[47]}}, minimum[47:32]});
    expect_word(what, `HL_MSR_SNAP_MAX_LO, maximum[31:0]);
    expect_word(what, `HL_MSR_SNAP_MAX_HI, {{16{maximum[47]}}, maximum[47:32]});
    expect_word(what, `HL_MSR_SNAP_OVERRANGE, 32'(overrange));
    $display("tb_hl_msr_cases: %s: %0d results as expected", what, results.size());
  endfunction

  // Check arming, N = 1 and runs ended by the host
  task automatic scenario_roles();
    note("armed intervals, N = 1 and runs ended by the host");
    configure(0, ARMED, 0, 1, 2, 3, 0, 0, 0);
    configure(1, INTERVAL, 3, 4, 0, 1, 0, 0, 0);
    configure(2, PERIOD, 3, 0, 0, 1, 0, 0, 0);
    configure(3, FREQUENCY, 3, 0, 0, 1, 0, 0, 0);
    configure(4, INTERVAL, 6, 7, 0, 0, 0, 0, 0);
    configure(5, TOTAL_WINDOW, 6, 0, 8, 0, 0, 50 * SLOT, 0);
    configure(6, ARMED, 9, 10, 11, 0, 0, 0, 0);
    configure(7, INTERVAL, 3, 4, 0, 0, 0, 0, 0);
    for (int index = 0; index < 7; index++) control(index, 32'h1);

    // Stop context 7 before its start time has passed
    control(7, 32'h1);
    control(7, 32'h2);
    new_base();

    // Plan context 0, whose start 2, stops 1 3 6 and readies while armed or started are ignored
    edge_at(1, 0, 1);
    edge_at(0, 0, 2);
    edge_at(1, 0, 3);
    edge_at(2, 0, 4);
    edge_at(2, 0, 5);
    edge_at(1, 0, 6);
    edge_at(0, 0, 7, 100);
    edge_at(2, 0, 8);
    edge_at(0, 0, 9, 300);
    edge_at(1, 0, 10, 1000);
    edge_at(0, 0, 11);
    edge_at(1, 0, 12);

    // Put a stop, a ready and a start at one time, so the stop comes first and is ignored
    edge_at(0, 0, 13);
    edge_at(1, 0, 13);
    edge_at(2, 0, 13);
    edge_at(1, 0, 15, 5);
    edge_at(2, 0, 16);
    edge_at(2, 0, 17);
    edge_at(0, 0, 18, 7);
    edge_at(2, 0, 18, 500);
    edge_at(1, 0, 19, 17);
    edge_at(0, 0, 20);
    edge_at(2, 0, 20);
    edge_at(1, 0, 21);

    // Plan contexts 1 to 3 and 7
    edge_at(4, 0, 1);
    edge_at(3, 0, 2, 50);
    edge_at(3, 0, 3, 60);
    edge_at(4, 0, 4, 61);
    edge_at(3, 0, 5);
    edge_at(4, 0, 6);

    // Plan contexts 4 to 6, stopped at slots 38 and 70
    edge_at(6, 0, 2);
    edge_at(6, 0, 4);
    edge_at(6, 0, 6);
    edge_at(6, 0, 52);
    edge_at(6, 0, 80);
    edge_at(7, 0, 3, 1);
    edge_at(7, 0, 5, 2);
    edge_at(7, 0, 45);
    edge_at(8, 0, 1);
    edge_at(8, 0, 3);
    edge_at(8, 0, 51);
    edge_at(9, 0, 2);
    edge_at(9, 0, 5);
    edge_at(10, 0, 3, 9);
    edge_at(10, 0, 85);
    edge_at(11, 0, 1);
    edge_at(11, 0, 4);
    plan_sorted();

    wait_slot(38);
    control(4, 32'h2);
    wait_slot(70);
    control(5, 32'h2);
    control(6, 32'h2);
    wait_plan();
    for (int index = 0; index < 8; index++) wait_done(index);

    read_context(0);
    expect_run("armed interval", '{SLOT + 700, 2 * SLOT + 5, SLOT + 10}, 0, DONE | LIMIT);
    read_context(1);
    expect_run("interval, N = 1", '{SLOT + 1}, 0, DONE | LIMIT);
    read_context(2);
    expect_run("period, N = 1", '{SLOT + 10}, 0, DONE | LIMIT);
    read_context(3);
    expect_run("frequency, M = 0, N = 1", '{SLOT + 10}, 0, DONE | LIMIT);
    read_context(4);
    expect_run("interval ended by the host", '{SLOT + 1, SLOT + 2}, 0, DONE | HOST);
    read_context(5);
    expect_run("window ended by the host", '{3}, 0, DONE | HOST);
    read_context(6);
    expect_run("armed interval ended by the host", '{SLOT + 9}, 0, DONE | HOST);

    read_context(7);
    expect_run("stop before the start time", none, 0, DONE | HOST);
    if (snap[`HL_MSR_SNAP_START_LO] !== snap[`HL_MSR_SNAP_END_LO] ||
        snap[`HL_MSR_SNAP_START_HI] !== snap[`HL_MSR_SNAP_END_HI])
      fail("a stop before the start time did not end the run at its start time");
  endtask

  // Check results at both ends of the signed 48-bit range, and beyond
  task automatic scenario_limits();
    longint width = SLOT + 100;
    note("results at the 48-bit limit");
    configure(0, INTERVAL, 0, 1, 0, 4, 0, 0, width - RESULT_MAX);
    configure(1, TOTAL_WINDOW, 2, 0, 3, 3, 0, 3 * SLOT, RESULT_MAX);
    configure(2, INTERVAL, 0, 1, 0, 0, 0, 0, RESULT_MIN);
    configure(3, PULSE_WIDTH, 4, 0, 0, 2, 0, 0, width - RESULT_MAX);
    for (int index = 0; index < 4; index++) control(index, 32'h1);
    new_base();

    // Plan intervals of width, width + 1, width - 3, width, width + 5, width and width
    for (int pair = 0; pair < 7; pair++) begin
      longint extra [7] = '{100, 101, 97, 100, 105, 100, 100};
      edge_at(0, 0, 2 + 3 * pair);
      edge_at(1, 0, 3 + 3 * pair, extra[pair]);
    end

    // Plan windows with no, one and two starts
    edge_at(3, 0, 1);
    edge_at(3, 0, 5);
    edge_at(2, 0, 6);
    edge_at(3, 0, 9);
    edge_at(2, 0, 10);
    edge_at(2, 0, 11, 10);
    edge_at(3, 0, 13);
    edge_at(2, 0, 14);

    // Plan pulses of width
    edge_at(4, 0, 2);
    edge_at(4, 1, 3, 100);
    edge_at(4, 0, 5);
    edge_at(4, 1, 6, 100);
    edge_at(4, 0, 8);
    edge_at(4, 1, 9, 50);
    plan_sorted();

    wait_plan();
    wait_slot(30);
    control(2, 32'h2);
    for (int index = 0; index < 4; index++) wait_done(index);

    read_context(0);
    expect_run("interval at the upper limit", '{RESULT_MAX, RESULT_MAX - 3, RESULT_MAX, RESULT_MAX}, 2,
               DONE | LIMIT | OVERRANGE);
    read_context(1);
    expect_run("window counts at the lower limit", '{-RESULT_MAX, 1 - RESULT_MAX, 2 - RESULT_MAX}, 0, DONE | LIMIT);
    read_context(2);
    expect_run("every result above the limit", none, 7, DONE | HOST | OVERRANGE);
    read_context(3);
    expect_run("pulse width at the upper limit", '{RESULT_MAX, RESULT_MAX}, 0, DONE | LIMIT);
  endtask

  // Check windows longer than the reach of the low time bits, and windows closed by the host or the limit
  task automatic scenario_windows();
    longint far = 300 * SLOT;
    note("long windows and closed windows");
    configure(0, TOTAL_WINDOW, 0, 0, 1, 2, 0, far + 123, 0);
    configure(1, TOTAL_WINDOW, 2, 0, 3, 0, 0, 10 * SLOT, 0);
    configure(2, TOTAL_WINDOW, 4, 0, 5, 0, 0, far, 0);
    for (int index = 0; index < 3; index++) control(index, 32'h1);
    new_base();

    // Plan two long windows, the second ended by the limit with a trigger at its end
    edge_at(1, 0, 1);
    edge_at(0, 0, 2);
    edge_at(0, 0, 50);
    edge_at(0, 0, 150);
    edge_at(0, 0, 300);
    edge_at(0, 0, 301);
    edge_at(0, 0, 302);
    edge_at(1, 0, 305);
    edge_at(0, 0, 310);
    edge_at(1, 0, 320);
    edge_at(0, 0, 605);
    edge_at(1, 0, 605, 123);
    edge_at(0, 0, 606);

    // Plan a short window and one left open at the stop
    edge_at(3, 0, 1);
    edge_at(2, 0, 2);
    edge_at(2, 0, 5);
    edge_at(3, 0, 12);
    edge_at(2, 0, 14);
    edge_at(2, 0, 19);

    // Plan a long window stopped while still far from its end
    edge_at(5, 0, 1);
    edge_at(4, 0, 3);
    edge_at(4, 0, 30);
    plan_sorted();

    wait_slot(17);
    control(1, 32'h2);
    control(2, 32'h2);
    wait_plan();
    for (int index = 0; index < 3; index++) wait_done(index);
    read_context(0);
    expect_run("two long windows", '{5, 2}, 0, DONE | LIMIT);
    read_context(1);
    expect_run("short window open at the stop", '{2}, 0, DONE | HOST);
    read_context(2);
    expect_run("long window open at the stop", none, 0, DONE | HOST);

    // Stop a long window after it has come near its end
    unit_write_register(context_register(1, `HL_MSR_CTX_WINDOW_LO), 32'(far));
    control(1, 32'h1);
    new_base();
    edge_at(3, 0, 1);
    edge_at(2, 0, 3);
    edge_at(2, 0, 60);
    edge_at(2, 0, 290);
    plan_sorted();
    wait_slot(280);
    control(1, 32'h2);
    wait_plan();
    wait_done(1);
    read_context(1);
    expect_run("long window near its end at the stop", none, 0, DONE | HOST);

    // Open the next long window after that stop
    unit_write_register(context_register(1, `HL_MSR_CTX_COUNT_LIMIT), 32'd1);
    control(1, 32'h1);
    new_base();
    edge_at(3, 0, 1);
    edge_at(2, 0, 3);
    edge_at(2, 0, 300);
    edge_at(2, 0, 301);
    plan_sorted();
    wait_plan();
    wait_done(1);
    read_context(1);
    expect_run("long window after a stopped one", '{2}, 0, DONE | LIMIT);
  endtask

  // Reset in mid-run with an access waiting, then access in the first clock after the reset
  task automatic scenario_reset();
    longint      start;
    longint      finish;
    longint      asked;
    logic [31:0] data;
    note("soft reset in mid-run");
    configure(0, INTERVAL, 0, 1, 0, 0, 0, 0, 0);
    configure(1, PERIOD, 2, 0, 0, 2, 0, 0, 0);
    control(0, 32'h1);
    control(1, 32'h1);
    new_base();
    for (int slot = 1; slot < 60; slot += 2) begin
      edge_at(0, 0, slot);
      edge_at(1, 0, slot + 1, 33);
    end
    edge_at(2, 0, 2);
    edge_at(2, 0, 3);
    edge_at(2, 0, 4, 5);
    plan_sorted();
    wait_done(1);
    wait_slot(20);

    // Ask for a read while the reset runs
    fork
      soft_reset_pulse(start, finish);
      begin
        wait_clocks(2);
        asked = bus_clock;
        unit_read_register(context_register(1, `HL_MSR_SNAP_COUNT), data);
        if (bus_clock <= finish) fail($sformatf("read asked in clock %0d answered before the reset ended", asked));
        if (data !== 32'h0) fail($sformatf("snapshot count %0d after the soft reset", data));
      end
    join
    note($sformatf("soft reset from clock %0d to %0d, read asked in clock %0d", start, finish, asked));
    read_context(0);
    expect_cleared("running context after the reset");
    read_context(1);
    expect_cleared("finished context after the reset");
    wait_plan();

    // Read in the first clock after the reset
    soft_reset_pulse(start, finish);
    if (bus_clock != finish || clk !== 1'b0) fail("the first access after the reset is late");
    unit_read_register(context_register(0, `HL_MSR_CTX_STATUS), data);
    note($sformatf("soft reset from clock %0d to %0d, read in the first clock after it", start, finish));
    if (data !== 32'h0) fail($sformatf("status 0x%08h in the first clock after the reset", data));

    // Start a run in the first clock after the reset
    unit_write_register(context_register(0, `HL_MSR_CTX_COUNT_LIMIT), 32'd2);
    soft_reset_pulse(start, finish);
    if (bus_clock != finish || clk !== 1'b0) fail("the first access after the reset is late");
    control(0, 32'h1);
    note($sformatf("soft reset from clock %0d to %0d, start in the first clock after it", start, finish));
    new_base();
    edge_at(0, 0, 1);
    edge_at(1, 0, 2, 40);
    edge_at(0, 0, 3);
    edge_at(1, 0, 4, 41);
    edge_at(0, 0, 5);
    edge_at(1, 0, 6, 42);
    plan_sorted();
    wait_plan();
    wait_done(0);
    read_context(0);
    expect_run("start in the first clock after the reset", '{SLOT + 40, SLOT + 41}, 0, DONE | LIMIT);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out=%s", out_dir));
    void'($urandom(seed));
    bus_reset_lanes();
    foreach (lane_lag[channel]) lane_lag[channel] = $urandom % (BUS_SETTLE + 1);

    // Put the wrap of the time format in the middle of the run
    horizon_base = bus_time_t'((longint'(1) << 58) - 64'(BUS_PERIOD) * (64'd3000 + 64'($urandom % 3000)));
    log_file = $fopen({out_dir, "/msr.log"}, "w");
    if (log_file == 0) $fatal(1, "tb_hl_msr_cases: cannot write %s/msr.log", out_dir);
    bus_log = log_file;
    unit_log = log_file;
    $fdisplay(log_file, "P %0d %0d %015h", seed, CHANNELS, horizon_base);
    $display("tb_hl_msr_cases: seed %0d, lane lags %p", seed, lane_lag);

    @(negedge clk);
    wait_clocks(4);
    rst_n = 1;
    $fdisplay(log_file, "RESET %0d", bus_clock);

    scenario_roles();
    scenario_limits();
    scenario_windows();
    scenario_reset();

    wait_clocks(20);
    errors += unit_errors;
    $fdisplay(log_file, "END %0d %0d", bus_clock, errors);
    $fclose(log_file);
    $display("tb_hl_msr_cases: %0d bus events in %0d clocks", bus_events, bus_clock);
    if (errors == 0) $display("PASS tb_hl_msr_cases (directed checks; the log is checked against the model next)");
    else $fatal(1, "FAIL tb_hl_msr_cases: %0d errors", errors);
    $finish;
  end

endmodule
