// Analysis unit bench

  // Clock and reset. The testbench that includes this sets CHANNELS, BENCH (its name in messages)
  // and LIMIT_CLOCKS before the include.
  logic clk = 0;
  logic rst_n = 0;

  always #1.0416 clk = !clk;

  // Unit ports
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
  logic                               idle;
  logic [CHANNELS-1:0]                bus_valid;
  logic [CHANNELS-1:0]                bus_falling;
  logic [CHANNELS*`HL_TIME_WIDTH-1:0] bus_time;
  logic [`HL_TIME_WIDTH-1:0]          bus_horizon;

  `include "hl_bus_driver.svh"
  `include "hl_unit_driver.svh"

  int     seed = 1;
  string  out_dir = ".";
  int     errors = 0;
  int     log_file = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s: %s", BENCH, text);
  endfunction

  function automatic void note(string text);
    if (log_file != 0) $fdisplay(log_file, "X %0d %s", bus_clock, text);
    $display("%s: clock %0d: %s", BENCH, bus_clock, text);
  endfunction

  task automatic wait_clocks(longint count);
    repeat (count) @(negedge clk);
  endtask

  // Log interrupt pulses and stop a hung run
  always @(negedge clk) begin
    if (rst_n && irq_event === 1'b1 && log_file != 0) $fdisplay(log_file, "I %0d", bus_clock);
    if (bus_clock > LIMIT_CLOCKS) $fatal(1, "%s: watchdog after %0d clocks", BENCH, bus_clock);
  end

  // An event on the bus holds idle low two clocks later, once the unit has
  // registered it, so the load guard sees it in every clock after the lane
  logic [1:0] bus_seen = '0;

  always @(posedge clk) bus_seen <= {bus_seen[0], rst_n && (|bus_valid)};

  always @(negedge clk) begin
    if (rst_n && bus_seen[1] && idle !== 1'b0) fail("idle high two clocks after a bus event");
  end

  // Traffic plan, fed to the bus just in time for each event's earliest arrival
  bus_event_t plan [$];
  int         lane_lag [CHANNELS];

  always @(negedge clk) begin : feed_plan
    bus_event_t item;
    while (plan.size() != 0 && plan[0].offset < horizon_offset(bus_clock + BUS_SETTLE + 2)) begin
      item = plan.pop_front();
      if (!post(item.channel, item.falling, item.offset, lane_lag[item.channel]))
        fail("bus plan breaks the lane rules");
    end
  end

  task automatic wait_plan();
    while (plan.size() != 0 || arrivals.size() != 0) @(negedge clk);
    wait_clocks(BUS_SETTLE + 4);
  endtask
