// Measurement unit testbench

`timescale 1ns / 1ps

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module tb_hl_msr;

  localparam int CHANNELS = 16;
  localparam int CONTEXTS = `HL_MSR_CONTEXTS;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int PERIOD = `HL_PERIOD_LSB;
  localparam int SETTLE = `HL_BUS_SETTLE;
  localparam int CYCLES = 90000;
  localparam longint LIMIT_CLOCKS = 400000;
  localparam string BENCH = "tb_hl_msr";
  localparam logic [TIME_WIDTH-1:0] TIME_MASK = {TIME_WIDTH{1'b1}};
  localparam longint RESULT_MAX = (64'sd1 <<< 47) - 1;
  localparam longint RESULT_MIN = -(64'sd1 <<< 47);

  // Stimulus phases, in clocks
  localparam int BURST_FROM = 30000;
  localparam int BURST_TO = 42000;
  localparam int QUIET_FROM = 80000;

  `include "hl_analysis_bench.svh"

  hl_msr #(
      .CHANNELS(CHANNELS)
  ) u_dut (.*);

  // Events of each channel, in lane order, with times relative to the first horizon
  longint event_time[CHANNELS][$];
  bit     event_falling[CHANNELS][$];
  int     event_cycle[CHANNELS][$];

  int  interrupts = 0;
  int  snapshots = 0;

  // Settings of one run
  typedef struct {
    int     mode;
    int     start_channel;
    bit     start_falling;
    int     stop_channel;
    bit     stop_falling;
    int     ready_channel;
    bit     ready_falling;
    int     limit;
    int     periods;
    longint window;
    longint offset;
    bit     host_stop;
  } settings_t;

  settings_t settings[CONTEXTS];

  // Results of one run
  typedef struct {
    int          count;
    logic [127:0] sum;
    logic [127:0] squares;
    longint      minimum;
    longint      maximum;
    longint      end_time;
    int          overrange;
    bit          limit_reached;
  } results_t;

  function automatic longint clocks_to_lsb(input real clocks);
    return longint'(clocks * PERIOD);
  endfunction

  // Lane order: a channel's times never decrease
  function automatic void add_edge(input int channel, input longint at, input bit falling);
    longint last;
    last = (event_time[channel].size() != 0) ? event_time[channel][$] : 0;
    if (at < last) at = last;
    event_time[channel].push_back(at);
    event_falling[channel].push_back(falling);
  endfunction

  // Draw the edges of a pulse train per channel, at the capture limit during the burst
  task automatic draw_stimulus();
    longint rising_at;
    longint width;
    longint gap;
    longint shift;
    int partner;
    for (int channel = 0; channel < CHANNELS / 2; channel++) begin
      rising_at = 40 * PERIOD + $urandom_range(0, 8 * PERIOD);
      while (rising_at < longint'(QUIET_FROM) * PERIOD) begin
        if (rising_at > longint'(BURST_FROM) * PERIOD && rising_at < longint'(BURST_TO) * PERIOD) begin
          gap = 3 * PERIOD + $urandom_range(0, PERIOD / 8);
          width = $urandom_range(1, 2 * PERIOD);
        end else begin
          gap = $urandom_range(3 * PERIOD, 10 * PERIOD);
          width = (($urandom % 4) == 0) ? $urandom_range(0, 300) : $urandom_range(1, gap - 1);
        end
        add_edge(channel, rising_at, 1'b0);
        add_edge(channel, rising_at + width, 1'b1);
        rising_at = rising_at + gap;
      end
    end

    // The upper channels follow the lower ones, some at equal times
    for (int channel = CHANNELS / 2; channel < CHANNELS; channel++) begin
      partner = channel - CHANNELS / 2;
      case (channel % 4)
        0: shift = 0;
        1: shift = 1;
        2: shift = -$urandom_range(1, PERIOD);
        default: shift = $urandom_range(0, 20 * PERIOD);
      endcase
      for (int index = 0; index < event_time[partner].size(); index++) begin
        if (event_time[partner][index] + shift > 20 * PERIOD) begin
          add_edge(channel, event_time[partner][index] + shift, event_falling[partner][index]);
        end
      end
    end
  endtask

  // Deliver each event in a clock that the horizon rules allow, as late or as early as they allow, and
  // post it to the bus driver with that lag
  task automatic draw_delivery();
    int earliest;
    int latest[$];
    int previous;
    int chosen;
    int count;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      count = event_time[channel].size();
      latest.delete();
      for (int index = 0; index < count; index++) latest.push_back(int'(event_time[channel][index] / PERIOD) + 1);
      for (int index = count - 2; index >= 0; index--) begin
        if (latest[index] >= latest[index+1]) latest[index] = latest[index+1] - 1;
      end
      previous = -1;
      for (int index = 0; index < count; index++) begin
        earliest = int'(event_time[channel][index] / PERIOD) - SETTLE + 1;
        if (earliest <= previous) earliest = previous + 1;
        if (earliest > latest[index]) begin
          $error("stimulus: channel %0d edge %0d cannot be delivered", channel, index);
          errors++;
          chosen = earliest;
        end else begin
          case ($urandom % 3)
            0: chosen = earliest;
            1: chosen = latest[index];
            default: chosen = $urandom_range(earliest, latest[index]);
          endcase
        end
        event_cycle[channel].push_back(chosen);
        if (!post(channel, event_falling[channel][index], event_time[channel][index],
                  chosen - int'(first_arrival(event_time[channel][index])))) errors++;
        previous = chosen;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && irq_event) interrupts++;
  end

  function automatic logic [19:0] context_register(input int context_index, input logic [7:0] offset);
    return `HL_REG_MSR_BASE + 20'(context_index * 'h100) + 20'(offset);
  endfunction

  // One register access through the unit port
  task automatic access(input bit write, input int context_index, input logic [7:0] offset,
                        input logic [31:0] data, output logic [31:0] read_data, output bit error);
    unit_access(write, context_register(context_index, offset), data, 4'hF, read_data, error);
  endtask

  task automatic write_register(input int context_index, input logic [7:0] offset, input logic [31:0] data);
    unit_write_register(context_register(context_index, offset), data);
  endtask

  task automatic read_register(input int context_index, input logic [7:0] offset, output logic [31:0] data);
    unit_read_register(context_register(context_index, offset), data);
  endtask

  // Program a context and start its run
  task automatic start_context(input int context_index);
    settings_t s;
    s = settings[context_index];
    write_register(context_index, `HL_MSR_CTX_MODE, 32'(s.mode));
    write_register(context_index, `HL_MSR_CTX_START_SOURCE, 32'(s.start_channel) | (32'(s.start_falling) << 8));
    write_register(context_index, `HL_MSR_CTX_STOP_SOURCE, 32'(s.stop_channel) | (32'(s.stop_falling) << 8));
    write_register(context_index, `HL_MSR_CTX_READY_SOURCE, 32'(s.ready_channel) | (32'(s.ready_falling) << 8));
    write_register(context_index, `HL_MSR_CTX_COUNT_LIMIT, 32'(s.limit));
    write_register(context_index, `HL_MSR_CTX_PERIODS, 32'(s.periods));
    write_register(context_index, `HL_MSR_CTX_WINDOW_LO, s.window[31:0]);
    write_register(context_index, `HL_MSR_CTX_WINDOW_HI, {16'd0, s.window[47:32]});
    write_register(context_index, `HL_MSR_CTX_OFFSET_LO, s.offset[31:0]);
    write_register(context_index, `HL_MSR_CTX_OFFSET_HI, {16'd0, s.offset[47:32]});
    write_register(context_index, `HL_MSR_CTX_CONTROL, 32'd1 << `HL_MSR_CONTROL_START);
  endtask

  // Draw the settings of a run
  function automatic settings_t draw_settings(input int context_index, input bit allow_far);
    settings_t s;
    s.mode = $urandom_range(0, 6);
    s.start_channel = $urandom_range(0, CHANNELS - 1);
    s.start_falling = $urandom_range(0, 1);
    s.stop_channel = $urandom_range(0, CHANNELS - 1);
    s.stop_falling = $urandom_range(0, 1);
    s.ready_channel = $urandom_range(0, CHANNELS - 1);
    s.ready_falling = $urandom_range(0, 1);
    if ($urandom % 5 == 0) s.stop_channel = s.start_channel;
    if ($urandom % 8 == 0) begin
      s.stop_channel = s.start_channel;
      s.stop_falling = s.start_falling;
    end
    s.limit = ($urandom % 4 == 0) ? 1 : $urandom_range(2, 400);
    if ($urandom % 10 == 0) s.limit = 0;
    s.periods = $urandom_range(0, 7);
    s.window = (allow_far && $urandom % 3 == 0) ? longint'($urandom_range(1 << 20, 1 << 21)) :
               longint'($urandom_range(0, 8 * PERIOD));
    case ($urandom % 6)
      0: s.offset = longint'($urandom_range(0, 4 * PERIOD));
      1: s.offset = -RESULT_MAX + longint'($urandom_range(0, 8 * PERIOD));
      2: s.offset = RESULT_MAX - longint'($urandom_range(0, 2));
      default: s.offset = 0;
    endcase
    s.host_stop = (s.limit == 0) || ($urandom % 3 == 0);
    return s;
  endfunction

  // Model: take the roles' events in time order and apply the mode's rules
  function automatic results_t model_run(input settings_t s, input longint start_time, input bit stopped,
                                         input longint stop_time);
    results_t r;
    int     limit;
    longint window_length;
    int     role_channel[3];
    bit     role_falling[3];
    bit     role_both[3];
    bit     role_used[3];
    int     position[3];
    bit     started;
    int     arm_state;
    bit     have_previous;
    int     period_count;
    bit     gate_open;
    longint total;
    longint reference;
    longint window_end;
    longint best_time;
    int     best_role;
    longint now;
    bit     falling;
    bit     produce;
    longint raw;
    longint result;

    r.count = 0;
    r.sum = '0;
    r.squares = '0;
    r.minimum = RESULT_MAX;
    r.maximum = RESULT_MIN;
    r.end_time = 0;
    r.overrange = 0;
    r.limit_reached = 1'b0;
    limit = (s.limit == 0 || s.limit > (1 << 24)) ? (1 << 24) : s.limit;
    window_length = (s.window == 0) ? 1 : s.window;

    // Roles: 0 stop, 1 ready, 2 start, in the order taken at equal times
    role_used[2] = (s.mode != 7);
    role_channel[2] = s.start_channel;
    role_falling[2] = s.start_falling;
    role_both[2] = 1'b0;
    role_used[0] = (s.mode == 0 || s.mode == 1 || s.mode == 2);
    role_channel[0] = (s.mode == 2) ? s.start_channel : s.stop_channel;
    role_falling[0] = (s.mode == 2) ? !s.start_falling : s.stop_falling;
    role_both[0] = 1'b0;
    role_used[1] = (s.mode == 1 || s.mode == 5 || s.mode == 6);
    role_channel[1] = s.ready_channel;
    role_falling[1] = s.ready_falling;
    role_both[1] = (s.mode == 5);
    for (int role = 0; role < 3; role++) position[role] = 0;

    started = 1'b0;
    arm_state = 0;
    have_previous = 1'b0;
    period_count = 0;
    gate_open = 1'b0;
    total = 0;
    reference = 0;
    window_end = 0;

    forever begin
      // Next event of each role at or after the start time
      best_role = -1;
      best_time = 0;
      for (int role = 0; role < 3; role++) begin
        if (!role_used[role]) continue;
        while (position[role] < event_time[role_channel[role]].size()) begin
          if (event_time[role_channel[role]][position[role]] >= start_time &&
              (role_both[role] || event_falling[role_channel[role]][position[role]] == role_falling[role])) break;
          position[role]++;
        end
        if (position[role] < event_time[role_channel[role]].size()) begin
          if (best_role < 0 || event_time[role_channel[role]][position[role]] < best_time) begin
            best_role = role;
            best_time = event_time[role_channel[role]][position[role]];
          end
        end
      end

      // A window end comes first at equal times, and only within the run
      produce = 1'b0;
      if (s.mode == 6 && gate_open && (best_role < 0 || window_end <= best_time) &&
          (!stopped || window_end <= stop_time) && (stopped || best_role >= 0)) begin
        now = window_end;
        gate_open = 1'b0;
        produce = 1'b1;
        raw = total;
      end else begin
        if (best_role < 0) break;
        if (stopped && best_time >= stop_time) break;
        now = best_time;
        falling = event_falling[role_channel[best_role]][position[best_role]];
        position[best_role]++;
        case (best_role)
          0: begin
            if ((s.mode == 0 || s.mode == 2) && started) begin
              produce = 1'b1;
              raw = now - reference;
              started = 1'b0;
            end
            if (s.mode == 1 && arm_state == 2) begin
              produce = 1'b1;
              raw = now - reference;
              arm_state = 0;
            end
          end
          1: begin
            if (s.mode == 1 && arm_state == 0) arm_state = 1;
            if (s.mode == 5) begin
              if (falling == s.ready_falling) begin
                if (!gate_open) begin
                  gate_open = 1'b1;
                  total = 0;
                end
              end else if (gate_open) begin
                produce = 1'b1;
                raw = total;
                gate_open = 1'b0;
              end
            end
            if (s.mode == 6 && !gate_open) begin
              gate_open = 1'b1;
              total = 0;
              window_end = now + window_length;
            end
          end
          default: begin
            if (s.mode == 0 || s.mode == 2) begin
              reference = now;
              started = 1'b1;
            end
            if (s.mode == 1 && arm_state != 0) begin
              reference = now;
              arm_state = 2;
            end
            if (s.mode == 3) begin
              if (have_previous) begin
                produce = 1'b1;
                raw = now - reference;
              end
              reference = now;
              have_previous = 1'b1;
            end
            if (s.mode == 4) begin
              if (!have_previous) begin
                reference = now;
                have_previous = 1'b1;
                period_count = 0;
              end else if (period_count + 1 == ((s.periods == 0) ? 1 : s.periods)) begin
                produce = 1'b1;
                raw = now - reference;
                reference = now;
                period_count = 0;
              end else begin
                period_count++;
              end
            end
            if ((s.mode == 5 || s.mode == 6) && gate_open) total++;
          end
        endcase
      end

      if (produce) begin
        result = raw - s.offset;
        if (result > RESULT_MAX || result < RESULT_MIN) begin
          r.overrange++;
        end else begin
          r.count++;
          r.sum = r.sum + 128'(result);
          r.squares = r.squares + 128'($signed(128'(result)) * $signed(128'(result)));
          if (result < r.minimum) r.minimum = result;
          if (result > r.maximum) r.maximum = result;
          if (r.count == limit) begin
            r.limit_reached = 1'b1;
            r.end_time = now;
            break;
          end
        end
      end
    end
    return r;
  endfunction

  // Time from the first horizon, across a wrap of the time format
  function automatic longint relative_time(input logic [TIME_WIDTH-1:0] at);
    logic [63:0] difference;
    difference = ({6'd0, at} - {6'd0, horizon_base}) & {6'd0, TIME_MASK};
    return longint'(difference);
  endfunction

  function automatic longint signed_48(input logic [31:0] low, input logic [31:0] high);
    return longint'($signed({high[15:0], low}));
  endfunction

  // Read the snapshot and compare it with the model
  task automatic check_context(input int context_index, input string phase);
    logic [31:0] word[0:35];
    longint start_time;
    longint end_time;
    results_t r;
    bit host_end;
    logic [127:0] sum;
    logic [127:0] squares;
    for (int index = 0; index <= 18; index++) begin
      read_register(context_index, 8'(`HL_MSR_SNAP_STATUS + 4 * index), word[index]);
    end
    start_time = relative_time({word[14][25:0], word[13]});
    end_time = relative_time({word[16][25:0], word[15]});
    host_end = word[0][`HL_MSR_STATUS_HOST];
    snapshots++;
    if (host_end) begin
      r = model_run(settings[context_index], start_time, 1'b1, end_time);
      if (r.limit_reached) begin
        $error("%s context %0d: ended by the host at %0d, the model reached the limit at %0d", phase,
               context_index, end_time, r.end_time);
        errors++;
      end
    end else begin
      r = model_run(settings[context_index], start_time, 1'b0, 0);
      if (!word[0][`HL_MSR_STATUS_LIMIT] || !r.limit_reached || r.end_time != end_time) begin
        $error("%s context %0d: status %h end %0d, the model ends at %0d (limit %0d)", phase, context_index,
               word[0], end_time, r.end_time, r.limit_reached);
        errors++;
      end
    end
    sum = 128'($signed({word[4], word[3], word[2]}));
    squares = {32'd0, word[8], word[7], word[6], word[5]};
    if (word[1] != 32'(r.count) || sum != r.sum || squares != r.squares ||
        (r.count != 0 && (signed_48(word[9], word[10]) != r.minimum || signed_48(word[11], word[12]) != r.maximum)) ||
        word[18] != 32'(r.overrange) || word[17] != 0) begin
      $error("%s context %0d mode %0d from %0d to %0d: count %0d sum %h squares %h min %0d max %0d overrange %0d lost %0d, expected %0d %h %h %0d %0d %0d 0",
             phase, context_index, settings[context_index].mode, start_time, end_time, word[1], sum, squares,
             signed_48(word[9], word[10]), signed_48(word[11], word[12]), word[18], word[17],
             r.count, r.sum, r.squares, r.minimum, r.maximum, r.overrange);
      errors++;
    end else begin
      $display("tb_hl_msr: %s context %0d mode %0d: %0d results, %0d out of range, ended by %s", phase,
               context_index, settings[context_index].mode, r.count, r.overrange, host_end ? "the host" : "the limit");
    end
  endtask

  // Run all eight contexts, stop some from the host, and check every snapshot
  task automatic run_phase(input string phase, input int stop_after, input bit allow_far);
    logic [31:0] status;
    bit done[CONTEXTS];
    int pending;
    longint deadline;
    for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
      settings[context_index] = draw_settings(context_index, allow_far);
      start_context(context_index);
      done[context_index] = 1'b0;
    end
    deadline = bus_clock + stop_after;
    pending = CONTEXTS;
    while (pending != 0) begin
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        if (done[context_index]) continue;
        if (bus_clock > deadline && settings[context_index].host_stop) begin
          write_register(context_index, `HL_MSR_CTX_CONTROL, 32'd1 << `HL_MSR_CONTROL_STOP);
          settings[context_index].host_stop = 1'b0;
        end
        read_register(context_index, `HL_MSR_CTX_STATUS, status);
        if (status[`HL_MSR_STATUS_DONE]) begin
          done[context_index] = 1'b1;
          pending--;
          check_context(context_index, phase);
        end else if (bus_clock > deadline + 4000) begin
          write_register(context_index, `HL_MSR_CTX_CONTROL, 32'd1 << `HL_MSR_CONTROL_STOP);
        end
      end
    end
  endtask

  // Soft reset in mid-run, then an access in the first clock after it
  task automatic check_soft_reset();
    logic [31:0] value;
    bit error;
    longint start;
    longint finish;
    settings[0] = draw_settings(0, 1'b0);
    settings[0].limit = 0;
    start_context(0);
    repeat (300) @(negedge clk);
    soft_reset_pulse(start, finish);
    access(1'b0, 0, `HL_MSR_CTX_STATUS, 32'd0, value, error);
    if (value != 0 || error) begin
      $error("soft reset: status %h after the reset", value);
      errors++;
    end
    read_register(0, `HL_MSR_SNAP_COUNT, value);
    if (value != 0) begin
      $error("soft reset: snapshot count %0d after the reset", value);
      errors++;
    end
    read_register(0, `HL_MSR_CTX_MODE, value);
    if (value != 32'(settings[0].mode)) begin
      $error("soft reset: mode %0d not kept", value);
      errors++;
    end
    $display("tb_hl_msr: soft reset in mid-run cleared the context and kept its settings");
  endtask

  // A stop before the run has begun, and a start during a run
  task automatic check_control();
    logic [31:0] value;
    logic [31:0] start_low;
    logic [31:0] end_low;
    settings[0] = draw_settings(0, 1'b0);
    settings[0].limit = 0;
    start_context(0);
    write_register(0, `HL_MSR_CTX_CONTROL, 32'd1 << `HL_MSR_CONTROL_STOP);
    do read_register(0, `HL_MSR_CTX_STATUS, value); while (!value[`HL_MSR_STATUS_DONE]);
    read_register(0, `HL_MSR_SNAP_COUNT, value);
    read_register(0, `HL_MSR_SNAP_START_LO, start_low);
    read_register(0, `HL_MSR_SNAP_END_LO, end_low);
    if (value != 0 || start_low != end_low) begin
      $error("early stop: %0d results, start %h end %h", value, start_low, end_low);
      errors++;
    end
    check_context(0, "early stop");

    settings[1] = draw_settings(1, 1'b0);
    settings[1].limit = 0;
    start_context(1);
    repeat (200) @(negedge clk);
    write_register(1, `HL_MSR_CTX_MODE, 32'((settings[1].mode + 1) % 7));
    write_register(1, `HL_MSR_CTX_CONTROL, 32'd1 << `HL_MSR_CONTROL_START);
    repeat (200) @(negedge clk);
    write_register(1, `HL_MSR_CTX_CONTROL, 32'd3);
    do read_register(1, `HL_MSR_CTX_STATUS, value); while (!value[`HL_MSR_STATUS_DONE]);
    check_context(1, "start during a run");
    write_register(1, `HL_MSR_CTX_CONTROL, 32'd1 << `HL_MSR_CONTROL_STOP);
    read_register(1, `HL_MSR_CTX_STATUS, value);
    if (value[`HL_MSR_STATUS_RUNNING]) begin
      $error("stop without a run started one");
      errors++;
    end
  endtask

  // Unlisted offsets answer SLVERR
  task automatic check_unmapped();
    logic [31:0] value;
    bit error;
    access(1'b0, 3, 8'h2C, 32'd0, value, error);
    if (!error) begin
      $error("offset 0x2C not refused");
      errors++;
    end
    access(1'b1, 5, 8'h8C, 32'd1, value, error);
    if (!error) begin
      $error("offset 0x8C not refused");
      errors++;
    end
    access(1'b0, 7, `HL_MSR_CTX_OFFSET_HI, 32'd0, value, error);
    if (error) begin
      $error("offset register refused");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    horizon_base = (seed % 2 == 0) ? (TIME_MASK - TIME_WIDTH'(40000 * PERIOD)) : TIME_WIDTH'({$urandom, $urandom});
    bus_reset_lanes();
    draw_stimulus();
    draw_delivery();
    $display("tb_hl_msr: seed %0d, time base %h, %0d and %0d edges on channels 0 and 15, first clocks %0d %0d", seed, horizon_base, event_time[0].size(), event_time[15].size(), event_cycle[0][0], event_cycle[0][1]);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_unmapped();
    check_control();
    run_phase("normal rate", 6000, 1'b0);
    run_phase("long windows", 3000, 1'b1);
    while (bus_clock < BURST_FROM) @(negedge clk);
    run_phase("capture limit", 5000, 1'b0);
    run_phase("after the burst", 6000, 1'b1);
    check_soft_reset();
    while (bus_clock < QUIET_FROM) @(negedge clk);

    errors += unit_errors;
    $display("tb_hl_msr: %0d events delivered, %0d interrupts, %0d clocks", bus_events, interrupts, bus_clock);
    if (interrupts != snapshots) begin
      $error("tb_hl_msr: %0d interrupts for %0d snapshots", interrupts, snapshots);
      errors++;
    end
    if (errors != 0) begin
      $error("tb_hl_msr: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_hl_msr: PASSED");
    $finish;
  end

endmodule
