// Wander unit testbench

`include "hl_defs.vh"

module tb_hl_wnd;

  localparam int CHANNELS = 16;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam int ANSWER_CLOCKS = 4;
  localparam int RESET_RISE_CLOCKS = 2;
  localparam int RESET_CLOCKS = 4;
  localparam int RUNS = 16;
  localparam logic [19:0] BASE = `HL_REG_WND_BASE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Design under test
  logic                           unit_request;
  logic                           unit_write;
  logic [19:0]                    unit_address;
  logic [31:0]                    unit_write_data;
  logic [3:0]                     unit_write_strobe;
  logic                           unit_done;
  logic [31:0]                    unit_read_data;
  logic                           unit_error;
  logic                           soft_reset;
  logic                           reset_busy;
  logic                           irq_event;
  logic [CHANNELS-1:0]            bus_valid;
  logic [CHANNELS-1:0]            bus_falling;
  logic [CHANNELS*TIME_WIDTH-1:0] bus_time;
  logic [TIME_WIDTH-1:0]          bus_horizon;
  logic [COUNT_WIDTH-1:0]         coarse_count;

  hl_wnd #(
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
    .bus_horizon      (bus_horizon),
    .coarse_count     (coarse_count)
  );

  // Run settings and log
  string  scenario = "short";
  string  stimulus = "build/test/wnd/stimulus";
  string  out_dir = "build/test/wnd/sim";
  longint timeout_clocks = 80000000;
  int     program_file;
  int     event_file;
  int     log_file;
  int     errors = 0;
  longint cycle = -1;

  logic [COUNT_WIDTH-1:0] count0;
  longint                 lag;

  function automatic void fail(string text);
    errors++;
    $error("tb_hl_wnd %s: cycle %0d: %s", scenario, cycle, text);
    if (log_file != 0) $fdisplay(log_file, "X %0d %s", cycle, text);
  endfunction

  // Count and horizon of each clock
  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n && cycle >= 0) begin
      coarse_count <= count0 + COUNT_WIDTH'(cycle);
      bus_horizon <= TIME_WIDTH'((64'(count0) + 64'(cycle)) * 64'd4096 - 64'(lag));
    end
  end

  // Run bases, set by the program once it has read WND_START
  bit                     base_known [RUNS];
  longint                 base_cycle [RUNS];
  logic [TIME_WIDTH-1:0]  base_time [RUNS];

  // Bus events: one line per event, run and clock relative to the run's start
  int     next_run = -2;
  longint next_cycle;
  int     next_channel;
  int     next_falling;
  longint next_time;
  bit     events_done = 0;
  longint events_driven = 0;

  task automatic read_event();
    int fields;
    fields = $fscanf(event_file, "%d %d %d %d %d\n", next_run, next_cycle, next_channel, next_falling, next_time);
    if (fields != 5) begin
      fail("unparsed line in the event file");
      next_run = -1;
    end
    if (next_run < 0) events_done = 1;
  endtask

  always @(negedge clk) begin
    if (rst_n && cycle >= 0) begin
      automatic logic [CHANNELS-1:0] used = '0;
      bus_valid <= '0;
      bus_falling <= '0;
      while (!events_done && next_run >= 0 && base_known[next_run] &&
             base_cycle[next_run] + next_cycle <= cycle) begin
        automatic logic [TIME_WIDTH-1:0] time_value = base_time[next_run] + TIME_WIDTH'(next_time);
        if (base_cycle[next_run] + next_cycle < cycle)
          fail($sformatf("event of run %0d at relative clock %0d is late", next_run, next_cycle));
        else if (used[next_channel])
          fail($sformatf("two events on channel %0d in one clock", next_channel));
        used[next_channel] = 1'b1;
        bus_valid[next_channel] <= 1'b1;
        bus_falling[next_channel] <= next_falling[0];
        bus_time[next_channel*TIME_WIDTH +: TIME_WIDTH] <= time_value;
        $fdisplay(log_file, "E %0d %0d %0d %h", cycle, next_channel, next_falling, time_value);
        events_driven++;
        read_event();
      end
    end
  end

  // Port monitor at the rising edge, on the values of the clock that ends there
  bit     expect_done = 0;
  longint last_done = -1;
  longint irq_count = 0;
  longint irq_cycle = -10;
  bit     busy_seen = 0;
  longint busy_fall = -1;
  longint reset_pulse = -1;
  bit     reset_pending = 0;

  always @(posedge clk) begin
    if (rst_n && cycle >= 0) begin
      if (unit_done === 1'b1 && !expect_done && last_done != cycle) fail("unit_done without a request");
      if ($isunknown(unit_done)) fail("unit_done unknown");
      if (irq_event === 1'b1) begin
        if (irq_cycle == cycle - 1) fail("irq_event high for two clocks");
        irq_count++;
        irq_cycle = cycle;
        $fdisplay(log_file, "I %0d", cycle);
      end else if ($isunknown(irq_event)) begin
        fail("irq_event unknown");
      end
      if ($isunknown(reset_busy)) fail("reset_busy unknown");
      if (reset_busy === 1'b1 && !busy_seen) begin
        busy_seen = 1;
        $fdisplay(log_file, "BR %0d", cycle);
        if (!reset_pending) fail("reset_busy without a soft reset");
        if (cycle - reset_pulse > RESET_RISE_CLOCKS) fail("reset_busy raised late");
      end
      if (reset_busy === 1'b0 && busy_seen) begin
        busy_seen = 0;
        busy_fall = cycle;
        reset_pending = 0;
        $fdisplay(log_file, "BF %0d", cycle);
        if (cycle - reset_pulse > RESET_CLOCKS + RESET_RISE_CLOCKS)
          fail($sformatf("soft reset took %0d clocks", cycle - reset_pulse));
      end
      if (reset_pending && !busy_seen && cycle - reset_pulse > RESET_RISE_CLOCKS) begin
        fail("reset_busy not raised after a soft reset");
        reset_pending = 0;
      end
    end
  end

  // Port trace for debugging, +trace=N for the first N clocks
  longint trace_clocks = 0;

  always @(posedge clk) begin
    if (rst_n && cycle >= 0 && cycle < trace_clocks)
      $display("trace %0d: request %b write %b address %05h done %b error %b data %08h busy %b",
               cycle, unit_request, unit_write, unit_address, unit_done, unit_error, unit_read_data, reset_busy);
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout_clocks) begin
      $display("FAIL tb_hl_wnd %s: watchdog after %0d clocks", scenario, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Register access through the unit port, driven and sampled at the falling edge
  task automatic access(bit write, logic [7:0] offset, logic [31:0] data, logic [3:0] strobe,
                        output logic [31:0] read_data, output logic error);
    longint issued = cycle;
    longint waited = 0;
    bit     done = 0;
    unit_request <= 1'b1;
    unit_write <= write;
    unit_address <= BASE + 20'(offset);
    unit_write_data <= data;
    unit_write_strobe <= strobe;
    expect_done = 1;
    read_data = 'x;
    error = 1'b1;
    @(negedge clk);
    unit_request <= 1'b0;
    while (!done) begin
      if (unit_done === 1'b1) begin
        done = 1;
        read_data = unit_read_data;
        error = unit_error;
        if (!write && $isunknown(read_data)) fail($sformatf("unknown read data at offset 0x%02h", offset));
        if ($isunknown(error)) fail("unknown unit_error");
        break;
      end else if (reset_pending || busy_seen || reset_busy === 1'b1) begin
        waited = 0;
      end else if (++waited > ANSWER_CLOCKS) begin
        fail($sformatf("no answer to the access at offset 0x%02h within %0d clocks", offset, ANSWER_CLOCKS));
        break;
      end
      @(negedge clk);
    end
    expect_done = 0;
    last_done = cycle;
    if (write)
      $fdisplay(log_file, "W %0d %0d %02h %08h %h %0d", issued, cycle, offset, data, strobe, error);
    else
      $fdisplay(log_file, "R %0d %0d %02h %08h %0d", issued, cycle, offset, read_data, error);
  endtask

  // Soft reset: the next access goes in the clock after the pulse, or in the first clock after the reset
  task automatic pulse_soft_reset(int mode);
    bit risen = 0;
    soft_reset <= 1'b1;
    reset_pulse = cycle;
    reset_pending = 1;
    $fdisplay(log_file, "S %0d", cycle);
    @(negedge clk);
    soft_reset <= 1'b0;
    if (mode == 0) begin
      for (int clocks = 0; clocks < 64; clocks++) begin
        if (reset_busy === 1'b1) risen = 1;
        else if (risen) break;
        @(negedge clk);
      end
      if (!risen || reset_busy !== 1'b0) fail("soft reset did not end within 64 clocks");
    end
  endtask

  // Program
  task automatic run_program();
    string       kind;
    int          fields;
    int          number;
    longint      value;
    logic [31:0] offset;
    logic [31:0] data;
    logic [31:0] strobe;
    logic [31:0] read_data;
    logic        error;
    logic [31:0] start_low;
    logic [31:0] start_high;
    forever begin
      fields = $fscanf(program_file, "%s", kind);
      if (fields != 1) begin
        fail("program ends without E");
        return;
      end
      case (kind)
        "E": return;
        "W": begin
          fields = $fscanf(program_file, "%h %h %h\n", offset, data, strobe);
          if (fields != 3) fail("unparsed W line");
          access(1, offset[7:0], data, strobe[3:0], read_data, error);
        end
        "R": begin
          fields = $fscanf(program_file, "%h\n", offset);
          if (fields != 1) fail("unparsed R line");
          access(0, offset[7:0], 0, 4'h0, read_data, error);
        end
        "C": begin
          fields = $fscanf(program_file, "%d %d\n", number, value);
          if (fields != 2 || !base_known[number]) fail("unparsed C line or unknown run");
          while (cycle < base_cycle[number] + value) @(negedge clk);
        end
        "D": begin
          fields = $fscanf(program_file, "%d\n", value);
          if (fields != 1) fail("unparsed D line");
          repeat (value) @(negedge clk);
        end
        "I": begin
          fields = $fscanf(program_file, "%d\n", value);
          if (fields != 1) fail("unparsed I line");
          begin
            longint waited = 0;
            while (irq_count == 0 && waited < value) begin
              @(negedge clk);
              waited++;
            end
            if (irq_count == 0) fail($sformatf("no snapshot interrupt within %0d clocks", value));
            irq_count = 0;
          end
        end
        "S": begin
          fields = $fscanf(program_file, "%d\n", number);
          if (fields != 1) fail("unparsed S line");
          irq_count = 0;
          pulse_soft_reset(number);
        end
        "B": begin
          fields = $fscanf(program_file, "%d\n", number);
          if (fields != 1) fail("unparsed B line");
          access(0, 8'h14, 0, 4'h0, start_low, error);
          access(0, 8'h18, 0, 4'h0, start_high, error);
          base_time[number] = TIME_WIDTH'({start_high[13:0], start_low} * 64'd4096);
          base_cycle[number] = longint'(COUNT_WIDTH'({start_high[13:0], start_low} - 46'd64 - count0));
          base_known[number] = 1;
          $fdisplay(log_file, "BASE %0d %0d %h", number, base_cycle[number], {start_high[13:0], start_low});
          if (base_cycle[number] > cycle || cycle - base_cycle[number] > 16)
            fail($sformatf("START 0x%h is not 64 past the count of the starting write", {start_high[13:0], start_low}));
        end
        default: begin
          fail($sformatf("unknown program step %s", kind));
          return;
        end
      endcase
    end
  endtask

  initial begin
    string header;
    int    fields;
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("stimulus=%s", stimulus));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("timeout=%d", timeout_clocks));
    void'($value$plusargs("trace=%d", trace_clocks));
    program_file = $fopen({stimulus, "/", scenario, ".program"}, "r");
    event_file = $fopen({stimulus, "/", scenario, ".events"}, "r");
    log_file = $fopen({out_dir, "/", scenario, ".log"}, "w");
    if (program_file == 0 || event_file == 0 || log_file == 0) $fatal(1, "cannot open the files of %s", scenario);
    fields = $fscanf(program_file, "%s %h %d\n", header, count0, lag);
    if (fields != 3 || header != "H") $fatal(1, "no header in the program of %s", scenario);
    $display("tb_hl_wnd %s: count from 0x%h, horizon %0d LSB behind", scenario, count0, lag);

    unit_request = 1'b0;
    unit_write = 1'b0;
    unit_address = '0;
    unit_write_data = '0;
    unit_write_strobe = '0;
    soft_reset = 1'b0;
    bus_valid = '0;
    bus_falling = '0;
    bus_time = '0;
    bus_horizon = '0;
    coarse_count = '0;
    foreach (base_known[run]) base_known[run] = 0;
    read_event();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    $fdisplay(log_file, "H %h %0d", count0, lag);
    run_program();
    repeat (16) @(negedge clk);
    if (!events_done) fail("the program ended before every bus event was driven");
    $display("tb_hl_wnd %s: %0d clocks, %0d bus events driven", scenario, cycle, events_driven);
    $fdisplay(log_file, "END %0d %0d", cycle, errors);
    $fclose(log_file);
    if (errors == 0) $display("PASS tb_hl_wnd %s (port checks)", scenario);
    else $display("FAIL tb_hl_wnd %s: %0d errors", scenario, errors);
    if (errors != 0) $fatal(1, "port checks failed");
    $finish;
  end

endmodule
