// Calibration unit testbench

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_cdt;

  parameter int CHANNELS = 16;
  // Clocks from a tag's capture cycle to cal_tag_* (sample k + 17 is the filter stage)
  parameter int TAG_LATENCY = 17;

  localparam int LINES = 4;
  localparam int CAP_LATENCY = `HL_CAP_LATENCY;
  localparam int HISTORY = 64;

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
  localparam logic [19:0] CAL_CLOSE_COUNT = 20'h00838;
  localparam logic [19:0] CAL_CLOSE_MASK = 20'h0083C;
  localparam logic [19:0] CAL_PROPOSED = 20'h00840;

  localparam logic [31:0] CMD_START = 32'h1;
  localparam logic [31:0] CMD_ABORT = 32'h2;
  localparam logic [31:0] CMD_OFFSET_START = 32'h4;
  localparam logic [31:0] CMD_LOAD_OFFSETS = 32'h8;

  localparam int PATTERN_NONE = 0;
  localparam int PATTERN_RANDOM = 1;
  localparam int PATTERN_FIXED = 2;
  localparam int PATTERN_SINGLE = 3;

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;

  always #1.0417 clk = !clk;

  // Unit under test
  hl_cdt_ports #(
    .CHANNELS(CHANNELS)
  ) cdt ();

  hl_cdt_harness #(
    .CHANNELS(CHANNELS)
  ) u_harness (
    .clk  (clk),
    .rst_n(rst_n),
    .cdt  (cdt)
  );

  // Run settings
  int          seed = 1;
  string       log_path = "build/test/cdt/cdt.log";
  int          log_file = 0;
  int          errors = 0;
  bit          long_run = 0;
  longint      timeout_clocks = 4000000;
  longint      cycle = 0;
  longint unsigned hash_key;

  function automatic void fail(string text);
    errors++;
    $error("tb_hl_cdt: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void log_line(string text);
    $fdisplay(log_file, "%s", text);
  endfunction

  // Hit patterns per channel and line, the same hash as the checker's
  int pattern_mode [CHANNELS][LINES];
  int pattern_a [CHANNELS][LINES];
  int pattern_b [CHANNELS][LINES];

  function automatic longint unsigned mix(longint unsigned value);
    value ^= value >> 30;
    value *= 64'hBF58_476D_1CE4_E5B9;
    value ^= value >> 27;
    value *= 64'h94D0_49BB_1331_11EB;
    value ^= value >> 31;
    return value;
  endfunction

  function automatic int hit_code(int channel, int line, longint sample);
    longint unsigned draw;
    int code;
    case (pattern_mode[channel][line])
      PATTERN_RANDOM: begin
        draw = mix(hash_key ^ (longint'(sample) << 8) ^ longint'(channel * LINES + line));
        if ((draw & 64'hFF) >= longint'(pattern_a[channel][line])) return -1;
        code = int'((draw >> 8) % longint'(pattern_b[channel][line])) + int'((draw >> 32) % longint'(pattern_b[channel][line]));
        return (code > 190) ? 190 : code;
      end
      PATTERN_FIXED: return pattern_a[channel][line];
      PATTERN_SINGLE: return (sample == longint'(pattern_a[channel][line])) ? pattern_b[channel][line] : -1;
      default: return -1;
    endcase
  endfunction

  function automatic void set_pattern(int channel, int line, int mode, int a, int b);
    pattern_mode[channel][line] = mode;
    pattern_a[channel][line] = a;
    pattern_b[channel][line] = b;
    log_line($sformatf("PAT %0d %0d %0d %0d %0d %0d", cycle, channel, line, mode, a, b));
  endfunction

  // Signed 16-bit field of a packed offset bus
  function automatic int offset_of(logic [CHANNELS*16-1:0] bus, int channel);
    logic signed [15:0] value;
    value = bus[channel * 16 +: 16];
    return int'(value);
  endfunction

  // Enable and select history, indexed by cycle modulo HISTORY
  logic [CHANNELS-1:0] enable_history [HISTORY];
  logic [CHANNELS-1:0] select_history [HISTORY];

  // Offset run tags waiting for their cycle
  typedef struct {
    int          channel;
    longint      capture;
    bit          falling;
    logic [57:0] time_value;
  } tag_t;

  tag_t tag_queue [$];

  // Channel side: versions, freed-version busy time and write stalls
  int  busy_left [CHANNELS];
  bit  version [CHANNELS];
  int  ready_percent = 75;

  // Drive the channel side for this cycle at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      automatic logic [CHANNELS*LINES-1:0] valid = '0;
      automatic logic [CHANNELS*LINES*`HL_CODE_WIDTH-1:0] codes = '0;
      automatic longint sample = cycle - CAP_LATENCY;
      automatic logic [CHANNELS-1:0] tags = '0;
      automatic logic [CHANNELS-1:0] tag_edges = '0;
      automatic logic [CHANNELS*`HL_TIME_WIDTH-1:0] tag_times = '0;

      // Calibration hits of the sample seven clocks back
      if (sample >= 0) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (!enable_history[sample % HISTORY][channel]) continue;
          for (int line = 0; line < LINES; line++) begin
            automatic int code = hit_code(channel, line, sample);
            if (code < 0) continue;
            valid[channel * LINES + line] = 1'b1;
            codes[(channel * LINES + line) * 8 +: 8] = 8'(code);
          end
        end
      end
      cdt.cal_hit_valid <= valid;
      cdt.cal_hit_code <= codes;

      // Tags whose channel was on the source within five cycles of capture
      while (tag_queue.size() > 0 && tag_queue[0].capture + TAG_LATENCY <= cycle) begin
        automatic tag_t item = tag_queue.pop_front();
        automatic bit selected = 0;
        if (item.capture + TAG_LATENCY < cycle) continue;
        for (longint back = item.capture - 5; back <= item.capture; back++)
          if (back >= 0 && select_history[back % HISTORY][item.channel]) selected = 1;
        if (!selected || tags[item.channel]) continue;
        tags[item.channel] = 1'b1;
        tag_edges[item.channel] = item.falling;
        tag_times[item.channel * 58 +: 58] = item.time_value;
        log_line($sformatf("TAG %0d %0d %0d %0d %0d", cycle, item.channel, item.capture, item.falling,
                           item.time_value));
      end
      cdt.cal_tag_valid <= tags;
      cdt.cal_tag_falling <= tag_edges;
      cdt.cal_tag_time <= tag_times;

      // Freed version in use for a while after each swap
      for (int channel = 0; channel < CHANNELS; channel++) begin
        automatic bit ready = (busy_left[channel] == 0) && (($urandom % 100) < ready_percent);
        cdt.table_write_ready[channel] <= ready;
        cdt.table_busy[channel] <= (busy_left[channel] != 0);
        cdt.active_version[channel] <= version[channel];
      end
    end else begin
      cdt.cal_hit_valid <= '0;
      cdt.cal_hit_code <= '0;
      cdt.cal_tag_valid <= '0;
      cdt.cal_tag_falling <= '0;
      cdt.cal_tag_time <= '0;
      cdt.table_write_ready <= '0;
      cdt.table_busy <= '0;
      cdt.active_version <= '0;
    end
  end

  // Monitor: every output after the inputs of the cycle have settled
  logic [CHANNELS-1:0] last_enable = '0;
  logic [CHANNELS-1:0] last_select = '0;
  logic [CHANNELS-1:0] last_source = '0;
  logic [CHANNELS-1:0] last_host_select = '0;
  logic [CHANNELS-1:0] last_channel_enabled = '0;
  logic                last_falling = 0;
  logic                last_reset_busy = 0;
  logic [CHANNELS*`HL_OFFSET_WIDTH-1:0] last_offsets = '0;
  bit                  host_taken = 0;
  bit                  response_seen = 0;
  logic [31:0]         response_data;
  bit                  response_error;
  longint              swaps_seen = 0;
  longint              done_events = 0;
  longint              timeout_events = 0;
  longint              error_events = 0;
  longint              port_writes = 0;
  longint              enable_rises = 0;
  longint              response_cycle = 0;
  longint              busy_fall_cycle = 0;

  always @(negedge clk) begin
    #0.2;
    if (rst_n) begin
      if ($isunknown({cdt.unit_done, cdt.reset_busy, cdt.done_event, cdt.timeout_event, cdt.cal_enable, cdt.cal_falling, cdt.cal_select,
                      cdt.cal_source, cdt.host_table_write_ready, cdt.table_write_valid, cdt.window_write_valid, cdt.table_swap,
                      cdt.offset_load}))
        fail("unknown control output");

      enable_history[cycle % HISTORY] = cdt.cal_enable;
      select_history[cycle % HISTORY] = cdt.cal_select;
      if (cdt.cal_enable != last_enable) log_line($sformatf("EN %0d %h", cycle, cdt.cal_enable));
      if ((cdt.cal_enable & ~last_enable) != '0) enable_rises++;
      if (cdt.cal_select != last_select) log_line($sformatf("SEL %0d %h", cycle, cdt.cal_select));
      if (cdt.cal_source != last_source) log_line($sformatf("SRC %0d %h", cycle, cdt.cal_source));
      if (cdt.cal_falling != last_falling) log_line($sformatf("FA %0d %0d", cycle, cdt.cal_falling));
      if (cdt.host_cal_select != last_host_select) log_line($sformatf("HSEL %0d %h", cycle, cdt.host_cal_select));
      if (cdt.channel_enabled != last_channel_enabled) log_line($sformatf("CHEN %0d %h", cycle, cdt.channel_enabled));
      if (cdt.reset_busy != last_reset_busy) log_line($sformatf("RB %0d %0d", cycle, cdt.reset_busy));
      if (last_reset_busy && !cdt.reset_busy) busy_fall_cycle = cycle;
      if (cdt.active_offset != last_offsets)
        for (int channel = 0; channel < CHANNELS; channel++)
          log_line($sformatf("OFS %0d %0d %0d", cycle, channel, offset_of(cdt.active_offset, channel)));
      if ((cdt.cal_select & last_host_select) != last_host_select)
        fail($sformatf("cal_select 0x%h misses CAL_SELECT 0x%h", cdt.cal_select, last_host_select));
      last_enable = cdt.cal_enable;
      last_select = cdt.cal_select;
      last_source = cdt.cal_source;
      last_falling = cdt.cal_falling;
      last_host_select = cdt.host_cal_select;
      last_channel_enabled = cdt.channel_enabled;
      last_reset_busy = cdt.reset_busy;
      last_offsets = cdt.active_offset;
      if (cdt.cal_enable & (cdt.cal_enable - 1)) fail($sformatf("cal_enable 0x%h is not one-hot", cdt.cal_enable));

      // Channel table port
      if ((cdt.table_write_valid & cdt.window_write_valid) != '0) fail("table and window write in one clock");
      if ($countones(cdt.table_write_valid | cdt.window_write_valid) > 1) fail("table port write to two channels");
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (cdt.table_write_valid[channel] && cdt.table_write_ready[channel]) begin
          log_line($sformatf("TW %0d %0d %0d %0d %0d", cycle, channel, cdt.table_write_line, cdt.table_write_code,
                             cdt.table_write_value));
          port_writes++;
        end
        if (cdt.window_write_valid[channel] && cdt.table_write_ready[channel]) begin
          log_line($sformatf("WW %0d %0d %0d %0d %0d", cycle, channel, cdt.table_write_line, cdt.window_write_window,
                             cdt.window_write_guard));
          port_writes++;
        end
        if ((cdt.table_write_valid[channel] || cdt.window_write_valid[channel]) && cdt.table_busy[channel] &&
            cdt.table_write_ready[channel])
          fail($sformatf("channel %0d written while its freed version is in use", channel));
      end
      if (cdt.table_swap != '0) begin
        log_line($sformatf("SW %0d %h", cycle, cdt.table_swap));
        swaps_seen++;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (!cdt.table_swap[channel]) continue;
          version[channel] = !version[channel];
          busy_left[channel] = 4 + $urandom % 40;
        end
      end
      for (int channel = 0; channel < CHANNELS; channel++)
        if (busy_left[channel] > 0 && cdt.table_swap[channel] == 1'b0) busy_left[channel]--;

      // Host table port
      host_taken = 0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if ((cdt.host_table_write_valid[channel] || cdt.host_window_write_valid[channel]) && cdt.host_table_write_ready[channel]) begin
          host_taken = 1;
          if (cdt.host_table_write_valid[channel])
            log_line($sformatf("HW %0d %0d %0d %0d %0d", cycle, channel, cdt.host_table_write_line,
                               cdt.host_table_write_code, cdt.host_table_write_value));
          else
            log_line($sformatf("HV %0d %0d %0d %0d %0d", cycle, channel, cdt.host_table_write_line,
                               cdt.host_window_write_window, cdt.host_window_write_guard));
        end
      end
      if (cdt.host_table_swap != '0) log_line($sformatf("HS %0d %h", cycle, cdt.host_table_swap));

      // Events and offset loads
      if (cdt.done_event) begin
        log_line($sformatf("DONE %0d", cycle));
        done_events++;
      end
      if (cdt.timeout_event) begin
        log_line($sformatf("TO %0d", cycle));
        timeout_events++;
      end
      if (cdt.error_event) begin
        log_line($sformatf("ERR %0d", cycle));
        error_events++;
      end
      if (cdt.offset_load) begin
        log_line($sformatf("LOAD %0d %h", cycle, cdt.offset_load_mask));
        for (int channel = 0; channel < CHANNELS; channel++)
          if (cdt.offset_load_mask[channel])
            log_line($sformatf("LOADV %0d %0d %0d", cycle, channel, offset_of(cdt.proposed_offset, channel)));
      end

      // Register answers
      if (cdt.unit_done) begin
        response_seen = 1;
        response_cycle = cycle;
        response_data = cdt.unit_read_data;
        response_error = cdt.unit_error;
      end
      cycle++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout_clocks) begin
      $display("FAIL tb_hl_cdt: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  longint done_before = 0;

  // Register access: request for one clock, fields held until the answer
  longint last_request_cycle;
  int     answer_clocks;

  task automatic access(input bit write, input logic [19:0] address, input logic [31:0] data,
                        output logic [31:0] read_data, output bit error, input logic [3:0] strobe = 4'hF,
                        input bit expect_prompt = 1);
    @(negedge clk);
    cdt.unit_request = 1'b1;
    cdt.unit_write = write;
    cdt.unit_address = address;
    cdt.unit_write_data = data;
    cdt.unit_write_strobe = strobe;
    response_seen = 0;
    last_request_cycle = cycle;
    log_line($sformatf("RQ %0d %0d %05h %08h %h", cycle, write, address, data, strobe));
    @(negedge clk);
    cdt.unit_request = 1'b0;
    answer_clocks = 1;
    #0.5;
    while (!response_seen) begin
      @(negedge clk);
      #0.5;
      answer_clocks++;
      if (answer_clocks > 100000) begin
        fail($sformatf("no answer to the access of 0x%05h", address));
        break;
      end
    end
    read_data = response_data;
    error = response_error;
    log_line($sformatf("RS %0d %0d %05h %08h %0d %0d", cycle - 1, write, address, read_data, error, answer_clocks));
    if (expect_prompt && answer_clocks != 1)
      fail($sformatf("access of 0x%05h answered after %0d clocks", address, answer_clocks));
  endtask

  task automatic write_register(logic [19:0] address, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    bit error;
    access(1, address, data, unused, error);
    if (error != expect_error) fail($sformatf("write of 0x%05h answered error %0d", address, error));
  endtask

  task automatic read_register(logic [19:0] address, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    access(0, address, '0, data, error);
    if (error != expect_error) fail($sformatf("read of 0x%05h answered error %0d", address, error));
  endtask

  // Writes in consecutive clocks, each answered in the next clock. With
  // until_run set the burst ends once cal_enable has risen.
  task automatic write_burst(logic [19:0] addresses [$], logic [31:0] values [$], bit until_run,
                             longint repeat_last, output longint written);
    bit open = 0;
    int position = 0;
    written = 0;
    forever begin
      @(negedge clk);
      if (open) begin
        if (!cdt.unit_done || cdt.unit_error) fail("write of a burst not answered in the next clock");
        log_line($sformatf("RS %0d 1 %05h %08h %0d 1", cycle, addresses[position], cdt.unit_read_data, cdt.unit_error));
        if (position < addresses.size() - 1) position++;
        else if (written >= longint'(addresses.size()) + repeat_last) break;
      end
      if (until_run && cdt.cal_enable != '0) break;
      cdt.unit_request = 1'b1;
      cdt.unit_write = 1'b1;
      cdt.unit_address = addresses[position];
      cdt.unit_write_data = values[position];
      cdt.unit_write_strobe = 4'hF;
      log_line($sformatf("RQ %0d 1 %05h %08h f", cycle, addresses[position], values[position]));
      written++;
      open = 1;
    end
    cdt.unit_request = 1'b0;
  endtask

  task automatic note(string text);
    log_line($sformatf("NOTE %0d %s", cycle, text));
    $display("tb_hl_cdt: cycle %0d: %s", cycle, text);
  endtask

  task automatic wait_clocks(longint count);
    repeat (count) @(negedge clk);
  endtask

  // Wait for the unit to stop, reading the status now and then
  task automatic wait_idle(longint limit = 3000000);
    logic [31:0] status;
    longint start = cycle;
    do begin
      wait_clocks(997);
      read_register(CAL_STATUS, status);
    end while (status[0] && cycle - start < limit);
    if (status[0]) fail("unit still busy");
  endtask

  task automatic wait_events(longint done_target, longint timeout_target, longint limit = 3000000);
    longint start = cycle;
    while ((done_events < done_target || timeout_events < timeout_target) && cycle - start < limit) wait_clocks(64);
    if (done_events < done_target || timeout_events < timeout_target)
      fail($sformatf("%0d done and %0d time-out events, waited for %0d and %0d", done_events, timeout_events,
                     done_target, timeout_target));
  endtask

  // Wait for the next time-out event, to the clock
  task automatic wait_timeout(longint limit = 100000);
    longint target = timeout_events + 1;
    longint start = cycle;
    while (timeout_events < target && cycle - start < limit) @(negedge clk);
    if (timeout_events < target) fail($sformatf("no time-out event within %0d clocks", limit));
  endtask

  // Host table port, as the register block drives it: a table entry (code and value) or a line's
  // window and guard, held until taken
  task automatic host_write(bit window, int channel, int line, int first, int second);
    @(negedge clk);
    cdt.host_table_write_line = 2'(line);
    if (window) begin
      cdt.host_window_write_valid = CHANNELS'(1) << channel;
      cdt.host_window_write_window = 8'(first);
      cdt.host_window_write_guard = 5'(second);
    end else begin
      cdt.host_table_write_valid = CHANNELS'(1) << channel;
      cdt.host_table_write_code = 8'(first);
      cdt.host_table_write_value = 13'(second);
    end
    #0.5;
    while (!host_taken) begin
      @(negedge clk);
      #0.5;
    end
    cdt.host_table_write_valid = '0;
    cdt.host_window_write_valid = '0;
  endtask

  task automatic host_swap(logic [CHANNELS-1:0] mask);
    @(negedge clk);
    cdt.host_table_swap = cdt.host_table_swap | mask;
    @(negedge clk);
    cdt.host_table_swap = cdt.host_table_swap & ~mask;
  endtask

  function automatic logic [31:0] config_word(int channel, bit falling, bit source, bit background, int k, int guard);
    return 32'(channel) | (32'(falling) << 4) | (32'(source) << 5) | (32'(background) << 6) | (32'(k) << 8) |
           (32'(guard) << 16);
  endfunction

  task automatic start_run(int channel, bit falling, bit source, bit background, int k, int guard, int settle,
                           int limit);
    write_register(CAL_CONFIG, config_word(channel, falling, source, background, k, guard));
    write_register(CAL_SETTLE, 32'(settle));
    write_register(CAL_TIME_LIMIT, 32'(limit));
    write_register(CAL_CTRL, CMD_START);
  endtask

  task automatic random_patterns(int channel, int density);
    for (int line = 0; line < LINES; line++) set_pattern(channel, line, PATTERN_RANDOM, density, 60 + $urandom % 37);
  endtask

  // Register map, reset values and holes
  task automatic test_registers();
    logic [31:0] data;
    note("registers");
    read_register(CAL_CONFIG, data);
    read_register(CAL_SETTLE, data);
    read_register(CAL_TIME_LIMIT, data);
    read_register(CAL_OFFSET_CONFIG, data);
    read_register(CAL_STATUS, data);
    for (int line = 0; line < LINES; line++) read_register(CAL_LINE_COUNT0 + 20'(4 * line), data);
    read_register(CAL_RUN_COUNT, data);
    read_register(CAL_DONE_MASK, data);
    read_register(CAL_TIMEOUT_MASK, data);
    read_register(CAL_OFFSET_MASK, data);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);
    read_register(CAL_CLOSE_COUNT, data);
    read_register(CAL_CLOSE_MASK, data);
    read_register(CAL_PROPOSED + 20'(4 * CHANNELS), data, CHANNELS < 48);
    read_register(20'h008FC, data, 1);
    write_register(20'h008F0, 32'hFFFF_FFFF, 1);
    write_register(CAL_CONFIG, 32'hFFFF_FFFF);
    read_register(CAL_CONFIG, data);
    write_register(CAL_OFFSET_CONFIG, 32'hFFFF_FFFF);
    read_register(CAL_OFFSET_CONFIG, data);
    write_register(CAL_SETTLE, 32'hFFFF_FFFF);
    read_register(CAL_SETTLE, data);
    write_register(CAL_TIME_LIMIT, 32'hFFFF_FFFF);
    read_register(CAL_TIME_LIMIT, data);
    write_register(CAL_STATUS, 32'hFFFF_FFFF);
    read_register(CAL_STATUS, data);
    write_register(CAL_OFFSET_CONFIG, 32'h0000_0A00);
    write_register(CAL_SETTLE, 32'd16);
    write_register(CAL_TIME_LIMIT, 32'd0);
  endtask

  // Reads spread over a run, compared with the model's counts at their cycle
  task automatic poll_run(longint clocks, int spacing);
    logic [31:0] data;
    longint stop = cycle + clocks;
    while (cycle < stop) begin
      wait_clocks(spacing + $urandom % spacing);
      case ($urandom % 3)
        0: read_register(CAL_STATUS, data);
        1: read_register(CAL_LINE_COUNT0 + 20'(4 * ($urandom % 4)), data);
        default: read_register(CAL_CONFIG, data);
      endcase
    end
  endtask

  task automatic read_results();
    logic [31:0] data;
    read_register(CAL_STATUS, data);
    for (int line = 0; line < LINES; line++) read_register(CAL_LINE_COUNT0 + 20'(4 * line), data);
    read_register(CAL_RUN_COUNT, data);
    read_register(CAL_DONE_MASK, data);
    read_register(CAL_TIMEOUT_MASK, data);
  endtask

  // One code-density run at K = 14 with a short CAL_SELECT pulse
  task automatic test_single_run();
    note("run: channel 3, K 14, random bins, CAL_SELECT pulse");
    random_patterns(3, 220);
    start_run(3, 0, 0, 0, 14, 8, 16, 0);
    wait_clocks(3000);
    cdt.host_cal_select = 16'h0008;
    wait_clocks(100);
    cdt.host_cal_select = '0;
    poll_run(8000, 200);
    wait_events(done_events + 1, timeout_events);
    wait_idle();
    read_results();
    write_register(CAL_DONE_MASK, 32'h0000_0008);
    read_register(CAL_DONE_MASK, response_data);
  endtask

  // Bins repeated every clock, falling edges, on the source
  task automatic test_repeated_bins();
    note("run: channel 5, K 14, one bin repeated every clock, on the source");
    set_pattern(5, 0, PATTERN_FIXED, 37, 0);
    set_pattern(5, 1, PATTERN_FIXED, 0, 0);
    set_pattern(5, 2, PATTERN_FIXED, 190, 0);
    set_pattern(5, 3, PATTERN_RANDOM, 256, 96);
    start_run(5, 1, 1, 0, 14, 31, 40, 0);
    wait_events(done_events + 1, timeout_events);
    wait_idle();
    read_results();
  endtask

  // Empty and single-hit lines end in a time-out
  task automatic test_timeout();
    note("run: channel 7, empty and single-hit lines, time-out");
    set_pattern(7, 0, PATTERN_NONE, 0, 0);
    set_pattern(7, 1, PATTERN_SINGLE, int'(cycle) + 400, 77);
    set_pattern(7, 2, PATTERN_RANDOM, 256, 80);
    set_pattern(7, 3, PATTERN_FIXED, 12, 0);
    start_run(7, 0, 0, 0, 14, 8, 16, 20000);
    poll_run(12000, 500);
    wait_events(done_events, timeout_events + 1);
    wait_idle();
    read_results();
    write_register(CAL_TIMEOUT_MASK, 32'hFFFF_FFFF);
    read_register(CAL_TIMEOUT_MASK, response_data);
  endtask

  // A time limit that just lets the run end, then one clock shorter
  task automatic test_limit_boundary();
    logic [31:0] status;
    note("run: channel 4, hits every clock, limit of settle + N clocks, then one less");
    for (int line = 0; line < LINES; line++) set_pattern(4, line, PATTERN_FIXED, 20 + 30 * line, 0);
    start_run(4, 0, 0, 0, 14, 8, 21, 21 + 16384);
    wait_events(done_events + 1, timeout_events);
    wait_idle();
    read_results();
    start_run(4, 0, 0, 0, 14, 8, 21, 21 + 16383);
    wait_events(done_events, timeout_events + 1);
    wait_idle();
    read_results();

    // ABORT in the write phase of a background run: the run finishes, and no other starts
    note("background: ABORT in the write phase of channel 4");
    cdt.channel_enabled = 16'h0030;
    start_run(4, 0, 0, 1, 14, 8, 16, 0);
    do begin
      read_register(CAL_STATUS, status);
    end while (!status[1]);
    write_register(CAL_CTRL, CMD_ABORT);
    wait_idle();
    read_results();
    cdt.channel_enabled = '1;
  endtask

  // A single run times out, and a START in every clock of the clear that
  // follows is ignored until BUSY falls
  task automatic test_start_in_clear();
    logic [31:0] status;
    longint written;
    longint rises;
    longint timeout_cycle;
    note("run: channel 8, time-out, then START in every clock until a run begins");
    random_patterns(8, 30);
    start_run(8, 0, 0, 0, 14, 8, 16, 2500);
    write_register(CAL_TIME_LIMIT, 32'd0);
    wait_timeout();
    timeout_cycle = cycle;
    random_patterns(8, 256);
    read_register(CAL_STATUS, status);
    if (!status[0] || !status[3] || !status[4])
      fail($sformatf("CAL_STATUS 0x%08h in the clear after a time-out, BUSY, TIMEOUT and CLEARING expected", status));
    rises = enable_rises;
    write_burst('{CAL_CTRL}, '{CMD_START}, 1, 4000, written);
    wait_clocks(1);
    if (enable_rises != rises + 1) fail("no run began during a START burst of 4000 clocks");
    $display("tb_hl_cdt: run began %0d clocks after the time-out, after %0d STARTs", cycle - timeout_cycle, written);
    if (cycle - timeout_cycle < `HL_CODES) fail("a START was taken before the clear could have ended");
    wait_events(done_events + 1, timeout_events);
    wait_idle();
    read_results();

    note("run: channel 8, time-out, then START in the first 150 clocks of the clear");
    random_patterns(8, 30);
    start_run(8, 0, 0, 0, 14, 8, 16, 2500);
    write_register(CAL_TIME_LIMIT, 32'd0);
    wait_timeout();
    rises = enable_rises;
    write_burst('{CAL_CTRL}, '{CMD_START}, 0, 149, written);
    wait_clocks(600);
    if (enable_rises != rises) fail("a START written during the clear began a run");
    read_register(CAL_STATUS, status);
    if (status[0] || !status[3] || status[4])
      fail($sformatf("CAL_STATUS 0x%08h after STARTs in the clear, only TIMEOUT expected", status));

    note("run: channel 8, time-out, table soft reset in the clear");
    start_run(8, 0, 0, 0, 14, 8, 16, 2500);
    wait_timeout();
    wait_clocks(40);
    pulse_reset(1, "reset_busy low after a table soft reset in the clear of a time-out");
    read_register(CAL_STATUS, status);
    if (status[4:0] != 5'b00000 || !status[6])
      fail($sformatf("CAL_STATUS 0x%08h after a table soft reset in the clear, only STOPPED expected", status));
    read_results();
    for (int line = 0; line < LINES; line++) set_pattern(8, line, PATTERN_NONE, 0, 0);
  endtask

  // ABORT two clocks after START, and in the clock after it, before the run
  // has begun: no run begins
  task automatic test_abort_at_start();
    logic [31:0] status;
    longint written;
    longint rises;
    note("run: channel 10, ABORT two clocks after START");
    random_patterns(10, 256);
    write_register(CAL_CONFIG, config_word(10, 0, 0, 0, 14, 8));
    write_register(CAL_SETTLE, 32'd16);
    write_register(CAL_TIME_LIMIT, 32'd0);
    rises = enable_rises;
    write_register(CAL_CTRL, CMD_START);
    write_register(CAL_CTRL, CMD_ABORT);
    wait_clocks(400);
    read_register(CAL_STATUS, status);
    if (status[0] || enable_rises != rises || cdt.cal_enable != '0)
      fail($sformatf("CAL_STATUS 0x%08h, cal_enable 0x%h after an ABORT two clocks after START", status,
                     cdt.cal_enable));
    note("run: channel 10, ABORT in the clock after START");
    write_burst('{CAL_CTRL, CAL_CTRL}, '{CMD_START, CMD_ABORT}, 0, 0, written);
    wait_clocks(400);
    read_register(CAL_STATUS, status);
    if (status[0] || enable_rises != rises || cdt.cal_enable != '0)
      fail($sformatf("CAL_STATUS 0x%08h, cal_enable 0x%h after an ABORT in the clock after START", status,
                     cdt.cal_enable));
    note("run: channel 10 after the aborted starts");
    write_register(CAL_CTRL, CMD_START);
    wait_events(done_events + 1, timeout_events);
    wait_idle();
    read_results();
    for (int line = 0; line < LINES; line++) set_pattern(10, line, PATTERN_NONE, 0, 0);
  endtask

  // Host table writes and swaps around a calibration write phase
  task automatic test_host_meets_calibration();
    note("run: channel 9 with host writes to channels 9 and 2 around its write phase");
    random_patterns(9, 256);
    start_run(9, 0, 0, 0, 14, 8, 16, 0);
    wait_clocks(15000);
    fork
      begin
        for (int step = 0; step < 3000 && done_events == done_before; step++) begin
          automatic int channel = ($urandom % 2) ? 9 : 2;
          case ($urandom % 8)
            0: host_write(1, channel, $urandom % 4, $urandom % 256, $urandom % 32);
            1: if (channel == 2) host_swap(CHANNELS'(1) << 2);
            default: host_write(0, channel, $urandom % 4, $urandom % 192, $urandom % 8192);
          endcase
        end
      end
      begin
        logic [31:0] status;
        do begin
          read_register(CAL_STATUS, status);
        end while (!status[1] && done_events == done_before);
        wait_clocks(100);
        host_swap(CHANNELS'(1) << 9);
      end
    join
    wait_events(done_before + 1, timeout_events);
    for (int step = 0; step < 20; step++) host_write(0, 9, step % 4, step, step);
    host_swap(CHANNELS'(1) << 9);
    wait_idle();
    read_results();
  endtask

  // Poll CAL_STATUS until the write phase of the channel has begun
  task automatic wait_writing(int channel);
    logic [31:0] status;
    do begin
      read_register(CAL_STATUS, status);
    end while (!status[1]);
    if (status[16 +: 6] != 6'(channel))
      fail($sformatf("CAL_STATUS 0x%08h in a write phase, channel %0d expected", status, channel));
  endtask

  // Host swaps of the channel being written: each one takes effect after the
  // calibration swap, and a soft reset in the write phase drops them
  task automatic test_held_swaps();
    int positions [2] = '{386, 772};
    logic [31:0] status;
    bit earlier [CHANNELS];
    longint swaps_before;

    // Clear the counts of the last run first. After the K = 24 run the count
    // bound check would compare them with the N of the next START until that
    // run begins.
    @(negedge clk);
    cdt.soft_reset = 1'b1;
    log_line($sformatf("SOFT %0d", cycle));
    @(negedge clk);
    cdt.soft_reset = 1'b0;
    #0.5;
    while (cdt.reset_busy) begin
      @(negedge clk);
      #0.5;
    end

    note("run: channel 3, two host swaps of channel 3 in its write phase");
    random_patterns(3, 256);
    earlier = version;
    start_run(3, 0, 1, 0, 14, 8, 16, 0);
    wait_writing(3);
    host_swap(CHANNELS'(1) << 3);
    host_swap(CHANNELS'(1) << 3);
    read_register(CAL_STATUS, status);
    if (!status[1]) fail("write phase over before the second host swap");
    wait_events(done_events + 1, timeout_events);
    wait_idle();
    if (version[3] == earlier[3]) fail("channel 3 on its old version after the calibration and two host swaps");

    note("run: channel 3, a host swap in its write phase and one in the clock after the calibration swap");
    earlier = version;
    start_run(3, 0, 1, 0, 14, 8, 16, 0);
    wait_writing(3);
    host_swap(CHANNELS'(1) << 3);
    do begin
      @(negedge clk);
      #0.5;
    end while (!cdt.table_swap[3]);
    host_swap(CHANNELS'(1) << 3);
    wait_idle();
    if (version[3] == earlier[3]) fail("channel 3 on its old version after the calibration and two host swaps");

    note("run: channel 5, a host swap of channel 5 in its write phase, then the calibration soft reset");
    for (int line = 0; line < LINES; line++) set_pattern(3, line, PATTERN_NONE, 0, 0);
    random_patterns(5, 256);
    earlier = version;
    swaps_before = swaps_seen;
    start_run(5, 0, 1, 0, 14, 8, 16, 0);
    wait_writing(5);
    host_swap(CHANNELS'(1) << 5);
    pulse_reset(0, "reset_busy low after a soft reset in the write phase");
    wait_clocks(300);
    if (swaps_seen != swaps_before) fail("swap after a soft reset that cut a write phase short");
    for (int channel = 0; channel < CHANNELS; channel++)
      if (version[channel] != earlier[channel])
        fail($sformatf("channel %0d changed its version over a write phase cut short", channel));
    read_results();
    for (int line = 0; line < LINES; line++) set_pattern(5, line, PATTERN_NONE, 0, 0);

    // Table soft reset in the middle and at the last write
    foreach (positions[index]) begin
      automatic longint writes_before;
      note($sformatf("run: channel 6, a host swap of channel 6 in its write phase, then a table soft reset at write %0d",
                     positions[index]));
      random_patterns(6, 256);
      earlier = version;
      start_run(6, 0, 0, 0, 14, 8, 16, 0);
      wait_writing(6);
      writes_before = port_writes;
      swaps_before = swaps_seen;
      host_swap(CHANNELS'(1) << 6);
      wait (port_writes >= writes_before + positions[index] - 1);
      pulse_reset(1, "reset_busy low after a table soft reset in the write phase");
      wait_clocks(300);
      if (swaps_seen != swaps_before) fail("swap after a table soft reset that cut a write phase short");
      if (version[6] != earlier[6]) fail("channel 6 changed its version over a write phase cut short");
      read_results();
    end
    for (int line = 0; line < LINES; line++) set_pattern(6, line, PATTERN_NONE, 0, 0);
  endtask

  // Pulse a table or calibration soft reset and wait for its end
  longint soft_cycle = 0;

  task automatic pulse_reset(input bit tables, input string message);
    @(negedge clk);
    if (tables) cdt.table_reset = 1'b1;
    else cdt.soft_reset = 1'b1;
    soft_cycle = cycle;
    log_line($sformatf("SOFT %0d", cycle));
    @(negedge clk);
    cdt.table_reset = 1'b0;
    cdt.soft_reset = 1'b0;
    #0.5;
    if (!cdt.reset_busy) fail(message);
    while (cdt.reset_busy) begin
      @(negedge clk);
      #0.5;
    end
  endtask

  // Soft reset in mid-run, then an access in the first clock after it ends
  task automatic test_soft_reset();
    logic [31:0] data;
    bit error;
    note("run: channel 1, soft reset in mid-run");
    random_patterns(1, 200);
    start_run(1, 1, 1, 0, 16, 8, 16, 0);
    wait_clocks(9000);
    pulse_reset(0, "reset_busy low in the clock after the soft reset pulse");
    access(0, CAL_LINE_COUNT0, '0, data, error);
    access(0, CAL_STATUS, '0, data, error);
    if (!data[6]) fail("CAL_STATUS.STOPPED clear after a soft reset in mid-run");
    access(0, CAL_CONFIG, '0, data, error);
    access(0, CAL_RUN_COUNT, '0, data, error);

    // An access that arrives while the reset runs waits for its end
    @(negedge clk);
    cdt.soft_reset = 1'b1;
    log_line($sformatf("SOFT %0d", cycle));
    @(negedge clk);
    cdt.soft_reset = 1'b0;
    access(0, CAL_STATUS, '0, data, error, 4'hF, 0);
    if (data[6]) fail("CAL_STATUS.STOPPED set after a soft reset of an idle unit");
    wait_clocks(200);
    read_results();
  endtask

  // One access with a soft reset pulsed nearby. lead counts the clocks from the request to the pulse and is
  // negative when the pulse comes first. An access taken before the pulse may be answered in the first clock
  // of reset_busy, but a request in the clock of the pulse or later waits for the end of the reset.
  task automatic access_near_reset(input bit tables, input bit write, input logic [19:0] address,
                                   input logic [31:0] data, input int lead, output logic [31:0] read_data,
                                   output bit error);
    longint asked = 0;
    fork
      begin
        repeat (lead > 0 ? lead : 0) @(negedge clk);
        pulse_reset(tables, "reset_busy low in the clock after the soft reset pulse");
      end
      begin
        repeat (lead < 0 ? -lead : 0) @(negedge clk);
        access(write, address, data, read_data, error, 4'hF, 0);
        asked = last_request_cycle;
      end
    join
    if (response_cycle > soft_cycle + 1 && response_cycle < busy_fall_cycle)
      fail($sformatf("access of 0x%05h asked in cycle %0d answered in cycle %0d, inside the soft reset from %0d to %0d",
                     address, asked, response_cycle, soft_cycle, busy_fall_cycle));
    if (asked >= soft_cycle && asked < busy_fall_cycle && response_cycle < busy_fall_cycle)
      fail($sformatf("access of 0x%05h asked in cycle %0d answered in cycle %0d, before the soft reset from %0d ended in %0d",
                     address, asked, response_cycle, soft_cycle, busy_fall_cycle));
  endtask

  // A setting read and written a few clocks either side of the soft reset, and as it ends. The setting is
  // kept by the reset, so every read returns the last value written. Then a status read in the clock of a
  // table soft reset that stops a run.
  task automatic test_access_near_reset();
    logic [31:0] value = 32'd40;
    logic [31:0] data;
    bit          error;
    longint      length;
    int          leads [$];
    note("idle: accesses next to the soft reset");
    write_register(CAL_SETTLE, value);
    pulse_reset(0, "reset_busy low in the clock after the soft reset pulse");
    length = busy_fall_cycle - soft_cycle;
    leads = '{3, 2, 1, 0, -1, -2, -3};
    for (longint back = length - 2; back <= length + 1; back++) if (back > 3) leads.push_back(-int'(back));
    foreach (leads[index]) begin
      access_near_reset(0, 0, CAL_SETTLE, '0, leads[index], data, error);
      if (error || data !== value)
        fail($sformatf("CAL_SETTLE read %0d clocks ahead of the soft reset: 0x%08h, error %0d, expected 0x%08h",
                       leads[index], data, error, value));
      value = value + 32'd1;
      access_near_reset(0, 1, CAL_SETTLE, value, leads[index], data, error);
      read_register(CAL_SETTLE, data);
      if (data !== value)
        fail($sformatf("CAL_SETTLE write %0d clocks ahead of the soft reset: read back 0x%08h, expected 0x%08h",
                       leads[index], data, value));
    end
    $display("tb_hl_cdt: %0d request clocks next to a soft reset of %0d clocks", leads.size(), length);
    write_register(CAL_SETTLE, 32'd16);

    note("run: channel 2, status read in the clock of a table soft reset");
    random_patterns(2, 200);
    start_run(2, 0, 1, 0, 16, 8, 16, 0);
    wait_clocks(3000);
    access_near_reset(1, 0, CAL_STATUS, '0, 0, data, error);
    if (data[1:0] != 2'b00 || !data[6])
      fail($sformatf("CAL_STATUS 0x%08h when read in the clock of a table soft reset of the busy unit", data));
    read_results();
  endtask

  // Table soft reset at the first, a middle and the last write of a write
  // phase: the unit stops as on its own soft reset, with STOPPED set
  task automatic test_table_reset();
    int positions [3] = '{1, 386, 772};
    logic [31:0] status;
    logic [31:0] after;
    foreach (positions[index]) begin
      automatic longint writes_before;
      automatic longint swaps_before;
      note($sformatf("run: channel 6, table soft reset at write %0d of the write phase", positions[index]));
      random_patterns(6, 256);
      start_run(6, 0, 0, 0, 14, 8, 16, 0);
      do begin
        read_register(CAL_STATUS, status);
      end while (!status[1]);
      writes_before = port_writes;
      wait (port_writes >= writes_before + positions[index] - 1);
      @(negedge clk);
      swaps_before = swaps_seen;
      cdt.table_reset = 1'b1;
      log_line($sformatf("SOFT %0d", cycle));
      @(negedge clk);
      cdt.table_reset = 1'b0;
      #0.5;
      if (!cdt.reset_busy) fail("reset_busy low after a table soft reset of a busy unit");
      while (cdt.reset_busy) begin
        @(negedge clk);
        #0.5;
      end
      read_register(CAL_STATUS, status);
      if (status[1:0] != 2'b00 || !status[6])
        fail($sformatf("CAL_STATUS 0x%08h after a table soft reset in the write phase", status));
      wait_clocks(300);
      if (swaps_seen != swaps_before) fail("calibration swap after a table soft reset");
      $display("tb_hl_cdt: table soft reset at write %0d, %0d writes taken in all", positions[index],
               port_writes - writes_before);
      if (port_writes - writes_before > positions[index] + 1 || port_writes - writes_before < positions[index] - 1)
        fail("the table soft reset did not stop the write phase where it came");
    end

    note("idle: table soft reset leaves the unit alone");
    read_register(CAL_STATUS, status);
    @(negedge clk);
    cdt.table_reset = 1'b1;
    @(negedge clk);
    cdt.table_reset = 1'b0;
    #0.5;
    if (cdt.reset_busy) fail("reset_busy high after a table soft reset of an idle unit");
    read_register(CAL_STATUS, after);
    if (after != status) fail($sformatf("CAL_STATUS 0x%08h after a table soft reset of the idle unit, was 0x%08h",
                                        after, status));
    read_results();
  endtask

  // Background mode over three enabled channels, one of them idle
  task automatic test_background();
    logic [31:0] data;
    note("background: channels 2, 6 (idle) and 11, from channel 4");
    random_patterns(2, 256);
    for (int line = 0; line < LINES; line++) set_pattern(6, line, PATTERN_NONE, 0, 0);
    random_patterns(11, 256);
    cdt.channel_enabled = 16'h0844;
    start_run(4, 0, 0, 1, 14, 6, 16, 24000);
    wait_events(done_events + 2, timeout_events + 1);
    poll_run(2000, 300);
    wait_events(done_events + 1, timeout_events + 1);

    // Disable the channel under calibration, which abandons its run
    wait_clocks(4000);
    note("background: channel under calibration disabled");
    cdt.channel_enabled = 16'h0044;
    wait_clocks(30000);
    cdt.channel_enabled = 16'h0000;
    note("background: no channel enabled");
    wait_clocks(8000);
    read_register(CAL_STATUS, data);
    cdt.channel_enabled = 16'h0004;
    wait_clocks(6000);
    write_register(CAL_CTRL, CMD_ABORT);
    wait_idle();
    read_results();
    cdt.channel_enabled = '1;
  endtask

  // Offset run with a shared source
  longint event_time;

  task automatic offset_traffic(longint clocks, logic [CHANNELS-1:0] quiet, int skews [CHANNELS]);
    longint stop = cycle + clocks;
    while (cycle < stop) begin
      automatic longint base = (cycle + 40) * 4096 + longint'($urandom % 4096);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        tag_t item;
        longint raw;
        if (quiet[channel]) continue;
        raw = base + skews[channel] + int'($urandom % 65) - 32;
        item.channel = channel;
        item.capture = raw / 4096 + 1 + ($urandom % 2);
        item.falling = ($urandom % 5) != 0;
        item.time_value = 58'(raw + longint'(offset_of(cdt.active_offset, channel)));
        insert_tag(item);
      end
      wait_clocks(6 + $urandom % 6);
    end
  endtask

  function automatic void insert_tag(tag_t item);
    int position = tag_queue.size();
    while (position > 0 && tag_queue[position - 1].capture > item.capture) position--;
    tag_queue.insert(position, item);
  endfunction

  // Source events every spacing_min to spacing_max clocks, with a second tag
  // of the same polarity one to three periods after the first on a share of
  // the channels' events, which the source rule forbids
  task automatic offset_traffic_close(longint clocks, int skews [CHANNELS], int double_percent [CHANNELS],
                                      int spacing_min, int spacing_max);
    longint stop = cycle + clocks;
    while (cycle < stop) begin
      automatic longint base = (cycle + 40) * 4096 + longint'($urandom % 4096);
      automatic bit falling = ($urandom % 5) != 0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        tag_t item;
        longint raw;
        raw = base + skews[channel] + int'($urandom % 65) - 32;
        item.channel = channel;
        item.capture = raw / 4096 + 1 + ($urandom % 2);
        item.falling = falling;
        item.time_value = 58'(raw + longint'(offset_of(cdt.active_offset, channel)));
        insert_tag(item);
        if (int'($urandom % 100) < double_percent[channel]) begin
          raw += 4096 + longint'($urandom % 8192);
          item.capture = raw / 4096 + 1 + ($urandom % 2);
          item.time_value = 58'(raw + longint'(offset_of(cdt.active_offset, channel)));
          insert_tag(item);
        end
      end
      wait_clocks(spacing_min + $urandom % (spacing_max - spacing_min + 1));
    end
  endtask

  task automatic test_close_tags();
    int skews [CHANNELS];
    int doubles [CHANNELS];
    logic [31:0] data;
    note("offsets: second tags within four periods on channels 0 and 5, M 4");
    cdt.channel_enabled = '1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      skews[channel] = int'($urandom % 1201) - 600;
      doubles[channel] = 0;
      cdt.active_offset[channel * 16 +: 16] = 16'(int'($urandom % 2001) - 1000);
    end
    doubles[0] = 10;
    doubles[5] = 30;
    write_register(CAL_CONFIG, config_word(0, 1, 0, 0, 14, 8));
    write_register(CAL_SETTLE, 32'd24);
    write_register(CAL_TIME_LIMIT, 32'd0);
    write_register(CAL_OFFSET_CONFIG, 32'h0001_0400);
    write_register(CAL_CTRL, CMD_OFFSET_START);
    offset_traffic_close(1500, skews, doubles, 10, 14);
    wait_idle();
    read_register(CAL_STATUS, data);
    if (data[5]) fail("CAL_STATUS.CLOSE set after a run in which every channel completed");
    read_register(CAL_CLOSE_COUNT, data);
    if (data == 0) fail("no pair left out with second tags on channels 0 and 5");
    read_register(CAL_CLOSE_MASK, data);
    read_register(CAL_OFFSET_MASK, data);
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);

    note("offsets: a source every one to three clocks, every channel fails, M 3, automatic load");
    begin
      automatic longint errors_before = error_events;
      automatic longint done_before_run = done_events;
      for (int channel = 0; channel < CHANNELS; channel++) doubles[channel] = 0;
      write_register(CAL_OFFSET_CONFIG, 32'h0001_0302);
      write_register(CAL_CTRL, CMD_OFFSET_START);
      offset_traffic_close(600, skews, doubles, 1, 3);
      wait_idle();
      if (error_events == errors_before) fail("no CAL_ERROR with a source faster than the rule");
      if (done_events != done_before_run + 1) fail("no CAL_DONE at the end of the failed run");
      read_register(CAL_STATUS, data);
      if (!data[5]) fail("CAL_STATUS.CLOSE clear after a run with failed channels");
      read_register(CAL_CLOSE_MASK, data);
      if (data[15:0] != 16'hFFFB) fail($sformatf("CAL_CLOSE_MASK 0x%04h, every participant expected", data[15:0]));
      read_register(CAL_CLOSE_COUNT, data);
      read_register(CAL_OFFSET_MASK, data);
      if (data[15:0] != 16'h0) fail("a proposal from a source faster than the rule");
    end

    note("offsets: one fast channel fails, the others complete, no automatic load");
    for (int channel = 0; channel < CHANNELS; channel++) doubles[channel] = 0;
    doubles[9] = 100;
    write_register(CAL_OFFSET_CONFIG, 32'h0001_0301);
    write_register(CAL_CTRL, CMD_OFFSET_START);
    offset_traffic_close(1200, skews, doubles, 8, 12);
    wait_idle();
    read_register(CAL_CLOSE_MASK, data);
    if (data[15:0] != 16'h0200) fail($sformatf("CAL_CLOSE_MASK 0x%04h, channel 9 alone expected", data[15:0]));
    read_register(CAL_CLOSE_COUNT, data);
    read_register(CAL_OFFSET_MASK, data);
    read_register(CAL_STATUS, data);
    write_register(CAL_CTRL, CMD_LOAD_OFFSETS);
    wait_clocks(20);
    write_register(CAL_CONFIG, config_word(0, 0, 0, 0, 14, 8));
    write_register(CAL_SETTLE, 32'd16);
    write_register(CAL_OFFSET_CONFIG, 32'h0000_0A00);
  endtask

  task automatic test_offsets();
    int skews [CHANNELS];
    logic [31:0] data;
    note("offsets: reference 0, M 5, automatic load");
    cdt.channel_enabled = 16'hFFF7;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      skews[channel] = int'($urandom % 1601) - 800;
      cdt.active_offset[channel * 16 +: 16] = 16'(int'($urandom % 4001) - 2000);
    end
    // Proposals near the reference's high offset saturate
    cdt.active_offset[15 * 16 +: 16] = 16'h8000;
    cdt.active_offset[0 +: 16] = 16'd32700;
    skews[0] = -800;
    for (int channel = 1; channel < 15; channel++) skews[channel] = int'($urandom % 1501) - 700;
    skews[15] = -2300;
    write_register(CAL_CONFIG, config_word(0, 1, 0, 0, 14, 8));
    write_register(CAL_SETTLE, 32'd24);
    write_register(CAL_TIME_LIMIT, 32'd0);
    write_register(CAL_OFFSET_CONFIG, 32'h0001_0500);
    write_register(CAL_CTRL, CMD_OFFSET_START);
    fork
      offset_traffic(4000, 16'h0000, skews);
      poll_run(3000, 300);
    join
    wait_idle();
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);
    read_register(CAL_OFFSET_MASK, data);
    write_register(CAL_CTRL, CMD_LOAD_OFFSETS);
    wait_clocks(20);

    note("offsets: reference 4, M 0 and 3, a silent channel times out");
    skews[15] = skews[4] - 1000;
    write_register(CAL_OFFSET_CONFIG, 32'h0000_0004);
    write_register(CAL_CTRL, CMD_OFFSET_START);
    offset_traffic(300, 16'h0000, skews);
    wait_idle();
    write_register(CAL_OFFSET_CONFIG, 32'h0000_0304);
    write_register(CAL_TIME_LIMIT, 32'd3000);
    write_register(CAL_CTRL, CMD_OFFSET_START | CMD_START);
    wait_clocks(20);
    write_register(CAL_CTRL, CMD_OFFSET_START);
    wait_events(done_events, timeout_events + 1);
    wait_idle();
    note("offsets: the START of the pair ran alone and timed out");
    write_register(CAL_CTRL, CMD_OFFSET_START);
    offset_traffic(4000, 16'h0200, skews);
    wait_idle();
    for (int channel = 0; channel < CHANNELS; channel++) read_register(CAL_PROPOSED + 20'(4 * channel), data);
    read_register(CAL_OFFSET_MASK, data);
    read_results();
    cdt.channel_enabled = '1;
  endtask

  // The longest run, K = 24, with hits on every line in every clock
  task automatic test_long_run();
    note("run: channel 12, K 24, hits every clock on every line");
    random_patterns(12, 256);
    start_run(12, 0, 0, 0, 24, 8, 16, 0);
    poll_run(100000, 20000);
    wait_events(done_events + 1, timeout_events, 20000000);
    wait_idle();
    read_results();
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("LOG=%s", log_path));
    void'($value$plusargs("TIMEOUT=%d", timeout_clocks));
    long_run = $test$plusargs("LONG");
    void'($urandom(seed));
    hash_key = mix(64'(seed) * 64'h9E37_79B9_7F4A_7C15);
    log_file = $fopen(log_path, "w");
    if (log_file == 0) $fatal(1, "cannot write %s", log_path);
    log_line($sformatf("BEGIN %0d %0d %0d %0d %016h", seed, CHANNELS, TAG_LATENCY, CAP_LATENCY, hash_key));

    cdt.clear_host();
    cdt.channel_enabled = '1;
    cdt.active_offset = '0;
    foreach (busy_left[channel]) busy_left[channel] = 0;
    foreach (version[channel]) version[channel] = 0;
    foreach (enable_history[index]) begin
      enable_history[index] = '0;
      select_history[index] = '0;
    end
    for (int channel = 0; channel < CHANNELS; channel++)
      for (int line = 0; line < LINES; line++) pattern_mode[channel][line] = PATTERN_NONE;

    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // A register access in the first clock after reset
    test_registers();
    test_single_run();
    test_repeated_bins();
    test_timeout();
    test_limit_boundary();
    test_start_in_clear();
    test_abort_at_start();
    done_before = done_events;
    test_host_meets_calibration();
    test_soft_reset();
    test_table_reset();
    test_background();
    test_offsets();
    test_close_tags();
    if (long_run) test_long_run();
    test_held_swaps();
    test_access_near_reset();

    wait_clocks(50);
    log_line($sformatf("END %0d %0d %0d", cycle, errors, swaps_seen));
    $fclose(log_file);
    $display("tb_hl_cdt: %0d cycles, %0d swaps, %0d done and %0d time-out events, %0d testbench errors",
             cycle, swaps_seen, done_events, timeout_events, errors);
    if (errors != 0) $fatal(1, "testbench checks failed");
    $finish;
  end

endmodule
