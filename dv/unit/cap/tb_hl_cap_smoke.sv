// Capture smoke test

`timescale 1ns / 1ps

`include "hl_defs.vh"

module tb_hl_cap_smoke;

  localparam int LINES = `HL_LINES;
  localparam int TAPS = `HL_TAPS;
  localparam int CODE_WIDTH = `HL_CODE_WIDTH;
  localparam int GUARD_WIDTH = `HL_GUARD_WIDTH;
  localparam int LATENCY = `HL_CAP_LATENCY;
  localparam int LAST_CYCLE = 260;

  typedef struct {
    bit       falling;
    bit       held;
    bit       version;
    int       code[LINES];
    bit [3:0] late;
    int       source[LINES];
    bit       missing;
  } edge_t;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          flush = 1'b0;
  logic  [       LINES*TAPS-1:0] tap_data = '0;
  logic                          apply_token = 1'b0;
  logic                          pending_enable = 1'b0;
  logic                          table_ready = 1'b1;
  logic                          active_version = 1'b0;
  logic  [ LINES*CODE_WIDTH-1:0] active_window;
  logic  [LINES*GUARD_WIDTH-1:0] active_guard;
  logic                          cal_enable = 1'b0;
  logic                          cal_falling = 1'b0;

  // Stimulus and expectations by cycle
  logic  [       LINES*TAPS-1:0] samples               [int];
  bit                            tokens                [int];
  bit                            token_enable          [int];
  bit                            flushes               [int];
  int                            windows               [int];
  bit                            versions              [int];
  bit                            cal_enables           [int];
  bit                            cal_fallings          [int];

  edge_t                         expected_edges        [int];
  bit                            expected_tokens       [int];
  int                            expected_misses       [int];
  int                            expected_cal_codes    [int] [int];

  int                            cycle = -1;
  int                            errors = 0;
  int                            checks = 0;

  `include "hl_cap_instance.svh"

  always #5 clk = !clk;

  // Build a line from two steps: taps up to first hold start, up to second the inverse
  function automatic logic [TAPS-1:0] steps(int first, int second, bit start);
    logic [TAPS-1:0] taps;
    for (int tap = 0; tap < TAPS; tap++) begin
      taps[tap] = (tap <= first || tap > second) ? start : !start;
    end
    return taps;
  endfunction

  function automatic logic [TAPS-1:0] rising_at(int code);
    return steps(code, TAPS - 1, 1'b1);
  endfunction

  function automatic logic [TAPS-1:0] falling_at(int code);
    return steps(code, TAPS - 1, 1'b0);
  endfunction

  function automatic logic [LINES*TAPS-1:0] all_lines(logic [TAPS-1:0] taps);
    return {LINES{taps}};
  endfunction

  function automatic void set_line(int at, int line, logic [TAPS-1:0] taps);
    if (!samples.exists(at)) samples[at] = '0;
    samples[at][line*TAPS+:TAPS] = taps;
  endfunction

  function automatic edge_t make_edge(bit falling, bit held, bit version, int code0, int code1,
                                      int code2, int code3, bit [3:0] late, int source0,
                                      int source1, int source2, int source3, bit missing);
    edge_t expected;
    expected.falling = falling;
    expected.held = held;
    expected.version = version;
    expected.code = '{code0, code1, code2, code3};
    expected.late = late;
    expected.source = '{source0, source1, source2, source3};
    expected.missing = missing;
    return expected;
  endfunction

  function automatic edge_t plain_edge(bit falling, bit held, bit version, int code);
    return make_edge(falling, held, version, code, code, code, code, 4'b0000, 0, 1, 2, 3, 1'b0);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Compare one cycle of outputs
  task automatic check_outputs();
    int expected_miss;

    checks++;
    if (expected_edges.exists(cycle)) begin
      edge_t expected = expected_edges[cycle];
      if (!edge_valid) begin
        fail("expected an edge, none on the outputs");
      end else begin
        if (edge_falling !== expected.falling) fail($sformatf("edge_falling %b", edge_falling));
        if (edge_held !== expected.held) fail($sformatf("edge_held %b", edge_held));
        if (edge_version !== expected.version) fail($sformatf("edge_version %b", edge_version));
        if (edge_late !== expected.late)
          fail($sformatf("edge_late %b, expected %b", edge_late, expected.late));
        if (edge_missing !== expected.missing) fail($sformatf("edge_missing %b", edge_missing));
        for (int line = 0; line < LINES; line++) begin
          if (int'(edge_code[line*CODE_WIDTH+:CODE_WIDTH]) !== expected.code[line]) begin
            fail($sformatf(
                 "line %0d code %0d, expected %0d",
                 line,
                 edge_code[line*CODE_WIDTH+:CODE_WIDTH],
                 expected.code[line]
                 ));
          end
          if (int'(edge_source[line*2+:2]) !== expected.source[line]) begin
            fail($sformatf(
                 "line %0d source %0d, expected %0d",
                 line,
                 edge_source[line*2+:2],
                 expected.source[line]
                 ));
          end
        end
      end
    end else if (edge_valid !== 1'b0) begin
      fail("unexpected edge");
    end

    if (token_out !== expected_tokens.exists(cycle)) begin
      fail($sformatf("token_out %b", token_out));
    end

    expected_miss = expected_misses.exists(cycle) ? expected_misses[cycle] : 0;
    if (int'(miss_count) !== expected_miss) begin
      fail($sformatf("miss_count %0d, expected %0d", miss_count, expected_miss));
    end

    for (int line = 0; line < LINES; line++) begin
      bit hit = expected_cal_codes.exists(cycle) && expected_cal_codes[cycle].exists(line);
      if (cal_hit_valid[line] !== hit) begin
        fail($sformatf("cal_hit_valid[%0d] %b", line, cal_hit_valid[line]));
      end else if (hit && int'(cal_hit_code[line*CODE_WIDTH+:CODE_WIDTH]) !== expected_cal_codes[cycle][line]) begin
        fail($sformatf(
             "cal_hit_code[%0d] %0d, expected %0d",
             line,
             cal_hit_code[line*CODE_WIDTH+:CODE_WIDTH],
             expected_cal_codes[cycle][line]
             ));
      end
    end
  endtask

  // Expectations worked out by hand from the capture rules
  initial begin
    // Edge while disabled, then enable
    samples[2] = all_lines(rising_at(10));
    tokens[5] = 1'b1;
    token_enable[5] = 1'b1;
    expected_tokens[5+LATENCY] = 1'b1;

    // One rising edge on every line, seen again in the dead sample after
    samples[20] = all_lines(rising_at(10));
    samples[21] = all_lines(rising_at(140));
    expected_edges[20+LATENCY] = plain_edge(1'b0, 1'b0, 1'b0, 10);

    // Late and missing lines
    set_line(40, 0, rising_at(5));
    set_line(41, 0, rising_at(135));
    set_line(41, 1, rising_at(3));
    expected_edges[40+LATENCY] = make_edge(1'b0, 1'b0, 1'b0, 5, 3, 5, 3, 4'b1010, 0, 1, 0, 1, 1'b1);

    // Two edges of one sample, rising older, with a token right behind
    for (int at = 55; at < 66; at++) versions[at] = 1'b1;
    samples[60] = all_lines(steps(19, 49, 1'b0));
    tokens[61] = 1'b1;
    token_enable[61] = 1'b1;
    expected_edges[60+LATENCY] = plain_edge(1'b0, 1'b0, 1'b1, 49);
    expected_edges[60+LATENCY+1] = plain_edge(1'b1, 1'b1, 1'b1, 19);
    expected_tokens[61+LATENCY+1] = 1'b1;

    // Two edges of one sample, falling older
    samples[80] = all_lines(steps(19, 49, 1'b1));
    expected_edges[80+LATENCY] = plain_edge(1'b1, 1'b0, 1'b0, 49);
    expected_edges[80+LATENCY+1] = plain_edge(1'b0, 1'b1, 1'b0, 19);

    // Equal keys, rising first
    set_line(100, 0, steps(10, 20, 1'b1));
    set_line(100, 1, steps(10, 20, 1'b0));
    expected_edges[100+LATENCY] =
        make_edge(1'b0, 1'b0, 1'b0, 10, 20, 10, 20, 4'b0000, 0, 1, 0, 1, 1'b1);
    expected_edges[100+LATENCY+1] =
        make_edge(1'b1, 1'b1, 1'b0, 20, 10, 20, 10, 4'b0000, 0, 1, 0, 1, 1'b1);

    // Guard narrows the window after a transition below it in a dead sample
    for (int at = 115; at < 135; at++) windows[at] = 140;
    samples[120] = all_lines(falling_at(50));
    samples[122] = all_lines(falling_at(5));
    samples[123] = all_lines(falling_at(135));
    samples[130] = all_lines(falling_at(135));
    expected_edges[120+LATENCY] = plain_edge(1'b1, 1'b0, 1'b0, 50);
    expected_edges[130+LATENCY] = plain_edge(1'b1, 1'b0, 1'b0, 135);

    // Window misses of both polarities
    for (int at = 145; at < 155; at++) windows[at] = 100;
    set_line(150, 0, rising_at(120));
    set_line(150, 1, falling_at(130));
    set_line(151, 0, rising_at(125));
    set_line(151, 1, falling_at(131));
    set_line(151, 2, rising_at(110));
    expected_misses[150+LATENCY] = 2;
    expected_misses[151+LATENCY] = 1;

    // Calibration hits on a disabled channel
    tokens[160] = 1'b1;
    token_enable[160] = 1'b0;
    expected_tokens[160+LATENCY] = 1'b1;
    for (int at = 165; at < 180; at++) cal_enables[at] = 1'b1;
    cal_fallings[175] = 1'b1;
    set_line(170, 0, rising_at(7));
    set_line(170, 1, {{(TAPS - 61) {1'b0}}, {20{1'b1}}, {20{1'b0}}, {21{1'b1}}});
    set_line(171, 0, rising_at(137));
    set_line(171, 1, rising_at(10));
    set_line(171, 2, rising_at(50));
    set_line(175, 3, falling_at(33));
    expected_cal_codes[170+LATENCY][0] = 7;
    expected_cal_codes[170+LATENCY][1] = 20;
    expected_cal_codes[171+LATENCY][1] = 10;
    expected_cal_codes[171+LATENCY][2] = 50;
    expected_cal_codes[175+LATENCY][3] = 33;
    tokens[185] = 1'b1;
    token_enable[185] = 1'b1;
    expected_tokens[185+LATENCY] = 1'b1;

    // Flush drops an edge and a token in flight and forgets the flushed sample
    for (int at = 200; at < 207; at++) windows[at] = 140;
    samples[200] = all_lines(rising_at(10));
    tokens[201] = 1'b1;
    token_enable[201] = 1'b1;
    flushes[203] = 1'b1;
    samples[203] = all_lines(rising_at(3));
    samples[204] = all_lines(rising_at(135));
    expected_edges[204+LATENCY] = plain_edge(1'b0, 1'b0, 1'b0, 135);

    // Single bubbles vanish
    samples[220] = all_lines(rising_at(30));
    samples[220][10] = 1'b0;
    samples[220][TAPS+40] = 1'b1;
    expected_edges[220+LATENCY] = plain_edge(1'b0, 1'b0, 1'b0, 30);

    // Disable for the idle check
    tokens[235] = 1'b1;
    token_enable[235] = 1'b0;
    expected_tokens[235+LATENCY] = 1'b1;
  end

  // Drive each cycle after its edge and check at the falling edge
  initial begin
    $display("tb_hl_cap_smoke: reset");
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    while (cycle < LAST_CYCLE) begin
      @(posedge clk);
      cycle++;
      #1;
      tap_data = samples.exists(cycle) ? samples[cycle] : '0;
      apply_token = tokens.exists(cycle);
      pending_enable = token_enable.exists(cycle) ? token_enable[cycle] : 1'b0;
      flush = flushes.exists(cycle);
      active_version = versions.exists(cycle) ? versions[cycle] : 1'b0;
      cal_enable = cal_enables.exists(cycle) ? cal_enables[cycle] : 1'b0;
      cal_falling = cal_fallings.exists(cycle) ? cal_fallings[cycle] : 1'b0;
      for (int line = 0; line < LINES; line++) begin
        active_window[line*CODE_WIDTH+:CODE_WIDTH] =
            CODE_WIDTH'(windows.exists(cycle) ? windows[cycle] : `HL_TAPS);
        active_guard[line*GUARD_WIDTH+:GUARD_WIDTH] = `HL_GUARD_DEFAULT;
      end

      @(negedge clk);
      check_outputs();
      if (cycle % 50 == 0) begin
        $display("tb_hl_cap_smoke: cycle %0d, %0d errors", cycle, errors);
      end
      if (cycle == 6 && active_enable !== 1'b1) fail("active_enable not set by the token");
      if (cycle > 220 && cycle <= 220 + LATENCY && busy !== 1'b1)
        fail("busy low with an edge inside");
      if (cycle > 228 && cycle < 235 && busy !== 1'b1)
        fail("busy low with a live sample in the tap stage");
      if (cycle == LAST_CYCLE && busy !== 1'b0) fail("busy while disabled and drained");
    end

    if (errors == 0) begin
      $display("tb_hl_cap_smoke: PASS (%0d cycles checked)", checks);
    end else begin
      $fatal(1, "tb_hl_cap_smoke: FAIL (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    active_window = {LINES{`HL_WINDOW_RESET}};
    active_guard  = {LINES{`HL_GUARD_DEFAULT}};
  end

endmodule
