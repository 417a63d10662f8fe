// Delay-line model self-check

`timescale 1ps/1fs

module tb_hl_delay_line;

  localparam int  CHANNELS = 2;
  localparam int  TAPS = 192;
  localparam real PERIOD = 1.0e6 / 480.0;
  localparam int  SAMPLES = 3000;

  logic                        clk = 0;
  logic [CHANNELS-1:0]         cal_select = '0;
  logic [CHANNELS*4*TAPS-1:0]  tap_data;

  int seed = 1;
  int errors = 0;
  longint checked_taps = 0;
  longint skipped_taps = 0;
  longint transitions = 0;
  longint code_errors = 0;

  typedef struct {
    real time_ps;
    bit  level;
  } wave_edge_t;

  wave_edge_t history [CHANNELS][$];

  hl_delay_line #(
    .CHANNELS(CHANNELS),
    .SEED    (7)
  ) u_line (
    .clk       (clk),
    .cal_select(cal_select),
    .tap_data  (tap_data)
  );

  always #(PERIOD / 2.0) clk = !clk;

  // Input level by the definition, from the whole history
  function automatic bit reference_level(int channel, real at, output bit near);
    bit level = 0;
    bit found = 0;
    near = 0;
    for (int index = history[channel].size() - 1; index >= 0; index--) begin
      real distance = history[channel][index].time_ps - at;
      if (distance < 2.0 && distance > -2.0) near = 1;
      if (!found && distance <= 0.0) begin
        level = history[channel][index].level;
        found = 1;
      end
      if (distance < -2.0) break;
    end
    return level;
  endfunction

  function automatic void add(int channel, real time_ps);
    wave_edge_t item;
    bit level = history[channel].size() > 0 ? !history[channel][$].level : 1'b1;
    item.time_ps = time_ps;
    item.level = level;
    history[channel].push_back(item);
    u_line.add_edge(channel, time_ps, level);
  endfunction

  // Check one presented sample against the definition
  task automatic check_sample(longint index);
    real now = index * PERIOD;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < 4; line++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          bit near;
          real at = now - u_line.skew[channel][line] - u_line.scale * u_line.cumulative[channel][line][tap];
          bit expected = reference_level(channel, at, near);
          bit observed = tap_data[(channel * 4 + line) * TAPS + tap];
          if (near) begin
            skipped_taps++;
            continue;
          end
          checked_taps++;
          if (observed !== expected) begin
            errors++;
            if (errors < 10)
              $error("sample %0d channel %0d line %0d tap %0d: %b, expected %b", index, channel, line, tap,
                     observed, expected);
          end
        end
      end
    end
  endtask

  // Check the code of an isolated rising edge with no mismatch spread
  task automatic check_code(longint index, int channel, real age);
    int code = -1;
    int nominal;
    for (int tap = 0; tap < TAPS - 1; tap++)
      if (tap_data[channel * 4 * TAPS + tap] && !tap_data[channel * 4 * TAPS + tap + 1]) code = tap;
    nominal = int'($floor((age - u_line.skew[channel][0]) / (16.0 * u_line.scale))) - 1;
    transitions++;
    if (code < 0 || code - nominal > 30 || nominal - code > 30) begin
      code_errors++;
      $error("sample %0d: rising edge %f ps old shows at code %0d, near %0d expected", index, age, code, nominal);
    end
  endtask

  initial begin
    real next_edge [CHANNELS];
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("delay line: self-check, seed %0d", seed);

    @(posedge clk);
    u_line.set_origin(0);
    for (int channel = 0; channel < CHANNELS; channel++) next_edge[channel] = 3.0 * PERIOD + 100.0 * channel;

    for (longint index = 1; index <= SAMPLES; index++) begin
      // Schedule edges a few samples ahead
      for (int channel = 0; channel < CHANNELS; channel++) begin
        while (next_edge[channel] < (index + 6) * PERIOD) begin
          add(channel, next_edge[channel]);
          next_edge[channel] += 30.0 + ($urandom % 9000);
        end
      end
      if (index == SAMPLES / 3) begin
        $display("delay line: scale 0.75 at sample %0d", index);
        u_line.set_scale(0.75);
      end
      if (index == 2 * SAMPLES / 3) begin
        $display("delay line: scale 1.5 at sample %0d", index);
        u_line.set_scale(1.5);
      end
      @(posedge clk);
      #1;
      if (u_line.sample != index) begin
        errors++;
        $error("sample count %0d, expected %0d", u_line.sample, index);
      end
      check_sample(index);
      if (index % 500 == 0) $display("delay line: %0d samples, %0d taps checked, %0d errors", index, checked_taps, errors);
    end

    // Isolated edges at known ages
    for (int step = 0; step < 40; step++) begin
      longint index;
      real age;
      real when;
      index = u_line.sample + 8;
      age = 100.0 + step * 95.0;
      when = index * PERIOD - age;
      if (history[0][$].level) add(0, when - 1.5 * PERIOD);
      add(0, when);
      add(0, when + 3.0 * PERIOD);
      do begin
        @(posedge clk);
        #1;
      end while (u_line.sample < index);
      check_code(index, 0, age);
    end

    // Calibration source
    cal_select = 2'b01;
    repeat (200) @(posedge clk);
    begin
      automatic int changes = 0;
      automatic logic [TAPS-1:0] previous = '0;
      for (int count = 0; count < 200; count++) begin
        @(posedge clk);
        if (tap_data[TAPS-1:0] != previous) changes++;
        previous = tap_data[TAPS-1:0];
      end
      if (changes < 20) begin
        errors++;
        $error("calibration source: line 0 changed in only %0d of 200 samples", changes);
      end
      $display("delay line: calibration source changed line 0 in %0d of 200 samples", changes);
    end

    $display("delay line: %0d taps checked, %0d near an edge, %0d bubbles drawn, %0d code checks",
             checked_taps, skipped_taps, u_line.bubbles, transitions);
    if (u_line.bubbles == 0) begin
      errors++;
      $error("no bubbles drawn");
    end
    if (checked_taps < 1000000) begin
      errors++;
      $error("only %0d taps checked", checked_taps);
    end
    errors += code_errors;
    if (errors == 0) $display("PASS tb_hl_delay_line");
    else $display("FAIL tb_hl_delay_line: %0d errors", errors);
    if (errors != 0) $fatal(1, "delay line self-check failed");
    $finish;
  end

  initial begin
    #(PERIOD * 20000.0);
    $fatal(1, "FAIL tb_hl_delay_line: watchdog");
  end

endmodule
