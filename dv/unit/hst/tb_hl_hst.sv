// Histogram and coincidence unit testbench

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_hst #(
  parameter int CHANNELS = 16,
  parameter int HST_BANKS = 4,
  parameter int BINS = 256
);

  localparam logic [19:0] BANK_BASE = `HL_REG_HST_BASE;
  localparam logic [19:0] COINCIDENCE_BASE = 20'h02800;
  localparam logic [19:0] BIN_BASE = `HL_REG_BIN_BASE;
  localparam longint      LIMIT_CLOCKS = 4000000;
  localparam string       BENCH = "tb_hl_hst";

  // Bank registers
  localparam logic [7:0] HB_CTRL = 8'h00;
  localparam logic [7:0] HB_STOP_MASK = 8'h04;
  localparam logic [7:0] HB_OFFSET = 8'h08;
  localparam logic [7:0] HB_COMMAND = 8'h0C;
  localparam logic [7:0] HB_STATUS = 8'h10;
  localparam logic [7:0] HB_OPEN = 8'h18;
  localparam logic [7:0] HB_CLOSE = 8'h20;
  localparam logic [7:0] HB_HITS = 8'h28;
  localparam logic [7:0] HB_NO_START = 8'h50;

  // Coincidence registers
  localparam logic [19:0] CO_CTRL = 20'h02800;
  localparam logic [19:0] CO_WINDOW = 20'h02804;
  localparam logic [19:0] CO_COMMAND = 20'h02808;
  localparam logic [19:0] CO_STATUS = 20'h0280C;
  localparam logic [19:0] CO_OPEN = 20'h02810;
  localparam logic [19:0] CO_CLOSE = 20'h02818;
  localparam logic [19:0] CO_LOST = 20'h02820;
  localparam logic [19:0] CO_MASK = 20'h02880;
  localparam logic [19:0] CO_COUNT = 20'h02900;

  `include "hl_analysis_bench.svh"

  hl_hst #(
    .CHANNELS (CHANNELS),
    .HST_BANKS(HST_BANKS),
    .BINS     (BINS)
  ) u_dut (.*);

  // Register helpers
  function automatic logic [19:0] bank_register(int bank, logic [7:0] offset);
    return BANK_BASE + 20'h100 * 20'(bank) + 20'(offset);
  endfunction

  function automatic logic [19:0] bin_address(int bank, int index);
    return BIN_BASE + 20'h10000 * 20'(bank) + 20'(4 * index);
  endfunction

  task automatic write_register(logic [19:0] address, logic [31:0] data, bit expect_error = 0);
    unit_write_register(address, data, expect_error);
  endtask

  task automatic read_register(logic [19:0] address, output logic [31:0] data, input bit expect_error = 0);
    unit_read_register(address, data, expect_error);
  endtask

  task automatic read_wide(logic [19:0] address);
    logic [31:0] data;
    read_register(address, data);
    read_register(address + 20'h4, data);
  endtask

  // Traffic plan
  function automatic void plan_event(int channel, bit falling, longint offset);
    plan.push_back('{channel, falling, offset});
  endfunction

  function automatic void plan_sort();
    plan.sort() with (item.offset);
  endfunction

  // Earliest time a new plan may use
  function automatic longint plan_start();
    return horizon_offset(bus_clock + BUS_SETTLE + 8);
  endfunction

  function automatic void set_lags(int mode);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      case (mode)
        0: lane_lag[channel] = 0;
        1: lane_lag[channel] = BUS_SETTLE;
        2: lane_lag[channel] = (channel % 2) ? BUS_SETTLE : 0;
        default: lane_lag[channel] = $urandom % (BUS_SETTLE + 1);
      endcase
    end
  endfunction

  // Bank control word
  function automatic logic [31:0] bank_control(bit run, bit start_falling, bit stop_rising, bit stop_falling,
                                               int start_channel, int shift);
    return {18'h0, 6'(shift), 4'(start_channel), stop_falling, stop_rising, start_falling, run};
  endfunction

  task automatic wait_bank_idle(int bank);
    logic [31:0] status;
    int          polls = 0;
    if (bank >= HST_BANKS) return;
    do begin
      read_register(bank_register(bank, HB_STATUS), status);
      polls++;
    end while (status[2:0] != 3'b000 && polls < 20000);
    if (status[2:0] != 3'b000) fail($sformatf("bank %0d not idle after %0d status reads", bank, polls));
  endtask

  task automatic wait_counters_idle();
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(CO_STATUS, status);
      polls++;
    end while (status[1:0] != 2'b00 && polls < 20000);
    if (status[1:0] != 2'b00) fail("coincidence counters not idle");
  endtask

  task automatic clear_bank(int bank);
    write_register(bank_register(bank, HB_COMMAND), 32'h1);
    wait_bank_idle(bank);
  endtask

  // Every counter of a bank, then its bins
  task automatic read_bank(int bank, bit with_bins = 1);
    logic [31:0] data;
    if (bank >= HST_BANKS) return;
    read_register(bank_register(bank, HB_CTRL), data);
    read_register(bank_register(bank, HB_STATUS), data);
    for (int offset = 'h18; offset <= 'h50; offset += 8) read_wide(bank_register(bank, 8'(offset)));
    if (with_bins)
      for (int index = 0; index < BINS; index++) read_register(bin_address(bank, index), data);
  endtask

  task automatic read_counters();
    logic [31:0] data;
    read_register(CO_STATUS, data);
    read_wide(CO_OPEN);
    read_wide(CO_CLOSE);
    read_wide(CO_LOST);
    for (int counter = 0; counter < 16; counter++) read_wide(CO_COUNT + 20'(8 * counter));
  endtask

  `include "tb_hl_hst_cases.svh"

  initial begin
    longint base;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out=%s", out_dir));
    void'($urandom(seed));
    bus_reset_lanes();
    set_lags(0);

    // Start the horizon close to the wrap of the time format
    base = longint'(1) << 58;
    base = base - 64'(BUS_PERIOD) * (64'd11500 + 64'($urandom % 4000)) + 1;
    horizon_base = bus_time_t'(base);
    log_file = $fopen({out_dir, "/hst.log"}, "w");
    if (log_file == 0) $fatal(1, "tb_hl_hst: cannot write %s/hst.log", out_dir);
    bus_log = log_file;
    unit_log = log_file;
    $fdisplay(log_file, "P %0d %0d %0d %0d %015h", seed, CHANNELS, HST_BANKS, BINS, horizon_base);
    $display("tb_hl_hst: seed %0d, %0d banks of %0d bins, horizon wraps near clock %0d", seed, HST_BANKS, BINS,
             ((longint'(1) << 58) - base) / BUS_PERIOD);

    run_cases();

    wait_clocks(20);
    errors += unit_errors;
    $fdisplay(log_file, "END %0d %0d", bus_clock, errors);
    $fclose(log_file);
    $display("tb_hl_hst: %0d bus events in %0d clocks", bus_events, bus_clock);
    if (errors == 0) $display("PASS tb_hl_hst (testbench checks; the log is checked against the model next)");
    else $fatal(1, "FAIL tb_hl_hst: %0d errors", errors);
    $finish;
  end

endmodule
