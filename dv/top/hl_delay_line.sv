// Delay-line macro model

`timescale 1ps/1fs

module hl_delay_line #(
  parameter int  CHANNELS = 16,
  parameter int  SEED = 1,
  parameter real MISMATCH = 0.30,
  parameter real SKEW_MAX = 20.0
) (
  input  logic                        clk,
  input  logic [CHANNELS-1:0]         cal_select,
  output logic [CHANNELS*4*192-1:0]   tap_data
);

  localparam int  LINES = 4;
  localparam int  TAPS = 192;
  localparam real PERIOD = 1.0e6 / 480.0;
  localparam real TAP_NOMINAL = 16.0;
  localparam real BUBBLE_WINDOW = 2.0;
  // The line input switches source this long after the clock edge that changes cal_select
  localparam real SWITCH_DELAY = 150.0;

  typedef struct {
    real time_ps;
    bit  level;
  } edge_t;

  // Delays, skews and scale
  real delay [CHANNELS][LINES][TAPS];
  real cumulative [CHANNELS][LINES][TAPS];
  real skew [CHANNELS][LINES];
  real saved_delay [CHANNELS][LINES][TAPS];
  real saved_skew [CHANNELS][LINES];
  real scale = 1.0;

  // Input waveforms and the calibration source, level before the oldest kept edge
  edge_t input_edges [CHANNELS][$];
  edge_t cal_edges [$];
  bit    input_base [CHANNELS];
  bit    cal_base;

  // Calibration source toggles every cal_interval_min to cal_interval_max periods
  real cal_interval_min = 1.0;
  real cal_interval_max = 8.0;

  // Optional quiet gaps: after each burst of cal_burst_toggles[i] toggles, in turn, the source
  // waits cal_gap_min to cal_gap_max periods
  int  cal_burst_toggles [$];
  int  cal_burst_index = 0;
  int  cal_burst_done = 0;
  real cal_gap_min = 0.0;
  real cal_gap_max = 0.0;

  // Source switch of each line input: time of each cal_select change and the level after it
  edge_t switches [CHANNELS][$];
  bit    switch_base [CHANNELS];
  logic [CHANNELS-1:0] select_seen = '0;

  // Sample numbering and logs
  longint sample = -1;
  longint origin = 0;
  bit     origin_set = 0;
  int     log_file = 0;
  longint bubbles = 0;
  longint logged_samples = 0;

  longint unsigned random_state;
  bit              drawn = 0;

  function automatic longint unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic real uniform();
    return real'(next_random() >> 11) / 9007199254740992.0;
  endfunction

  function automatic real sample_time(longint index);
    return real'(index) * PERIOD;
  endfunction

  // Draw delays and skews for a seed
  function automatic void draw(int seed);
    drawn = 1;
    random_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'h0000_0100_0000_01B3);
    repeat (8) void'(next_random());
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < LINES; line++) begin
        real total;
        total = 0.0;
        for (int tap = 0; tap < TAPS; tap++) begin
          delay[channel][line][tap] = TAP_NOMINAL * (1.0 + MISMATCH * (2.0 * uniform() - 1.0));
          total += delay[channel][line][tap];
        end
        for (int tap = 0; tap < TAPS; tap++)
          delay[channel][line][tap] = delay[channel][line][tap] * TAP_NOMINAL * TAPS / total;
        skew[channel][line] = SKEW_MAX * uniform();
      end
      input_base[channel] = 0;
      switch_base[channel] = 0;

      // Drawn per channel as before the source was shared, so the lines keep their delays
      if (channel == 0) cal_base = next_random() & 1;
      else void'(next_random());
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < LINES; line++) begin
        saved_skew[channel][line] = skew[channel][line];
        for (int tap = 0; tap < TAPS; tap++) saved_delay[channel][line][tap] = delay[channel][line][tap];
      end
    end
    accumulate();
  endfunction

  function automatic void accumulate();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < LINES; line++) begin
        real sum;
        sum = 0.0;
        for (int tap = 0; tap < TAPS; tap++) begin
          sum += delay[channel][line][tap];
          cumulative[channel][line][tap] = sum;
        end
      end
    end
  endfunction

  // Draw for the parameter unless the testbench has drawn first
  initial if (!drawn) draw(SEED);

  // Give every channel the lines of channel 0, or restore the drawn lines
  function automatic void mirror(bit enable);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < LINES; line++) begin
        int from = enable ? 0 : channel;
        skew[channel][line] = saved_skew[from][line];
        for (int tap = 0; tap < TAPS; tap++) delay[channel][line][tap] = saved_delay[from][line][tap];
      end
    end
    accumulate();
    log_delays();
  endfunction

  // True when no tap of any line samples within the bubble window of a time
  function automatic bit clear_of_taps(int channel, real time_ps);
    real absolute = time_ps + sample_time(origin);
    for (longint index = longint'($floor(absolute / PERIOD)); index < longint'($floor(absolute / PERIOD)) + 4; index++) begin
      for (int line = 0; line < LINES; line++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          real at = sample_time(index) - skew[channel][line] - scale * cumulative[channel][line][tap];
          if (at - absolute < BUBBLE_WINDOW + 0.01 && absolute - at < BUBBLE_WINDOW + 0.01) return 0;
        end
      end
    end
    return 1;
  endfunction

  // Run-time controls
  function automatic void set_scale(real value);
    if (value < 0.75 || value > 1.5) $error("delay line: PVT scale %f out of range", value);
    scale = value;
    if (log_file != 0) $fdisplay(log_file, "S %0d %.6f", sample - origin, value);
  endfunction

  function automatic void set_skew(int channel, int line, real value);
    skew[channel][line] = value;
    log_delays();
  endfunction

  function automatic void open_log(string path);
    log_file = $fopen(path, "w");
    if (log_file == 0) $fatal(1, "delay line: cannot write %s", path);
    $fdisplay(log_file, "P %.9f %0d", PERIOD, CHANNELS);
    $fdisplay(log_file, "S 0 %.6f", scale);
    log_delays();
  endfunction

  function automatic void log_delays();
    if (log_file == 0) return;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int line = 0; line < LINES; line++) begin
        string text;
        text = $sformatf("D %0d %0d %0d %.6f", sample - origin, channel, line, skew[channel][line]);
        for (int tap = 0; tap < TAPS; tap++) text = {text, $sformatf(" %.6f", delay[channel][line][tap])};
        $fdisplay(log_file, "%s", text);
      end
    end
  endfunction

  function automatic void close_log();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endfunction

  // Number samples from this one, the block's edge 0
  function automatic void set_origin(longint index);
    origin = index;
    origin_set = 1;
  endfunction

  function automatic longint current_sample();
    return sample;
  endfunction

  // Time of a sample in the block's numbering
  function automatic real edge_time(longint index);
    return sample_time(index + origin);
  endfunction

  function automatic bit current_level(int channel);
    if (input_edges[channel].size() == 0) return input_base[channel];
    return input_edges[channel][$].level;
  endfunction

  // Append an input edge, time in ps in the block's numbering
  function automatic void add_edge(int channel, real time_ps, bit level);
    edge_t item;
    real absolute = time_ps + sample_time(origin);
    if (absolute <= sample_time(sample)) $error("delay line: edge at %f ps is in the past", time_ps);
    if (input_edges[channel].size() > 0 && input_edges[channel][$].time_ps >= absolute)
      $error("delay line: channel %0d edges out of order at %f ps", channel, time_ps);
    if (level == current_level(channel)) $error("delay line: channel %0d edge does not change level", channel);
    item.time_ps = absolute;
    item.level = level;
    input_edges[channel].push_back(item);
    if (log_file != 0)
      $fdisplay(log_file, "E %0d %0d %.6f %0d in", channel, !level, time_ps,
                longint'($ceil(absolute / PERIOD)) - origin);
  endfunction

  // Level and bubble of one tap
  function automatic bit level_at(ref edge_t edges[$], input bit base, input real at, inout int index,
                                  output bit near);
    while (index >= 0 && edges[index].time_ps > at) index--;
    near = 0;
    if (index >= 0 && at - edges[index].time_ps < BUBBLE_WINDOW) near = 1;
    if (index + 1 < edges.size() && edges[index + 1].time_ps - at < BUBBLE_WINDOW) near = 1;
    return (index >= 0) ? edges[index].level : base;
  endfunction

  // Keep the calibration source ahead of the lines
  function automatic void extend_cal(real horizon);
    edge_t item;
    real last = cal_edges.size() > 0 ? cal_edges[$].time_ps : sample_time(sample);
    bit  level = cal_edges.size() > 0 ? cal_edges[$].level : cal_base;
    while (last < horizon) begin
      if (cal_burst_toggles.size() > 0 && cal_burst_done >= cal_burst_toggles[cal_burst_index]) begin
        last += PERIOD * (cal_gap_min + (cal_gap_max - cal_gap_min) * uniform());
        cal_burst_index = (cal_burst_index + 1) % cal_burst_toggles.size();
        cal_burst_done = 0;
      end else begin
        last += PERIOD * (cal_interval_min + (cal_interval_max - cal_interval_min) * uniform());
      end
      cal_burst_done++;
      level = !level;
      item.time_ps = last;
      item.level = level;
      cal_edges.push_back(item);
      if (log_file != 0 && origin_set) $fdisplay(log_file, "C %.6f %0d", last - sample_time(origin), level);
    end
  endfunction

  function automatic void set_cal_rate(real low, real high);
    cal_interval_min = low;
    cal_interval_max = high;
    cal_burst_toggles.delete();
  endfunction

  // Bursts of toggles at the set rate, with a quiet gap after each
  function automatic void set_cal_bursts(int toggles [$], real gap_low, real gap_high);
    cal_burst_toggles = toggles;
    cal_burst_index = 0;
    cal_burst_done = 0;
    cal_gap_min = gap_low;
    cal_gap_max = gap_high;
  endfunction

  // Source of a line input at a time: 1 for the calibration source
  function automatic bit on_source(int channel, real at);
    for (int index = switches[channel].size() - 1; index >= 0; index--)
      if (switches[channel][index].time_ps <= at) return switches[channel][index].level;
    return switch_base[channel];
  endfunction

  function automatic void prune(ref edge_t edges[$], inout bit base, input real oldest);
    while (edges.size() > 1 && edges[1].time_ps < oldest) begin
      base = edges[0].level;
      void'(edges.pop_front());
    end
  endfunction

  // True when the line sees one source over its span and no edge of it lies within the bubble window
  bit quiet_level;

  function automatic bit quiet_source(ref edge_t edges[$], input bit base, input real newest, input real oldest,
                                      output bit level);
    level = base;
    for (int index = edges.size() - 1; index >= 0; index--) begin
      if (edges[index].time_ps <= oldest - BUBBLE_WINDOW) begin
        level = edges[index].level;
        return 1;
      end
      if (edges[index].time_ps < newest + BUBBLE_WINDOW) return 0;
    end
    return 1;
  endfunction

  function automatic bit quiet(int channel, real newest, real oldest);
    for (int index = switches[channel].size() - 1; index >= 0; index--)
      if (switches[channel][index].time_ps > oldest - BUBBLE_WINDOW && switches[channel][index].time_ps < newest + BUBBLE_WINDOW)
        return 0;
    if (on_source(channel, newest)) return quiet_source(cal_edges, cal_base, newest, oldest, quiet_level);
    return quiet_source(input_edges[channel], input_base[channel], newest, oldest, quiet_level);
  endfunction

  function automatic string encode(logic [TAPS-1:0] taps);
    string text = taps[0] ? "1" : "0";
    for (int tap = 0; tap < TAPS - 1; tap++)
      if (taps[tap] != taps[tap + 1]) text = {text, $sformatf(":%0d", tap)};
    return text;
  endfunction

  // Sample every line at the clock edge
  logic [CHANNELS*4*192-1:0] taps_next;

  always @(posedge clk) begin
    real now;
    sample++;
    now = sample_time(sample);
    extend_cal(now + 16.0 * PERIOD);

    // A cal_select change seen now was driven from the previous edge on
    if (cal_select !== select_seen) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (cal_select[channel] === select_seen[channel]) continue;
        begin
          edge_t item;
          item.time_ps = sample_time(sample - 1) + SWITCH_DELAY;
          item.level = cal_select[channel];
          switches[channel].push_back(item);
        end
      end
      select_seen = cal_select;
      if (log_file != 0 && origin_set) $fdisplay(log_file, "L %0d %h", sample - 1 - origin, cal_select);
    end

    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [TAPS-1:0] line_taps [LINES];
      automatic bit mixed = 0;
      for (int line = 0; line < LINES; line++) begin
        automatic real top = now - skew[channel][line];
        int  input_index;
        int  cal_index;

        // Fill a line that no edge crosses at one level
        if (quiet(channel, top, top - scale * cumulative[channel][line][TAPS-1])) begin
          line_taps[line] = quiet_level ? '1 : '0;
          taps_next[(channel * LINES + line) * TAPS +: TAPS] = line_taps[line];
          continue;
        end

        input_index = input_edges[channel].size() - 1;
        cal_index = cal_edges.size() - 1;
        for (int tap = 0; tap < TAPS; tap++) begin
          automatic real at = top - scale * cumulative[channel][line][tap];
          bit  near;
          bit  level;
          if (on_source(channel, at)) level = level_at(cal_edges, cal_base, at, cal_index, near);
          else level = level_at(input_edges[channel], input_base[channel], at, input_index, near);
          if (near) begin
            level = next_random() & 1;
            bubbles++;
          end
          line_taps[line][tap] = level;
        end
        taps_next[(channel * LINES + line) * TAPS +: TAPS] = line_taps[line];
        if (line_taps[line] != '0 && line_taps[line] != '1) mixed = 1;
      end
      if (mixed && log_file != 0 && origin_set) begin
        $fdisplay(log_file, "T %0d %0d %s %s %s %s", sample - origin, channel, encode(line_taps[0]),
                  encode(line_taps[1]), encode(line_taps[2]), encode(line_taps[3]));
        logged_samples++;
      end
      prune(input_edges[channel], input_base[channel], now - 4.0 * PERIOD - 1.5 * TAPS * TAP_NOMINAL * 1.5);
      prune(switches[channel], switch_base[channel], now - 4.0 * PERIOD - 1.5 * TAPS * TAP_NOMINAL * 1.5);
    end
    prune(cal_edges, cal_base, now - 4.0 * PERIOD - 1.5 * TAPS * TAP_NOMINAL * 1.5);
    tap_data <= taps_next;
  end

endmodule
