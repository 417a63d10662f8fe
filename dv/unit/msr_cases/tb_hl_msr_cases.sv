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

  // Settings of one context, in the order of its registers
  typedef struct {
    int     mode;
    int     start;
    int     stop;
    int     ready;
    int     limit;
    int     periods;
    longint window;
    longint offset;
  } context_setup_t;

  // A rising edge a number of slots and LSB after the scenario's base
  typedef struct {
    int     channel;
    int     slot;
    longint extra;
  } slot_edge_t;

  // Plan an edge a number of slots and LSB after the scenario's base
  function automatic void edge_at(int channel, bit falling, int slot, longint extra = 0);
    plan.push_back('{channel, falling, base + SLOT * slot + extra});
  endfunction

  // Plan rising edges in the order given, which keeps the order of equal times
  function automatic void plan_edges(slot_edge_t edges [$]);
    foreach (edges[index]) edge_at(edges[index].channel, 0, edges[index].slot, edges[index].extra);
  endfunction

  function automatic void plan_interval(int start_channel, int stop_channel, int slot, longint length);
    edge_at(start_channel, 0, slot);
    edge_at(stop_channel, 0, slot, length);
  endfunction

  function automatic void plan_pulse(int channel, int slot, longint width);
    edge_at(channel, 0, slot);
    edge_at(channel, 1, slot, width);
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

  task automatic configure(int index, context_setup_t setup);
    unit_write_register(context_register(index, `HL_MSR_CTX_MODE), 32'(setup.mode));
    unit_write_register(context_register(index, `HL_MSR_CTX_START_SOURCE), 32'(setup.start));
    unit_write_register(context_register(index, `HL_MSR_CTX_STOP_SOURCE), 32'(setup.stop));
    unit_write_register(context_register(index, `HL_MSR_CTX_READY_SOURCE), 32'(setup.ready));
    unit_write_register(context_register(index, `HL_MSR_CTX_COUNT_LIMIT), 32'(setup.limit));
    unit_write_register(context_register(index, `HL_MSR_CTX_PERIODS), 32'(setup.periods));
    unit_write_register(context_register(index, `HL_MSR_CTX_WINDOW_LO), setup.window[31:0]);
    unit_write_register(context_register(index, `HL_MSR_CTX_WINDOW_HI), {16'h0, setup.window[47:32]});
    unit_write_register(context_register(index, `HL_MSR_CTX_OFFSET_LO), setup.offset[31:0]);
    unit_write_register(context_register(index, `HL_MSR_CTX_OFFSET_HI), {16'h0, setup.offset[47:32]});
  endtask

  task automatic control(int index, logic [31:0] value);
    unit_write_register(context_register(index, `HL_MSR_CTX_CONTROL), value);
  endtask

  // Configure contexts 0 upwards, then start them in the same order
  task automatic start_contexts(context_setup_t setups [$]);
    foreach (setups[index]) configure(index, setups[index]);
    foreach (setups[index]) control(index, 32'h1);
  endtask

  // Stop a context from the host once the horizon has passed a slot
  task automatic stop_at(int slot, int index);
    wait_slot(slot);
    control(index, 32'h2);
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

  task automatic wait_contexts(int count);
    for (int index = 0; index < count; index++) wait_done(index);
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
  task automatic check_cleared(int index, string what);
    read_context(index);
    for (int offset = 'h30; offset <= 'h88; offset += 4) expect_word(what, offset, 32'h0);
    $display("tb_hl_msr_cases: %s: cleared", what);
  endtask

  // Compare a context with the accepted results worked out by hand
  task automatic check_run(int index, string what, longint results [$], int overrange, logic [31:0] status);
    logic signed [71:0]  total = '0;
    logic [119:0]        squares = '0;
    logic signed [127:0] value;
    logic [127:0]        square;
    longint              minimum = RESULT_MAX;
    longint              maximum = RESULT_MIN;
    read_context(index);
    foreach (results[position]) begin
      value = results[position];
      square = value * value;
      total += value[71:0];
      squares += square[119:0];
      if (results[position] < minimum) minimum = results[position];
      if (results[position] > maximum) maximum = results[position];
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
  endtask

  // Pulse the soft reset and return in the first clock after it
  task automatic soft_reset_first_clock(output longint start, output longint finish);
    soft_reset_pulse(start, finish);
    if (bus_clock != finish || clk !== 1'b0) fail("the first access after the reset is late");
  endtask

  // Check arming, N = 1 and runs ended by the host
  task automatic scenario_roles();
    note("armed intervals, N = 1 and runs ended by the host");
    start_contexts('{'{ARMED, 0, 1, 2, 3, 0, 0, 0},
                     '{INTERVAL, 3, 4, 0, 1, 0, 0, 0},
                     '{PERIOD, 3, 0, 0, 1, 0, 0, 0},
                     '{FREQUENCY, 3, 0, 0, 1, 0, 0, 0},
                     '{INTERVAL, 6, 7, 0, 0, 0, 0, 0},
                     '{TOTAL_WINDOW, 6, 0, 8, 0, 0, 50 * SLOT, 0},
                     '{ARMED, 9, 10, 11, 0, 0, 0, 0},
                     '{INTERVAL, 3, 4, 0, 0, 0, 0, 0}});

    // Stop context 7 before its start time has passed
    control(7, 32'h2);
    new_base();

    // Plan context 0, whose start 2, stops 1 3 6 and readies while armed or started are ignored
    plan_edges('{'{1, 1, 0}, '{0, 2, 0}, '{1, 3, 0}, '{2, 4, 0}, '{2, 5, 0}, '{1, 6, 0}, '{0, 7, 100},
                 '{2, 8, 0}, '{0, 9, 300}, '{1, 10, 1000}, '{0, 11, 0}, '{1, 12, 0}});

    // Put a stop, a ready and a start at one time, so the stop comes first and is ignored
    plan_edges('{'{0, 13, 0}, '{1, 13, 0}, '{2, 13, 0}, '{1, 15, 5}, '{2, 16, 0}, '{2, 17, 0}, '{0, 18, 7},
                 '{2, 18, 500}, '{1, 19, 17}, '{0, 20, 0}, '{2, 20, 0}, '{1, 21, 0}});

    // Plan contexts 1 to 3 and 7
    plan_edges('{'{4, 1, 0}, '{3, 2, 50}, '{3, 3, 60}, '{4, 4, 61}, '{3, 5, 0}, '{4, 6, 0}});

    // Plan contexts 4 to 6, stopped at slots 38 and 70
    plan_edges('{'{6, 2, 0}, '{6, 4, 0}, '{6, 6, 0}, '{6, 52, 0}, '{6, 80, 0}, '{7, 3, 1}, '{7, 5, 2}, '{7, 45, 0},
                 '{8, 1, 0}, '{8, 3, 0}, '{8, 51, 0}, '{9, 2, 0}, '{9, 5, 0}, '{10, 3, 9}, '{10, 85, 0},
                 '{11, 1, 0}, '{11, 4, 0}});
    plan_sorted();

    stop_at(38, 4);
    stop_at(70, 5);
    stop_at(70, 6);
    wait_plan();
    wait_contexts(8);

    check_run(0, "armed interval", '{SLOT + 700, 2 * SLOT + 5, SLOT + 10}, 0, DONE | LIMIT);
    check_run(1, "interval, N = 1", '{SLOT + 1}, 0, DONE | LIMIT);
    check_run(2, "period, N = 1", '{SLOT + 10}, 0, DONE | LIMIT);
    check_run(3, "frequency, M = 0, N = 1", '{SLOT + 10}, 0, DONE | LIMIT);
    check_run(4, "interval ended by the host", '{SLOT + 1, SLOT + 2}, 0, DONE | HOST);
    check_run(5, "window ended by the host", '{3}, 0, DONE | HOST);
    check_run(6, "armed interval ended by the host", '{SLOT + 9}, 0, DONE | HOST);

    check_run(7, "stop before the start time", none, 0, DONE | HOST);
    if (snap[`HL_MSR_SNAP_START_LO] !== snap[`HL_MSR_SNAP_END_LO] ||
        snap[`HL_MSR_SNAP_START_HI] !== snap[`HL_MSR_SNAP_END_HI])
      fail("a stop before the start time did not end the run at its start time");
  endtask

  // Check results at both ends of the signed 48-bit range, and beyond
  task automatic scenario_limits();
    longint width = SLOT + 100;
    note("results at the 48-bit limit");
    start_contexts('{'{INTERVAL, 0, 1, 0, 4, 0, 0, width - RESULT_MAX},
                     '{TOTAL_WINDOW, 2, 0, 3, 3, 0, 3 * SLOT, RESULT_MAX},
                     '{INTERVAL, 0, 1, 0, 0, 0, 0, RESULT_MIN},
                     '{PULSE_WIDTH, 4, 0, 0, 2, 0, 0, width - RESULT_MAX}});
    new_base();

    // Plan intervals of width, width + 1, width - 3, width, width + 5, width and width
    for (int pair = 0; pair < 7; pair++) begin
      longint change [7] = '{0, 1, -3, 0, 5, 0, 0};
      plan_interval(0, 1, 2 + 3 * pair, width + change[pair]);
    end

    // Plan windows with no, one and two starts
    plan_edges('{'{3, 1, 0}, '{3, 5, 0}, '{2, 6, 0}, '{3, 9, 0}, '{2, 10, 0}, '{2, 11, 10}, '{3, 13, 0},
                 '{2, 14, 0}});

    // Plan pulses of width
    plan_pulse(4, 2, width);
    plan_pulse(4, 5, width);
    plan_pulse(4, 8, SLOT + 50);
    plan_sorted();

    wait_plan();
    stop_at(30, 2);
    wait_contexts(4);

    check_run(0, "interval at the upper limit", '{RESULT_MAX, RESULT_MAX - 3, RESULT_MAX, RESULT_MAX}, 2,
              DONE | LIMIT | OVERRANGE);
    check_run(1, "window counts at the lower limit", '{-RESULT_MAX, 1 - RESULT_MAX, 2 - RESULT_MAX}, 0, DONE | LIMIT);
    check_run(2, "every result above the limit", none, 7, DONE | HOST | OVERRANGE);
    check_run(3, "pulse width at the upper limit", '{RESULT_MAX, RESULT_MAX}, 0, DONE | LIMIT);
  endtask

  // Check windows longer than the reach of the low time bits, and windows closed by the host or the limit
  task automatic scenario_windows();
    longint far = 300 * SLOT;
    note("long windows and closed windows");
    start_contexts('{'{TOTAL_WINDOW, 0, 0, 1, 2, 0, far + 123, 0},
                     '{TOTAL_WINDOW, 2, 0, 3, 0, 0, 10 * SLOT, 0},
                     '{TOTAL_WINDOW, 4, 0, 5, 0, 0, far, 0}});
    new_base();

    // Plan two long windows, the second ended by the limit with a trigger at its end
    plan_edges('{'{1, 1, 0}, '{0, 2, 0}, '{0, 50, 0}, '{0, 150, 0}, '{0, 300, 0}, '{0, 301, 0}, '{0, 302, 0},
                 '{1, 305, 0}, '{0, 310, 0}, '{1, 320, 0}, '{0, 605, 0}, '{1, 605, 123}, '{0, 606, 0}});

    // Plan a short window and one left open at the stop
    plan_edges('{'{3, 1, 0}, '{2, 2, 0}, '{2, 5, 0}, '{3, 12, 0}, '{2, 14, 0}, '{2, 19, 0}});

    // Plan a long window stopped while still far from its end
    plan_edges('{'{5, 1, 0}, '{4, 3, 0}, '{4, 30, 0}});
    plan_sorted();

    stop_at(17, 1);
    stop_at(17, 2);
    wait_plan();
    wait_contexts(3);
    check_run(0, "two long windows", '{5, 2}, 0, DONE | LIMIT);
    check_run(1, "short window open at the stop", '{2}, 0, DONE | HOST);
    check_run(2, "long window open at the stop", none, 0, DONE | HOST);

    // Stop a long window after it has come near its end
    unit_write_register(context_register(1, `HL_MSR_CTX_WINDOW_LO), 32'(far));
    control(1, 32'h1);
    new_base();
    plan_edges('{'{3, 1, 0}, '{2, 3, 0}, '{2, 60, 0}, '{2, 290, 0}});
    plan_sorted();
    stop_at(280, 1);
    wait_plan();
    wait_done(1);
    check_run(1, "long window near its end at the stop", none, 0, DONE | HOST);

    // Open the next long window after that stop
    unit_write_register(context_register(1, `HL_MSR_CTX_COUNT_LIMIT), 32'd1);
    control(1, 32'h1);
    new_base();
    plan_edges('{'{3, 1, 0}, '{2, 3, 0}, '{2, 300, 0}, '{2, 301, 0}});
    plan_sorted();
    wait_plan();
    wait_done(1);
    check_run(1, "long window after a stopped one", '{2}, 0, DONE | LIMIT);
  endtask

  // Reset in mid-run with an access waiting, then access in the first clock after the reset
  task automatic scenario_reset();
    longint      start;
    longint      finish;
    longint      asked;
    logic [31:0] data;
    note("soft reset in mid-run");
    start_contexts('{'{INTERVAL, 0, 1, 0, 0, 0, 0, 0},
                     '{PERIOD, 2, 0, 0, 2, 0, 0, 0}});
    new_base();
    for (int slot = 1; slot < 60; slot += 2) plan_interval(0, 1, slot, SLOT + 33);
    plan_edges('{'{2, 2, 0}, '{2, 3, 0}, '{2, 4, 5}});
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
    check_cleared(0, "running context after the reset");
    check_cleared(1, "finished context after the reset");
    wait_plan();

    // Read in the first clock after the reset
    soft_reset_first_clock(start, finish);
    unit_read_register(context_register(0, `HL_MSR_CTX_STATUS), data);
    note($sformatf("soft reset from clock %0d to %0d, read in the first clock after it", start, finish));
    if (data !== 32'h0) fail($sformatf("status 0x%08h in the first clock after the reset", data));

    // Start a run in the first clock after the reset
    unit_write_register(context_register(0, `HL_MSR_CTX_COUNT_LIMIT), 32'd2);
    soft_reset_first_clock(start, finish);
    control(0, 32'h1);
    note($sformatf("soft reset from clock %0d to %0d, start in the first clock after it", start, finish));
    new_base();
    for (int run = 0; run < 3; run++) plan_interval(0, 1, 1 + 2 * run, SLOT + 40 + run);
    plan_sorted();
    wait_plan();
    wait_done(0);
    check_run(0, "start in the first clock after the reset", '{SLOT + 40, SLOT + 41}, 0, DONE | LIMIT);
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
