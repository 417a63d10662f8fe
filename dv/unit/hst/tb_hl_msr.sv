// Measurement unit testbench on the analysis bus

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_msr #(
  parameter int CHANNELS = 16
);

  localparam longint LIMIT_CLOCKS = 2000000;
  localparam string  BENCH = "tb_hl_msr";
  localparam longint RESULT_TOP = (longint'(1) << 47) - 1;

  `include "hl_analysis_bench.svh"

  hl_msr #(
    .CHANNELS(CHANNELS)
  ) u_dut (.*);

  bit     channel_level [CHANNELS];
  longint channel_last [CHANNELS];

  function automatic logic [19:0] context_register(int index, int offset);
    return `HL_REG_MSR_BASE + 20'h100 * 20'(index) + 20'(offset);
  endfunction

  // Edges of every channel at up to the capture limit: one per clock on the lane, each polarity at most
  // once in three clocks, and now and then both edges of one sample
  function automatic void plan_traffic(longint first, longint last, int density);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      longint offset = first + $urandom % 8192;
      longint previous_gap = 3 * BUS_PERIOD;
      if (offset <= channel_last[channel] + 3 * BUS_PERIOD) offset = channel_last[channel] + 3 * BUS_PERIOD;
      while (offset < last) begin
        longint gap;
        plan.push_back('{channel, channel_level[channel], offset});
        channel_level[channel] = !channel_level[channel];
        channel_last[channel] = offset;
        if (lane_lag[channel] < BUS_SETTLE && $urandom % 16 == 0) gap = 300 + $urandom % 3000;
        else gap = BUS_PERIOD + $urandom % (density * BUS_PERIOD);
        if (gap + previous_gap < 3 * BUS_PERIOD) gap = 3 * BUS_PERIOD - previous_gap;
        offset += gap;
        previous_gap = gap;
      end
    end
    plan.sort() with (item.offset);
  endfunction

  task automatic configure(int index, int mode, int round, bit sparse);
    int     start = $urandom % 6;
    int     stop = ($urandom % 3 == 0) ? start : $urandom % 6;
    int     ready = ($urandom % 4 == 0) ? start : $urandom % 6;
    int     limits [6] = '{1, 2, 7, 40, 0, 300};
    longint window = (mode == 6) ? longint'($urandom % (40 * BUS_PERIOD)) : longint'($urandom);
    longint offset = 0;
    case ($urandom % 6)
      0: offset = RESULT_TOP - 10 - $urandom % 40000;
      1: offset = 2 - RESULT_TOP + $urandom % 3;
      2: offset = -RESULT_TOP + 30000 + $urandom % 20000;
      3: offset = longint'($urandom % 40000) - 20000;
      default: offset = 0;
    endcase
    // Windows and intervals far longer than the horizon's reach
    if (sparse) window = longint'($urandom % (1 << 24)) + (longint'(1) << 21);
    unit_write_register(context_register(index, 'h04), 32'(mode));
    unit_write_register(context_register(index, 'h08), 32'(start) | (32'($urandom % 2) << 8));
    unit_write_register(context_register(index, 'h0C), 32'(stop) | (32'($urandom % 2) << 8));
    unit_write_register(context_register(index, 'h10), 32'(ready) | (32'($urandom % 2) << 8));
    unit_write_register(context_register(index, 'h14), 32'(limits[$urandom % 6]));
    unit_write_register(context_register(index, 'h18), 32'($urandom % 6));
    unit_write_register(context_register(index, 'h1C), window[31:0]);
    unit_write_register(context_register(index, 'h20), {16'h0, window[47:32]});
    unit_write_register(context_register(index, 'h24), offset[31:0]);
    unit_write_register(context_register(index, 'h28), {16'h0, offset[47:32]});
  endtask

  task automatic read_context(int index);
    logic [31:0] data;
    $fdisplay(log_file, "M %0d %0d", bus_clock, index);
    for (int offset = 'h04; offset <= 'h88; offset += 4)
      if (offset != 'h2C) unit_read_register(context_register(index, offset), data);
  endtask

  task automatic wait_done(int index);
    logic [31:0] status;
    int          polls = 0;
    do begin
      unit_read_register(context_register(index, 'h30), status);
      polls++;
    end while (!status[1] && polls < 200);
    if (!status[1]) fail($sformatf("context %0d not done", index));
  endtask

  task automatic round(int number, bit with_reset, bit sparse);
    longint first;
    longint start;
    longint finish;
    logic [31:0] data;
    note($sformatf("round %0d%s", number, sparse ? ", sparse edges" : ""));
    for (int channel = 0; channel < CHANNELS; channel++) lane_lag[channel] = $urandom % (BUS_SETTLE + 1);
    for (int index = 0; index < 8; index++) configure(index, (index + number) % 8, number, sparse);
    unit_write_register(context_register(1, 'h14), 32'h0);

    // Both command bits start a context that is not running and stop one that is
    for (int index = 0; index < 8; index++) unit_write_register(context_register(index, 'h00), index == 0 ? 32'h3 : 32'h1);
    first = horizon_offset(bus_clock + 10);
    if (sparse) plan_traffic(first, first + BUS_PERIOD * 12000, 1500);
    else plan_traffic(first, first + BUS_PERIOD * (600 + $urandom % 600), 1 + number % 4);

    // Writes that must be ignored while the runs go on
    unit_write_register(context_register(3, 'h00), 32'h1);
    unit_write_register(context_register(4, 'h04), 32'h3);
    wait_clocks(150);
    unit_write_register(context_register(1, 'h00), 32'h3);
    if (with_reset) begin
      wait_clocks(300);
      soft_reset_pulse(start, finish);
      unit_read_register(context_register(0, 'h30), data);
      note($sformatf("soft reset from clock %0d to %0d", start, finish));
      for (int index = 0; index < 8; index++) read_context(index);
      for (int index = 0; index < 8; index++) unit_write_register(context_register(index, 'h00), 32'h1);
    end
    wait_plan();
    for (int index = 0; index < 8; index++) unit_write_register(context_register(index, 'h00), 32'h2);
    for (int index = 0; index < 8; index++) wait_done(index);
    for (int index = 0; index < 8; index++) read_context(index);
    unit_write_register(context_register(5, 'h00), 32'h2);
  endtask

  // A setting read and written a few clocks either side of the soft reset, and as it ends. The setting is
  // kept by the reset, so every read returns the last value written.
  task automatic access_near_reset();
    logic [19:0] address = context_register(4, 'h1C);
    logic [31:0] value = 32'h5A5A_0000;
    logic [31:0] data;
    bit          error;
    longint      start;
    longint      finish;
    int          leads [$];
    note("accesses next to the soft reset");
    unit_write_register(address, value);
    soft_reset_pulse(start, finish);
    reset_leads(finish - start, leads);
    foreach (leads[index]) begin
      unit_access_near_reset(0, address, '0, leads[index], data, error);
      if (error || data !== value)
        fail($sformatf("read %0d clocks ahead of the soft reset: 0x%08h, error %0d, expected 0x%08h", leads[index],
                       data, error, value));
      value = value + 32'h1_0001;
      unit_access_near_reset(1, address, value, leads[index], data, error);
      unit_read_register(address, data);
      if (error || data !== value)
        fail($sformatf("write %0d clocks ahead of the soft reset: read back 0x%08h, expected 0x%08h", leads[index],
                       data, value));
    end
    note($sformatf("%0d request clocks around a soft reset of %0d clocks", leads.size(), finish - start));
  endtask

  initial begin
    longint base;
    longint start;
    longint finish;
    logic [31:0] data;
    int rounds;
    rounds = 16;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    bus_reset_lanes();
    foreach (channel_level[channel]) channel_level[channel] = 0;
    foreach (channel_last[channel]) channel_last[channel] = 0;
    foreach (lane_lag[channel]) lane_lag[channel] = 0;
    base = (longint'(1) << 58) - 64'(BUS_PERIOD) * (64'd6000 + 64'($urandom % 4000)) + 1;
    horizon_base = bus_time_t'(base);
    log_file = $fopen({out_dir, "/msr.log"}, "w");
    if (log_file == 0) $fatal(1, "tb_hl_msr: cannot write %s/msr.log", out_dir);
    bus_log = log_file;
    unit_log = log_file;
    $fdisplay(log_file, "P %0d %0d %015h", seed, CHANNELS, horizon_base);
    $display("tb_hl_msr: seed %0d, %0d rounds, horizon wraps near clock %0d", seed, rounds,
             ((longint'(1) << 58) - base) / BUS_PERIOD);

    @(negedge clk);
    wait_clocks(4);
    rst_n = 1;
    $fdisplay(log_file, "RESET %0d", bus_clock);

    // Reset values, read-back and unmapped offsets
    note("registers");
    for (int index = 0; index < 8; index++) read_context(index);
    unit_write_register(context_register(2, 'h28), 32'h0000_8001);
    unit_read_register(context_register(2, 'h28), data);
    unit_write_register(context_register(2, 'h14), 32'hFFFF_FFFF);
    unit_read_register(context_register(2, 'h14), data);
    unit_write_register(context_register(2, 'h34), 32'hFFFF_FFFF);
    unit_read_register(context_register(2, 'h2C), data, 1);
    unit_read_register(context_register(2, 'h8C), data, 1);
    unit_read_register(context_register(7, 'hFC), data, 1);
    unit_write_register(context_register(1, 'h90), 32'h1, 1);
    access_near_reset();

    for (int number = 0; number < rounds; number++) round(number, number == 5, number % 8 == 7);

    wait_clocks(20);
    errors += unit_errors;
    $fdisplay(log_file, "END %0d %0d", bus_clock, errors);
    $fclose(log_file);
    $display("tb_hl_msr: %0d bus events in %0d clocks", bus_events, bus_clock);
    if (errors == 0) $display("PASS tb_hl_msr (testbench checks; the log is checked against the model next)");
    else $fatal(1, "FAIL tb_hl_msr: %0d errors", errors);
    $finish;
  end

endmodule
