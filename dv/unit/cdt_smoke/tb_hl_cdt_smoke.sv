// Calibration unit smoke test on two real channels

`timescale 1ns / 1ps
`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module tb_hl_cdt_smoke;

  localparam int CHANNELS = 2;
  localparam int LINES = `HL_LINES;
  localparam int TAPS = `HL_TAPS;
  localparam int CODES = `HL_CODES;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam int CODE_WIDTH = `HL_CODE_WIDTH;
  localparam int PERIOD_TAPS = 120;
  localparam int HIT_LAG = 7;
  localparam int TAG_LAG = 17;
  localparam int HISTORY = 8;
  localparam longint TIME_MASK = (64'd1 << TIME_WIDTH) - 1;
  localparam logic [19:0] CAL_BASE = `HL_REG_CDT_BASE;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Coarse counter
  logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count;
  logic [TIME_WIDTH-1:0]                        wm_base;
  logic [`HL_COARSE_WIDTH-1:0]                  coarse_count;
  logic [`HL_EPOCH_WIDTH-1:0]                   epoch;
  logic                                         rollover_valid;
  logic [`HL_MREC_WIDTH-1:0]                    rollover_record;
  logic [TIME_WIDTH-1:0]                        rollover_watermark;
  logic                                         rollover_event;

  // Channels
  logic [CHANNELS*LINES*TAPS-1:0]       tap_data;
  logic                                 apply_token;
  logic [15:0]                          pending_ctrl[CHANNELS];
  logic [OFFSET_WIDTH-1:0]              pending_offset[CHANNELS];
  logic                                 table_reset;
  logic [CHANNELS-1:0]                  token_out;
  logic [CHANNELS-1:0]                  table_ready;
  logic [CHANNELS-1:0]                  gate_levels;
  logic [CHANNELS-1:0]                  channel_idle;

  // Calibration unit
  hl_cdt_ports #(
    .CHANNELS(CHANNELS)
  ) cdt ();

  int errors = 0;

  // Delay lines and the cal_select record
  int  live_period[CHANNELS];
  int  live_phase[CHANNELS];
  bit  live_still[CHANNELS];
  int  source_period = 163;
  int  line_skew[CHANNELS][LINES];
  bit  select_history[CHANNELS][int];
  bit  select_log[CHANNELS][int];

  task automatic fail(input string message);
    errors++;
    $error("tb_hl_cdt_smoke: cycle %0d: %s", cycle, message);
  endtask

  hl_crs u_crs (
    .clk               (clk),
    .rst_n             (rst_n),
    .load_valid        (1'b0),
    .load_value        ('0),
    .choice_count      (choice_count),
    .wm_base           (wm_base),
    .coarse_count      (coarse_count),
    .epoch             (epoch),
    .rollover_valid    (rollover_valid),
    .rollover_ready    (1'b1),
    .rollover_record   (rollover_record),
    .rollover_watermark(rollover_watermark),
    .rollover_event    (rollover_event)
  );

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    logic                      queue_valid;
    logic [`HL_MREC_WIDTH-1:0] queue_record;
    logic [TIME_WIDTH-1:0]     queue_watermark;
    logic                      lane_valid;
    logic                      lane_falling;
    logic [TIME_WIDTH-1:0]     lane_time;
    logic [`HL_COUNTER_WIDTH-1:0] counter_value;
    logic [10:0]               queue_level;
    logic                      queue_empty;
    logic                      loss_pending;
    logic                      loss_event;
    logic                      miss_event;
    logic                      offset_error;

    hl_channel #(
      .CHANNEL (channel),
      .CHANNELS(CHANNELS)
    ) u_channel (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (1'b0),
      .count_load         (1'b0),
      .tap_data           (tap_data[channel*LINES*TAPS+:LINES*TAPS]),
      .apply_token        (apply_token),
      .pending_ctrl       (pending_ctrl[channel]),
      .pending_offset     (pending_offset[channel]),
      .pending_dead_time  ('0),
      .pending_divider    ('0),
      .token_out          (token_out[channel]),
      .offset_error       (offset_error),
      .cal_enable         (cdt.cal_enable[channel]),
      .cal_falling        (cdt.cal_falling),
      .cal_source         (cdt.cal_source[channel]),
      .table_reset        (table_reset),
      .table_write_valid  (cdt.table_write_valid[channel]),
      .window_write_valid (cdt.window_write_valid[channel]),
      .table_write_ready  (cdt.table_write_ready[channel]),
      .table_write_line   (cdt.table_write_line),
      .table_write_code   (cdt.table_write_code),
      .table_write_value  (cdt.table_write_value),
      .window_write_window(cdt.window_write_window),
      .window_write_guard (cdt.window_write_guard),
      .table_swap         (cdt.table_swap[channel]),
      .table_ready        (table_ready[channel]),
      .table_busy         (cdt.table_busy[channel]),
      .active_version     (cdt.active_version[channel]),
      .choice_count       (choice_count),
      .wm_base            (wm_base),
      .gate_levels        (gate_levels),
      .gate_level         (gate_levels[channel]),
      .queue_valid        (queue_valid),
      .queue_ready        (1'b1),
      .queue_record       (queue_record),
      .queue_watermark    (queue_watermark),
      .lane_valid         (lane_valid),
      .lane_falling       (lane_falling),
      .lane_time          (lane_time),
      .cal_hit_valid      (cdt.cal_hit_valid[channel*LINES+:LINES]),
      .cal_hit_code       (cdt.cal_hit_code[channel*LINES*CODE_WIDTH+:LINES*CODE_WIDTH]),
      .cal_tag_valid      (cdt.cal_tag_valid[channel]),
      .cal_tag_falling    (cdt.cal_tag_falling[channel]),
      .cal_tag_time       (cdt.cal_tag_time[channel*TIME_WIDTH+:TIME_WIDTH]),
      .active_offset      (cdt.active_offset[channel*OFFSET_WIDTH+:OFFSET_WIDTH]),
      .channel_enabled    (cdt.channel_enabled[channel]),
      .counter_select     ('0),
      .counter_value      (counter_value),
      .queue_level        (queue_level),
      .queue_empty        (queue_empty),
      .loss_pending       (loss_pending),
      .loss_event         (loss_event),
      .miss_event         (miss_event),
      .channel_idle       (channel_idle[channel])
    );

    // Check that a tag reaches the unit ten clocks after capture hands its edge on
    bit edge_log[int];

    always @(posedge clk) begin
      edge_log[cycle] = u_channel.u_cap.edge_valid;
      if (edge_log.exists(cycle - 16)) begin
        edge_log.delete(cycle - 16);
      end
      if (rst_n && cdt.cal_tag_valid[channel] && !(edge_log.exists(cycle - TAG_LAG + HIT_LAG)
                                                && edge_log[cycle - TAG_LAG + HIT_LAG])) begin
        fail($sformatf("channel %0d tag without an edge %0d clocks before", channel, TAG_LAG - HIT_LAG));
      end
    end

    // Keep every tag whose capture window saw cal_select off the lane
    always @(posedge clk) begin
      if (rst_n && lane_valid) begin
        for (int past = cycle - 24; past <= cycle - 19; past++) begin
          if (select_log[channel].exists(past) && select_log[channel][past]) begin
            fail($sformatf("channel %0d tag on the lane with cal_select high in cycle %0d", channel, past));
          end
        end
      end
    end
  end

  hl_cdt_harness #(
    .CHANNELS(CHANNELS)
  ) u_harness (
    .clk  (clk),
    .rst_n(rst_n),
    .cdt  (cdt)
  );

  // Delay lines. Time is in taps, sample n is taken at n * PERIOD_TAPS, and
  // tap j holds the input j + 1 taps and the line skew earlier.

  function automatic bit level(input int channel, input longint t);
    longint c;
    longint position;
    c = (t + 64'd1000000 * PERIOD_TAPS) / PERIOD_TAPS - 64'd1000000;
    if (select_history[channel].exists(int'(c)) && select_history[channel][int'(c)]) begin
      position = (t + 64'd1000000 * source_period) % source_period;
      return position < source_period / 2;
    end
    if (live_still[channel]) begin
      return 1'b0;
    end
    position = (t + live_phase[channel] + 64'd1000000 * live_period[channel]) % live_period[channel];
    return position < live_period[channel] / 2;
  endfunction

  always @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      select_history[channel][cycle] = cdt.cal_select[channel];
      if (select_history[channel].exists(cycle - HISTORY)) begin
        select_history[channel].delete(cycle - HISTORY);
      end
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < LINES; line++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          tap_data[(channel * LINES + line) * TAPS + tap] <=
              level(channel, longint'(cycle + 1) * PERIOD_TAPS - tap - 1 - line_skew[channel][line]);
        end
      end
    end
  end

  // Follow the hits the unit sees and count them as the specification says
  int run_start = -1;
  int run_channel = 0;
  int run_k = 14;
  int run_settle = 0;
  bit run_source = 0;
  int line_counts[LINES];
  int histogram[LINES][CODES];

  always @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      select_log[channel][cycle] = cdt.cal_select[channel];
    end
    if (rst_n && |cdt.cal_enable && (run_start < 0)) begin
      run_start = cycle;
      run_channel = cdt.cal_enable[1] ? 1 : 0;
    end
    if (rst_n && (run_start >= 0)) begin
      for (int line = 0; line < LINES; line++) begin
        if (cdt.cal_hit_valid[run_channel * LINES + line]) begin
          int  sample;
          int  code;
          bit  settled;
          sample = cycle - HIT_LAG;
          code = cdt.cal_hit_code[(run_channel * LINES + line) * CODE_WIDTH+:CODE_WIDTH];
          settled = (sample >= run_start + run_settle);
          for (int past = sample - run_settle; past <= sample; past++) begin
            if (!select_log[run_channel].exists(past) || (select_log[run_channel][past] != run_source)) begin
              settled = 1'b0;
            end
          end
          if (settled && (line_counts[line] < (1 << run_k))) begin
            line_counts[line]++;
            histogram[line][code]++;
          end
        end
      end
    end
  end

  // Record what the unit writes through the table port
  int written_values[LINES][CODES];
  int written_windows[LINES];
  int written_guards[LINES];
  int table_writes = 0;
  int window_writes = 0;
  int swaps[CHANNELS];
  int last_write_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (u_harness.u_dut.own_port_reg && cdt.table_write_valid[channel] && cdt.table_write_ready[channel]) begin
          written_values[cdt.table_write_line][cdt.table_write_code] = cdt.table_write_value;
          table_writes++;
          last_write_cycle = cycle;
        end
        if (u_harness.u_dut.own_port_reg && cdt.window_write_valid[channel] && cdt.table_write_ready[channel]) begin
          written_windows[cdt.table_write_line] = cdt.window_write_window;
          written_guards[cdt.table_write_line] = cdt.window_write_guard;
          window_writes++;
        end
        if (cdt.table_swap[channel]) begin
          swaps[channel]++;
        end
      end
    end
  end

  // Register port
  task automatic register_access(input bit write, input logic [7:0] offset, input logic [31:0] data,
                                 output logic [31:0] read_data, output logic error);
    @(negedge clk);
    cdt.unit_request = 1'b1;
    cdt.unit_write = write;
    cdt.unit_address = CAL_BASE + offset;
    cdt.unit_write_data = data;
    cdt.unit_write_strobe = 4'hF;
    @(negedge clk);
    cdt.unit_request = 1'b0;
    while (!cdt.unit_done) begin
      @(negedge clk);
    end
    read_data = cdt.unit_read_data;
    error = cdt.unit_error;
  endtask

  task automatic write_register(input logic [7:0] offset, input logic [31:0] data);
    logic [31:0] ignored;
    logic        error;
    register_access(1'b1, offset, data, ignored, error);
    if (error) begin
      fail($sformatf("write of 0x%02x answered with an error", offset));
    end
  endtask

  task automatic read_register(input logic [7:0] offset, output logic [31:0] data);
    logic error;
    register_access(1'b0, offset, 32'h0, data, error);
    if (error) begin
      fail($sformatf("read of 0x%02x answered with an error", offset));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply(input logic [15:0] ctrl0, input logic [15:0] ctrl1, input int offset1);
    @(negedge clk);
    pending_ctrl[0] = ctrl0;
    pending_ctrl[1] = ctrl1;
    pending_offset[1] = offset1[OFFSET_WIDTH-1:0];
    apply_token = 1'b1;
    @(negedge clk);
    apply_token = 1'b0;
    wait_cycles(40);
  endtask

  // Start a run and check its table against the histogram
  task automatic code_density(input int channel, input int k, input int settle, input bit source, input int guard);
    logic [31:0] status;
    int          deadline;
    int          below;
    int          expected;
    int          highest;
    int          window;
    for (int line = 0; line < LINES; line++) begin
      line_counts[line] = 0;
      for (int code = 0; code < CODES; code++) begin
        histogram[line][code] = 0;
        written_values[line][code] = -1;
      end
    end
    table_writes = 0;
    window_writes = 0;
    run_start = -1;
    run_k = k;
    run_settle = settle;
    run_source = source;
    write_register(`HL_CDT_REG_SETTLE, settle);
    write_register(`HL_CDT_REG_CONFIG, (guard << 16) | (k << 8) | (source << 5) | channel);
    write_register(`HL_CDT_REG_CTRL, 32'h1);
    deadline = cycle + (1 << k) * 3 + 5000;
    while (!cdt.done_event && (cycle < deadline)) begin
      @(posedge clk);
    end
    if (!cdt.done_event) begin
      fail($sformatf("run on channel %0d did not finish", channel));
      return;
    end
    if (run_channel != channel) begin
      fail($sformatf("run took channel %0d", run_channel));
    end
    read_register(`HL_CDT_REG_STATUS, status);
    $display("tb_hl_cdt_smoke: channel %0d run of 2^%0d hits done in cycle %0d, status 0x%08x, %0d entries",
             channel, k, cycle, status, table_writes);
    if (table_writes != LINES * CODES || window_writes != LINES) begin
      fail($sformatf("%0d entries and %0d windows written", table_writes, window_writes));
    end
    for (int line = 0; line < LINES; line++) begin
      if (line_counts[line] != (1 << k)) begin
        fail($sformatf("model counted %0d hits on line %0d", line_counts[line], line));
      end
      below = 0;
      highest = -1;
      for (int code = 0; code < CODES; code++) begin
        expected = (2 * below + histogram[line][code] + (1 << (k - 12))) >> (k - 11);
        if (written_values[line][code] != expected) begin
          fail($sformatf("line %0d code %0d: table %0d, expected %0d", line, code,
                         written_values[line][code], expected));
        end
        if (histogram[line][code] != 0) begin
          highest = code;
        end
        below += histogram[line][code];
      end
      window = (highest < 0) ? CODES : ((highest + 1 + guard > CODES) ? CODES : highest + 1 + guard);
      $display("tb_hl_cdt_smoke: line %0d highest bin %0d, window %0d, v(0) %0d, v(100) %0d", line, highest,
               written_windows[line], written_values[line][0], written_values[line][100]);
      if (written_windows[line] != window || written_guards[line] != guard) begin
        fail($sformatf("line %0d window %0d guard %0d, expected %0d and %0d", line, written_windows[line],
                       written_guards[line], window, guard));
      end
    end
  endtask

  // Pair the tags of an offset run as the specification says
  typedef struct {
    int     arrival;
    longint time_value;
  } tag_t;

  tag_t tags[CHANNELS][$];
  bit   collect_tags = 0;

  always @(posedge clk) begin
    if (collect_tags) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (cdt.cal_tag_valid[channel] && !cdt.cal_tag_falling[channel]) begin
          tags[channel].push_back('{cycle, longint'(cdt.cal_tag_time[channel*TIME_WIDTH+:TIME_WIDTH])});
        end
      end
    end
  end

  function automatic longint signed_difference(input longint a, input longint b);
    longint d;
    d = (a - b) & TIME_MASK;
    if (d >= (64'd1 << (TIME_WIDTH - 1))) begin
      d = d - (64'd1 << TIME_WIDTH);
    end
    return d;
  endfunction

  task automatic offset_run(input int m, input int settle, input int offset1);
    logic [31:0] value;
    int          start_cycle;
    int          deadline;
    int          pairs;
    longint      sum;
    longint      mean;
    longint      proposal;
    tag_t        channel_tags[$];
    tag_t        reference_tags[$];
    for (int channel = 0; channel < CHANNELS; channel++) begin
      tags[channel].delete();
    end
    collect_tags = 1'b1;
    write_register(`HL_CDT_REG_SETTLE, settle);
    write_register(`HL_CDT_REG_OFFSET_CONFIG, (m << 8) | 0);
    write_register(`HL_CDT_REG_CTRL, 32'h4);
    while (!(&cdt.cal_select)) begin
      @(posedge clk);
    end
    start_cycle = cycle;
    deadline = cycle + (1 << m) * 8 + 3000;
    while (!cdt.done_event && (cycle < deadline)) begin
      @(posedge clk);
    end
    collect_tags = 1'b0;
    if (!cdt.done_event) begin
      fail("offset run did not finish");
      return;
    end

    // Model the pairs of channel 1 with reference channel 0
    pairs = 0;
    sum = 0;
    channel_tags = tags[1];
    reference_tags = tags[0];
    foreach (channel_tags[index]) begin
      int     capture;
      bit     found;
      longint raw;
      longint difference;
      capture = channel_tags[index].arrival - TAG_LAG;
      if (capture < start_cycle + settle || pairs == (1 << m)) begin
        continue;
      end
      raw = channel_tags[index].time_value - offset1;
      found = 1'b0;
      foreach (reference_tags[reference]) begin
        int reference_capture;
        reference_capture = reference_tags[reference].arrival - TAG_LAG;
        if (!found && reference_capture >= start_cycle + settle && reference_capture >= capture - 2
            && reference_capture <= capture + 2) begin
          difference = signed_difference(raw, reference_tags[reference].time_value);
          if (difference >= -2047 && difference <= 2047) begin
            found = 1'b1;
            sum += signed_difference(channel_tags[index].time_value, reference_tags[reference].time_value);
          end
        end
      end
      if (found) begin
        pairs++;
      end
    end
    mean = (m == 0) ? sum : ((sum + (64'd1 << (m - 1))) >>> m);
    proposal = offset1 - mean;
    if (proposal > 32767) proposal = 32767;
    if (proposal < -32768) proposal = -32768;
    read_register(`HL_CDT_REG_OFFSET_MASK, value);
    if (value[1:0] != 2'b10) begin
      fail($sformatf("offset mask 0x%0x", value));
    end
    read_register(`HL_CDT_REG_PROPOSED + 8'h4, value);
    $display("tb_hl_cdt_smoke: offset run of 2^%0d pairs, %0d tags, proposal %0d, expected %0d", m,
             tags[1].size(), $signed(value[15:0]), proposal);
    if (pairs != (1 << m) || $signed(value[15:0]) != proposal) begin
      fail($sformatf("proposal %0d from %0d pairs, expected %0d", $signed(value[15:0]), pairs, proposal));
    end
  endtask

  initial begin
    logic [31:0] value;
    int          version;
    int          finished;
    int          host_taken;
    string       events;
    int          runs;
    logic        error;

    cdt.clear_host();
    apply_token = 1'b0;
    table_reset = 1'b0;
    source_period = 150 + $urandom_range(0, 40);
    $display("tb_hl_cdt_smoke: source period %0d taps", source_period);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      pending_ctrl[channel] = 16'h000C;
      pending_offset[channel] = '0;
      live_period[channel] = PERIOD_TAPS + 5 + $urandom_range(0, 30);
      live_phase[channel] = $urandom_range(0, 500);
      live_still[channel] = 1'b0;
      swaps[channel] = 0;
      for (int line = 0; line < LINES; line++) begin
        line_skew[channel][line] = $urandom_range(0, 8) + 5 * channel;
      end
    end

    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    table_reset = 1'b1;
    @(negedge clk);
    table_reset = 1'b0;
    wait_cycles(400);
    apply(16'h000D, 16'h000D, 0);

    $display("tb_hl_cdt_smoke: registers after reset");
    read_register(`HL_CDT_REG_CONFIG, value);
    if (value != `HL_CDT_CONFIG_RESET) fail($sformatf("CAL_CONFIG 0x%08x after reset", value));
    read_register(`HL_CDT_REG_OFFSET_CONFIG, value);
    if (value != `HL_CDT_OFFSET_CONFIG_RESET) fail($sformatf("CAL_OFFSET_CONFIG 0x%08x after reset", value));
    register_access(1'b0, 8'hF0, 32'h0, value, error);
    if (!error) fail("read of an unmapped offset answered OKAY");

    $display("tb_hl_cdt_smoke: code density on live data, channel 0");
    code_density(0, 14, 3, 1'b0, 8);

    $display("tb_hl_cdt_smoke: one bin every clock on channel 1, host write and swap in the write phase");
    live_period[1] = PERIOD_TAPS;
    fork
      code_density(1, 14, 0, 1'b0, 5);
      begin
        while (!u_harness.u_dut.own_port_reg) @(posedge clk);
        version = cdt.active_version[1];
        @(negedge clk);
        cdt.host_table_swap[1] = 1'b1;
        cdt.host_table_write_valid[0] = 1'b1;
        cdt.host_table_write_line = 2'd2;
        cdt.host_table_write_code = 8'd7;
        cdt.host_table_write_value = 13'd77;
        @(negedge clk);
        cdt.host_table_swap[1] = 1'b0;
        host_taken = 0;
        while (!host_taken) begin
          @(posedge clk);
          if (cdt.host_table_write_ready[0]) begin
            host_taken = cycle;
          end
        end
        @(negedge clk);
        cdt.host_table_write_valid[0] = 1'b0;
        if (host_taken <= last_write_cycle) fail("host write taken before the calibration writes ended");
        wait_cycles(4);
        if (cdt.active_version[1] != version) fail("host swap did not follow the calibration swap");
      end
    join
    live_period[1] = PERIOD_TAPS + 11;

    $display("tb_hl_cdt_smoke: time-out on an idle channel");
    live_still[0] = 1'b1;
    write_register(`HL_CDT_REG_TIME_LIMIT, 2000);
    write_register(`HL_CDT_REG_CONFIG, (8 << 16) | (14 << 8));
    write_register(`HL_CDT_REG_CTRL, 32'h1);
    finished = cycle + 3000;
    while (!cdt.timeout_event && cycle < finished) @(posedge clk);
    if (!cdt.timeout_event) fail("no time-out");
    read_register(`HL_CDT_REG_TIMEOUT_MASK, value);
    if (value[1:0] != 2'b01) fail($sformatf("CAL_TIMEOUT_MASK 0x%0x", value));
    read_register(`HL_CDT_REG_STATUS, value);
    if (!value[`HL_CDT_STATUS_TIMEOUT]) fail("CAL_STATUS.TIMEOUT clear after a time-out");
    write_register(`HL_CDT_REG_TIMEOUT_MASK, 32'h1);
    write_register(`HL_CDT_REG_TIME_LIMIT, 0);
    live_still[0] = 1'b0;
    wait_cycles(300);

    $display("tb_hl_cdt_smoke: soft reset in mid-run");
    write_register(`HL_CDT_REG_CTRL, 32'h1);
    wait_cycles(500);
    @(negedge clk);
    cdt.soft_reset = 1'b1;
    @(negedge clk);
    cdt.soft_reset = 1'b0;
    if (!cdt.reset_busy) fail("reset_busy low after the soft reset");
    while (cdt.reset_busy) @(negedge clk);
    read_register(`HL_CDT_REG_STATUS, value);
    if (value[`HL_CDT_STATUS_BUSY] || |cdt.cal_enable) fail($sformatf("busy after the soft reset, status 0x%08x", value));

    $display("tb_hl_cdt_smoke: calibration source with a settle time, channel 0");
    code_density(0, 14, 40, 1'b1, 8);

    // The offset run needs source edges of one polarity four periods apart or more
    $display("tb_hl_cdt_smoke: offset run, channel 1 offset 300");
    apply(16'h000C, 16'h000C, 0);
    wait_cycles(100);
    apply(16'h000D, 16'h000D, 300);
    begin
      automatic int fast_period = source_period;
      source_period = 4 * PERIOD_TAPS + 60 + $urandom_range(0, 100);
      $display("tb_hl_cdt_smoke: source period %0d taps for the offset run", source_period);
      offset_run(6, 20, 300);
      write_register(`HL_CDT_REG_CTRL, 32'h8);
      wait_cycles(3);

      // The fast source again: every tag is close, so channel 1 fails
      $display("tb_hl_cdt_smoke: offset run on the fast source, %0d taps", fast_period);
      source_period = fast_period;
      begin
        automatic int deadline;
        automatic bit error_seen = 1'b0;
        write_register(`HL_CDT_REG_OFFSET_CONFIG, 32'h0001_0300);
        write_register(`HL_CDT_REG_CTRL, 32'h4);
        deadline = cycle + 4000;
        while (!cdt.done_event && cycle < deadline) begin
          if (cdt.error_event) error_seen = 1'b1;
          @(posedge clk);
        end
        if (!cdt.done_event) fail("offset run on the fast source did not end");
        if (!error_seen) fail("no CAL_ERROR on the fast source");
        if (cdt.offset_load) fail("proposals loaded after a failed channel");
        wait_cycles(2);
        if (cdt.offset_load) fail("proposals loaded after a failed channel");
        read_register(`HL_CDT_REG_CLOSE_MASK, value);
        if (value != 32'h2) fail($sformatf("CAL_CLOSE_MASK 0x%08x on the fast source", value));
        read_register(`HL_CDT_REG_CLOSE_COUNT, value);
        if (value != 32'd8) fail($sformatf("CAL_CLOSE_COUNT %0d on the fast source, expected 8", value));
        read_register(`HL_CDT_REG_OFFSET_MASK, value);
        if (value != 32'h0) fail($sformatf("CAL_OFFSET_MASK 0x%08x on the fast source", value));
        read_register(`HL_CDT_REG_STATUS, value);
        if (!value[`HL_CDT_STATUS_CLOSE]) fail("CAL_STATUS.CLOSE clear after the fast source");
        write_register(`HL_CDT_REG_OFFSET_CONFIG, 32'h0000_0A00);
      end
    end

    $display("tb_hl_cdt_smoke: background mode with an idle channel 1");
    live_still[1] = 1'b1;
    write_register(`HL_CDT_REG_DONE_MASK, 32'h3);
    write_register(`HL_CDT_REG_TIMEOUT_MASK, 32'h3);
    read_register(`HL_CDT_REG_RUN_COUNT, value);
    runs = value;
    write_register(`HL_CDT_REG_TIME_LIMIT, 24000);
    write_register(`HL_CDT_REG_SETTLE, 0);
    write_register(`HL_CDT_REG_CONFIG, (8 << 16) | (14 << 8) | (1 << 6));
    write_register(`HL_CDT_REG_CTRL, 32'h1);
    events = "";
    finished = cycle + 120000;
    while (events.len() < 4 && cycle < finished) begin
      @(posedge clk);
      if (cdt.done_event) events = {events, $sformatf("%0d", u_harness.u_dut.run_channel)};
      if (cdt.timeout_event) events = {events, "t"};
    end
    write_register(`HL_CDT_REG_CTRL, 32'h2);
    finished = cycle + 40000;
    do begin
      read_register(`HL_CDT_REG_STATUS, value);
    end while (value[`HL_CDT_STATUS_BUSY] && cycle < finished);
    $display("tb_hl_cdt_smoke: background events %s, status 0x%08x", events, value);
    if (events != "0t0t") fail($sformatf("background events %s, expected 0t0t", events));
    if (value[`HL_CDT_STATUS_BUSY]) fail("background mode did not stop on ABORT");
    read_register(`HL_CDT_REG_TIMEOUT_MASK, value);
    if (value[1:0] != 2'b10) fail($sformatf("CAL_TIMEOUT_MASK 0x%0x after background mode", value));
    read_register(`HL_CDT_REG_DONE_MASK, value);
    if (value[1:0] != 2'b01) fail($sformatf("CAL_DONE_MASK 0x%0x after background mode", value));
    read_register(`HL_CDT_REG_RUN_COUNT, value);
    if (value < runs + 2) fail($sformatf("CAL_RUN_COUNT %0d after %0d", value, runs));

    if (errors == 0) begin
      $display("tb_hl_cdt_smoke: PASS");
      $finish;
    end else begin
      $fatal(1, "tb_hl_cdt_smoke: FAIL, %0d errors", errors);
    end
  end

  // Check the offset load pulse. Before reset the unit's registers may hold anything, because the
  // random-start runs begin from random register contents.
  always @(posedge clk) begin
    if (rst_n && cdt.offset_load && cdt.offset_load_mask != 2'b10) begin
      fail($sformatf("offset_load with mask 0x%0x", cdt.offset_load_mask));
    end
  end

  // Stop a hung run
  initial begin
    #2000000;
    $fatal(1, "tb_hl_cdt_smoke: FAIL, timeout");
  end

endmodule
