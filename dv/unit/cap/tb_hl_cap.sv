// Capture unit testbench

`timescale 1ns / 1ps

`include "hl_defs.vh"

module tb_hl_cap;

  localparam int LINES = 4;
  localparam int TAPS = 192;
  localparam int TAP_WIDTH = LINES * TAPS;
  localparam int RESET_CYCLES = 8;

  // Control word fields of a stimulus line
  localparam int WINDOW_LSB = 0;
  localparam int GUARD_LSB = 32;
  localparam int VERSION_BIT = 52;
  localparam int READY_BIT = 53;
  localparam int TOKEN_BIT = 54;
  localparam int ENABLE_BIT = 55;
  localparam int CAL_ENABLE_BIT = 56;
  localparam int CAL_FALLING_BIT = 57;
  localparam int FLUSH_BIT = 58;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 flush;
  logic [TAP_WIDTH-1:0] tap_data;
  logic                 apply_token;
  logic                 pending_enable;
  logic                 table_ready;
  logic                 active_version;
  logic [31:0]          active_window;
  logic [19:0]          active_guard;
  logic                 cal_enable;
  logic                 cal_falling;

  int errors = 0;

  always #1 clk = ~clk;

  `include "hl_cap_instance.svh"

  // Output protocol
  held_follows_first: assert property (@(posedge clk) disable iff (!rst_n || flush)
    edge_valid && edge_held |-> $past(edge_valid && !edge_held));

  miss_count_range: assert property (@(posedge clk) disable iff (!rst_n)
    miss_count != 2'd3);

  task automatic drive_idle();
    flush = 1'b0;
    tap_data = '0;
    apply_token = 1'b0;
    pending_enable = 1'b0;
    table_ready = 1'b0;
    active_version = 1'b0;
    active_window = {4{8'd192}};
    active_guard = {4{5'd8}};
    cal_enable = 1'b0;
    cal_falling = 1'b0;
  endtask

  task automatic drive(input logic [63:0] control, input logic [TAP_WIDTH-1:0] taps);
    tap_data = taps;
    active_window = control[WINDOW_LSB+:32];
    active_guard = control[GUARD_LSB+:20];
    active_version = control[VERSION_BIT];
    table_ready = control[READY_BIT];
    apply_token = control[TOKEN_BIT];
    pending_enable = control[ENABLE_BIT];
    cal_enable = control[CAL_ENABLE_BIT];
    cal_falling = control[CAL_FALLING_BIT];
    flush = control[FLUSH_BIT];
  endtask

  // Write this cycle's outputs in the model's event format
  task automatic record(input int events, input int cycle, inout logic last_busy);
    logic [31:0] hit_code;
    if ($isunknown({edge_valid, token_out, miss_count, cal_hit_valid, busy})) begin
      $fwrite(events, "X %0d control outputs unknown\n", cycle);
      $error("cycle %0d: unknown control output", cycle);
      errors++;
      return;
    end
    if (edge_valid) begin
      if ($isunknown({edge_falling, edge_held, edge_version, edge_code, edge_late, edge_source,
                      edge_missing})) begin
        $fwrite(events, "X %0d edge fields unknown\n", cycle);
        $error("cycle %0d: unknown edge field", cycle);
        errors++;
      end
      $fwrite(events, "E %0d %0d %0d %0d %08h %01h %02h %0d\n", cycle, edge_falling, edge_held,
              edge_version, edge_code, edge_late, edge_source, edge_missing);
    end
    if (token_out) $fwrite(events, "T %0d\n", cycle);
    if (busy != last_busy) $fwrite(events, "B %0d %0d\n", cycle, busy);
    last_busy = busy;
    if (miss_count != 2'd0) $fwrite(events, "M %0d %0d\n", cycle, miss_count);
    if (cal_hit_valid != 4'd0) begin
      for (int line = 0; line < LINES; line++) begin
        hit_code[8*line+:8] = cal_hit_valid[line] ? cal_hit_code[8*line+:8] : 8'd0;
      end
      if ($isunknown(hit_code)) begin
        $error("cycle %0d: unknown calibration hit code", cycle);
        errors++;
      end
      $fwrite(events, "H %0d %01h %08h\n", cycle, cal_hit_valid, hit_code);
    end
  endtask

  // Play one stimulus file from reset and record every output
  task automatic play(input string name, input string stimulus_path, input string events_path);
    int stimulus;
    int events;
    int cycle;
    int fields;
    logic last_busy;
    logic [63:0] control;
    logic [TAP_WIDTH-1:0] taps;

    stimulus = $fopen(stimulus_path, "r");
    events = $fopen(events_path, "w");
    if (stimulus == 0 || events == 0) begin
      $error("cannot open %s or %s", stimulus_path, events_path);
      errors++;
      return;
    end

    rst_n = 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    last_busy = 1'b0;
    forever begin
      @(negedge clk);
      record(events, cycle, last_busy);
      fields = $fscanf(stimulus, "%h %h\n", control, taps);
      if (fields != 2) break;
      drive(control, taps);
      cycle++;
    end

    // A drained stage holds nothing
    $fwrite(events, "END %0d %0d %0d\n", cycle, busy, active_enable);
    $fclose(stimulus);
    $fclose(events);
    $display("tb_hl_cap: %s: %0d cycles", name, cycle);
  endtask

  initial begin
    string runs_path;
    string events_folder;
    string name;
    string stimulus_path;
    int runs;
    int count;

    if (!$value$plusargs("runs=%s", runs_path)) runs_path = "build/test/cap/stimulus/runs.lst";
    if (!$value$plusargs("events=%s", events_folder)) events_folder = "build/test/cap/events";

    rst_n = 1'b0;
    drive_idle();
    runs = $fopen(runs_path, "r");
    if (runs == 0) begin
      $error("cannot open run list %s", runs_path);
      $finish;
    end

    count = 0;
    while ($fscanf(runs, "%s %s\n", name, stimulus_path) == 2) begin
      play(name, stimulus_path, {events_folder, "/", name, ".events"});
      count++;
    end
    $fclose(runs);

    if (count == 0) begin
      $error("no runs in %s", runs_path);
      errors++;
    end
    $display("tb_hl_cap: %0d runs played, %0d testbench errors", count, errors);
    $finish;
  end

endmodule
