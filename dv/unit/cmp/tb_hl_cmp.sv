// Compression encoder unit test

`include "hl_defs.vh"

module tb_hl_cmp;

  localparam int TAGS = 40000;
  localparam logic [57:0] TIME_MASK = {58{1'b1}};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic        clear;
  logic        compress;
  logic        release_held;
  logic        in_0_valid;
  logic [63:0] in_0_record;
  logic        in_1_valid;
  logic [63:0] in_1_record;
  logic        in_ready;
  logic        out_0_valid;
  logic [63:0] out_0_record;
  logic        out_1_valid;
  logic [63:0] out_1_record;
  logic [ 1:0] out_saved;
  logic        released;
  logic [ 1:0] held_count;
  logic        oldest_valid;
  logic [31:0] oldest_stamp;
  logic        idle;
  logic [31:0] clock_count = '0;

  always @(posedge clk) clock_count <= clock_count + 1;

  hl_cmp u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .compress    (compress),
      .release_held(release_held),
      .in_0_valid  (in_0_valid),
      .in_0_record (in_0_record),
      .in_1_valid  (in_1_valid),
      .in_1_record (in_1_record),
      .in_time     ((in_1_valid && !in_1_record[63]) ? in_1_record[57:0] : in_0_record[57:0]),
      .in_stamp    (clock_count),
      .in_ready    (in_ready),
      .out_0_valid (out_0_valid),
      .out_0_record(out_0_record),
      .out_1_valid (out_1_valid),
      .out_1_record(out_1_record),
      .out_saved   (out_saved),
      .released    (released),
      .held_count  (held_count),
      .oldest_valid(oldest_valid),
      .oldest_stamp(oldest_stamp),
      .idle        (idle)
  );

  // Count the output kinds and stalls
  int unsigned kind_count[8];
  int unsigned tag_records;
  int unsigned records_out;
  int unsigned records_in;
  int unsigned stall_clocks;
  int unsigned stalls_before;
  int unsigned releases;
  int unsigned released_seen;
  int unsigned errors;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (out_0_valid) begin
        records_out++;
        if (out_0_record[63]) kind_count[out_0_record[62:60]]++;
        else tag_records++;
      end
      if (out_1_valid) begin
        records_out++;
        if (out_1_record[63]) kind_count[out_1_record[62:60]]++;
        else tag_records++;
      end
      if (in_0_valid && in_ready) records_in += in_1_valid ? 2 : 1;
      if (in_0_valid && !in_ready) stall_clocks++;
      if (released) released_seen++;
    end
  end

  // Keep the output of the directed cases
  logic [63:0] captured[$];
  bit capture = 1'b0;

  always @(posedge clk) begin
    if (capture && rst_n && !clear) begin
      if (out_0_valid) captured.push_back(out_0_record);
      if (out_1_valid) captured.push_back(out_1_record);
    end
  end

  function automatic logic [63:0] short_tag(input logic [3:0] channel, input logic [57:0] time_value);
    return {1'b0, 1'b0, channel, time_value};
  endfunction

  function automatic logic [29:0] pair_entry(input logic [3:0] channel, input logic [23:0] delta);
    return {1'b0, 1'b0, channel, delta};
  endfunction

  task automatic expect_captured(input logic [63:0] wanted[$], input string what);
    if (captured != wanted) begin
      $error("tb_hl_cmp: %s: %0d records out, %0d expected", what, captured.size(), wanted.size());
      foreach (captured[index]) $display("tb_hl_cmp:   out %0d %016h", index, captured[index]);
      foreach (wanted[index]) $display("tb_hl_cmp:   expected %0d %016h", index, wanted[index]);
      errors++;
    end
    captured.delete();
  endtask

  // Draw a delta from every class and its bounds
  function automatic logic [57:0] draw_delta();
    int pick = $urandom_range(99);
    if (pick < 40) return 58'($urandom_range(1200));
    if (pick < 50) return 58'(0);
    if (pick < 60) return 58'((1 << 14) - 2 + $urandom_range(3));
    if (pick < 75) return 58'($urandom_range((1 << 24) - 1));
    if (pick < 85) return 58'((1 << 24) - 2 + $urandom_range(3));
    return {$urandom, $urandom} & TIME_MASK;
  endfunction

  logic [57:0] now_time;

  function automatic logic [63:0] next_tag();
    now_time = now_time + draw_delta();
    return {1'b0, 1'($urandom_range(1)), 4'($urandom_range(15)), now_time};
  endfunction

  function automatic logic [63:0] overflow_record(input logic [3:0] channel);
    return {1'b1, `HL_KIND_OVERFLOW, channel, 8'd0, 48'($urandom_range(1000) + 1)};
  endfunction

  // Present one intake clock and wait until it is taken
  // Called at a falling edge, so records can follow each other every clock
  task automatic send(input logic valid_1, input logic [63:0] record_0, input logic [63:0] record_1);
    in_0_valid = 1'b1;
    in_0_record = record_0;
    in_1_valid = valid_1;
    in_1_record = record_1;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_0_valid = 1'b0;
    in_1_valid = 1'b0;
  endtask

  task automatic pulse_release();
    @(negedge clk);
    release_held = 1'b1;
    releases++;
    @(negedge clk);
    release_held = 1'b0;
  endtask

  task automatic run_traffic(int tags, int gap_percent, int loss_percent, int release_percent, int mode_percent);
    @(negedge clk);
    for (int index = 0; index < tags; index++) begin
      int pick = $urandom_range(99);
      if (pick < loss_percent) begin
        logic [63:0] tag = next_tag();
        send(1'b1, overflow_record(tag[61:58]), tag);
      end else if (pick < loss_percent + 1) begin
        send(1'b0, {1'b1, `HL_KIND_ROLLOVER, 28'd0, $urandom}, '0);
      end else begin
        send(1'b0, next_tag(), '0);
      end
      if ($urandom_range(99) < gap_percent) repeat ($urandom_range(6)) @(negedge clk);
      if ($urandom_range(999) < release_percent) pulse_release();
      if ($urandom_range(999) < mode_percent) begin
        @(negedge clk);
        compress = !compress;
      end
    end
  endtask

  task automatic drain(string phase);
    pulse_release();
    repeat (20) @(posedge clk);
    if (!idle) begin
      $error("tb_hl_cmp: %s: encoder not idle after a release", phase);
      errors++;
    end
    if (u_dut.u_hl_cmp_internal_checker.expected.size() != 0) begin
      $error("tb_hl_cmp: %s: %0d records never came out", phase, u_dut.u_hl_cmp_internal_checker.expected.size());
      errors++;
    end
    $display("tb_hl_cmp: %s done, %0d records in, %0d out, %0d tag records, %0d triples, %0d pairs, %0d singles, %0d stalls",
             phase, records_in, records_out, tag_records, kind_count[`HL_KIND_TRIPLE], kind_count[`HL_KIND_PAIR],
             kind_count[`HL_KIND_SINGLE], stall_clocks);
  endtask

  initial begin
    clear = 1'b0;
    compress = 1'b0;
    release_held = 1'b0;
    in_0_valid = 1'b0;
    in_1_valid = 1'b0;
    in_0_record = '0;
    in_1_record = '0;
    now_time = 58'h123_4567_89AB;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    $display("tb_hl_cmp: plain records");
    run_traffic(2000, 20, 5, 5, 0);
    drain("plain");
    if (records_out != records_in) begin
      $error("tb_hl_cmp: plain stream changed the record count");
      errors++;
    end

    $display("tb_hl_cmp: compressed, back to back");
    @(negedge clk);
    compress = 1'b1;
    run_traffic(TAGS, 0, 3, 2, 0);
    drain("back to back");

    $display("tb_hl_cmp: compressed, gaps, flushes and mode changes");
    run_traffic(TAGS / 2, 30, 5, 30, 5);
    @(negedge clk);
    compress = 1'b1;
    drain("mode changes");

    $display("tb_hl_cmp: clear in mid-traffic");
    fork
      run_traffic(4000, 10, 5, 10, 0);
      repeat (8) begin
        repeat ($urandom_range(2000)) @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end
    join
    release_behind_overflow();
    drain("clear");

    // A release in the clock of a take runs after the taken record, which can join the held tag
    $display("tb_hl_cmp: release in the clock of a take");
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    capture = 1'b1;
    send(1'b0, short_tag(4'd1, 58'h40_0000), '0);
    send(1'b0, short_tag(4'd2, 58'h40_0010), '0);
    in_0_valid = 1'b1;
    in_0_record = short_tag(4'd3, 58'h40_0012);
    release_held = 1'b1;
    releases++;
    @(posedge clk);
    if (!in_ready) begin
      $error("tb_hl_cmp: record not taken with the release");
      errors++;
    end
    @(negedge clk);
    in_0_valid = 1'b0;
    release_held = 1'b0;
    repeat (6) @(negedge clk);
    expect_captured('{short_tag(4'd1, 58'h40_0000), {1'b1, `HL_KIND_PAIR, pair_entry(4'd3, 24'h2), pair_entry(4'd2, 24'h10)}},
                    "release with a take");

    // Two held tags, then an overflow record and a wide flagged tag: three records in one step
    $display("tb_hl_cmp: two held tags, then a flagged wide tag");
    stalls_before = stall_clocks;
    send(1'b0, short_tag(4'd4, 58'h40_0013), '0);
    send(1'b0, short_tag(4'd5, 58'h40_0014), '0);
    send(1'b1, {1'b1, `HL_KIND_OVERFLOW, 4'd6, 8'd0, 48'd9}, short_tag(4'd6, 58'h80_0000_0000));
    send(1'b0, short_tag(4'd7, 58'h80_0000_0001), '0);
    send(1'b0, short_tag(4'd8, 58'h80_0000_0002), '0);
    pulse_release();
    repeat (6) @(negedge clk);
    expect_captured('{{1'b1, `HL_KIND_PAIR, pair_entry(4'd5, 24'h1), pair_entry(4'd4, 24'h1)},
                      {1'b1, `HL_KIND_OVERFLOW, 4'd6, 8'd0, 48'd9}, short_tag(4'd6, 58'h80_0000_0000),
                      {1'b1, `HL_KIND_PAIR, pair_entry(4'd8, 24'h1), pair_entry(4'd7, 24'h1)}},
                    "flagged wide tag after two held tags");
    if (stall_clocks == stalls_before) begin
      $error("tb_hl_cmp: the intake never waited for the three records");
      errors++;
    end

    // A release with an overflow record and a short flagged tag: the tag is held by its step
    // and written by the release in the next clock
    $display("tb_hl_cmp: release with an overflow record and a short tag, one tag held");
    send(1'b0, short_tag(4'd9, 58'h80_0000_0003), '0);
    in_0_valid = 1'b1;
    in_0_record = {1'b1, `HL_KIND_OVERFLOW, 4'd10, 8'd0, 48'd4};
    in_1_valid = 1'b1;
    in_1_record = short_tag(4'd10, 58'h80_0000_0005);
    release_held = 1'b1;
    releases++;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_0_valid = 1'b0;
    in_1_valid = 1'b0;
    release_held = 1'b0;
    repeat (6) @(negedge clk);
    expect_captured('{{1'b1, `HL_KIND_SINGLE, 30'd0, pair_entry(4'd9, 24'h1)}, {1'b1, `HL_KIND_OVERFLOW, 4'd10, 8'd0, 48'd4},
                      {1'b1, `HL_KIND_SINGLE, 30'd0, pair_entry(4'd10, 24'h2)}}, "release with a held flagged tag");

    // Two overflow records with wide flagged tags in consecutive intake clocks and a short tag
    // between them. Each flagged tag waits a clock behind the single that its overflow record
    // releases, and the short tag queues behind it and is held in turn.
    $display("tb_hl_cmp: two overflow records with wide tags, a tag held between them");
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    stalls_before = stall_clocks;
    send(1'b0, short_tag(4'd1, 58'h90_0000_0000), '0);
    send(1'b0, short_tag(4'd2, 58'h90_0000_0001), '0);
    send(1'b1, {1'b1, `HL_KIND_OVERFLOW, 4'd3, 8'd0, 48'd5}, short_tag(4'd3, 58'hA0_0000_0000));
    send(1'b0, short_tag(4'd4, 58'hA0_0000_0002), '0);
    send(1'b1, {1'b1, `HL_KIND_OVERFLOW, 4'd5, 8'd0, 48'd6}, short_tag(4'd5, 58'hB0_0000_0000));
    pulse_release();
    repeat (8) @(negedge clk);
    expect_captured('{short_tag(4'd1, 58'h90_0000_0000), {1'b1, `HL_KIND_SINGLE, 30'd0, pair_entry(4'd2, 24'h1)},
                      {1'b1, `HL_KIND_OVERFLOW, 4'd3, 8'd0, 48'd5}, short_tag(4'd3, 58'hA0_0000_0000),
                      {1'b1, `HL_KIND_SINGLE, 30'd0, pair_entry(4'd4, 24'h2)},
                      {1'b1, `HL_KIND_OVERFLOW, 4'd5, 8'd0, 48'd6}, short_tag(4'd5, 58'hB0_0000_0000)},
                    "two overflow records around a held tag");
    if (stall_clocks == stalls_before) begin
      $error("tb_hl_cmp: the intake never waited behind the first flagged tag");
      errors++;
    end
    capture = 1'b0;

    if (released_seen != releases) begin
      $error("tb_hl_cmp: %0d releases, %0d reported", releases, released_seen);
      errors++;
    end
    if (kind_count[`HL_KIND_TRIPLE] == 0 || kind_count[`HL_KIND_PAIR] == 0 || kind_count[`HL_KIND_SINGLE] == 0 ||
        stall_clocks == 0) begin
      $error("tb_hl_cmp: a coded kind or a stall was never seen");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_hl_cmp: FAIL, %0d errors", errors);
    $display("tb_hl_cmp: PASS");
    $finish;
  end

  // Release in the clock of an overflow record and its tag

  localparam logic [2:0] KIND_OVERFLOW = 3'd2;
  localparam logic [2:0] KIND_PAIR = 3'd4;
  localparam logic [2:0] KIND_SINGLE = 3'd5;

  logic [63:0] release_seen[$];
  bit release_collecting = 1'b0;

  always @(posedge clk) begin
    if (release_collecting && out_0_valid) release_seen.push_back(out_0_record);
    if (release_collecting && out_1_valid) release_seen.push_back(out_1_record);
  end

  // Build records from the record and entry layouts of the specification
  function automatic logic [63:0] spec_tag(input logic falling, input logic [3:0] channel, input logic [57:0] value);
    return {1'b0, falling, channel, value};
  endfunction

  function automatic logic [63:0] spec_overflow(input logic [3:0] channel, input logic [47:0] lost);
    return {1'b1, KIND_OVERFLOW, channel, 8'd0, lost};
  endfunction

  function automatic logic [29:0] spec_entry(input logic falling, input logic [3:0] channel, input logic [23:0] delta);
    return {falling, 1'b0, channel, delta};
  endfunction

  function automatic logic [63:0] spec_single(input logic [29:0] first);
    return {1'b1, KIND_SINGLE, 30'd0, first};
  endfunction

  function automatic logic [63:0] spec_pair(input logic [29:0] first, input logic [29:0] second);
    return {1'b1, KIND_PAIR, second, first};
  endfunction

  // Present one intake clock, with the release in the same clock if asked
  task automatic send_clock(input logic valid_1, input logic [63:0] record_0, input logic [63:0] record_1,
                            input logic with_release);
    while (!in_ready) @(negedge clk);
    in_0_valid   = 1'b1;
    in_0_record  = record_0;
    in_1_valid   = valid_1;
    in_1_record  = record_1;
    release_held = with_release;
    if (with_release) releases++;
    @(negedge clk);
    in_0_valid   = 1'b0;
    in_1_valid   = 1'b0;
    release_held = 1'b0;
  endtask

  // The overflow record writes the held tags, its tag is held and the release writes it
  // as a single, so the clock needs three records and the release waits a clock
  task automatic release_behind_overflow();
    logic [57:0] first_time;
    logic [63:0] wanted[$];

    $display("tb_hl_cmp: release in the clock of an overflow record, one and two tags held");
    first_time = 58'h1_2345_6789_ABCD;
    @(negedge clk);
    compress = 1'b1;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    release_seen.delete();
    release_collecting = 1'b1;

    // Send a full tag, then one held tag and the pair with a release
    send_clock(1'b0, spec_tag(1'b0, 4'd1, first_time), '0, 1'b0);
    send_clock(1'b0, spec_tag(1'b0, 4'd3, first_time + 58'd100), '0, 1'b0);
    send_clock(1'b1, spec_overflow(4'd5, 48'd7), spec_tag(1'b1, 4'd5, first_time + 58'd300), 1'b1);

    // Send two short tags, then the pair with a long tag and a release
    send_clock(1'b0, spec_tag(1'b0, 4'd0, first_time + 58'd600), '0, 1'b0);
    send_clock(1'b0, spec_tag(1'b1, 4'd9, first_time + 58'd16983), '0, 1'b0);
    send_clock(1'b1, spec_overflow(4'd12, 48'd1), spec_tag(1'b0, 4'd12, first_time + 58'd33367), 1'b1);
    repeat (10) @(posedge clk);
    release_collecting = 1'b0;

    // Records 0 to 6 of the ring after the clear
    wanted.push_back(spec_tag(1'b0, 4'd1, first_time));
    wanted.push_back(spec_single(spec_entry(1'b0, 4'd3, 24'd100)));
    wanted.push_back(spec_overflow(4'd5, 48'd7));
    wanted.push_back(spec_single(spec_entry(1'b1, 4'd5, 24'd200)));
    wanted.push_back(spec_pair(spec_entry(1'b0, 4'd0, 24'd300), spec_entry(1'b1, 4'd9, 24'd16383)));
    wanted.push_back(spec_overflow(4'd12, 48'd1));
    wanted.push_back(spec_single(spec_entry(1'b0, 4'd12, 24'd16384)));

    // Compare the ring records one by one
    if (release_seen.size() != wanted.size()) begin
      $error("tb_hl_cmp: release behind an overflow record: %0d records out, %0d expected", release_seen.size(),
             wanted.size());
      errors++;
    end
    for (int index = 0; index < wanted.size() && index < release_seen.size(); index++) begin
      if (release_seen[index] !== wanted[index]) begin
        $error("tb_hl_cmp: release behind an overflow record: record %0d is %h, expected %h", index,
               release_seen[index], wanted[index]);
        errors++;
      end
    end
    if (!idle || held_count != 2'd0) begin
      $error("tb_hl_cmp: release behind an overflow record: encoder not idle at the end");
      errors++;
    end
    $display("tb_hl_cmp: release behind an overflow record done, %0d records checked", release_seen.size());
  endtask


  // Directed coding cases
  // A second encoder runs them beside the random traffic, and its output is compared record for
  // record with the stream that the coding procedure of the specification gives.

  logic        case_rst_n = 1'b0;
  logic        case_clear = 1'b0;
  logic        case_compress = 1'b1;
  logic        case_release = 1'b0;
  logic        case_in_0_valid = 1'b0;
  logic [63:0] case_in_0_record = '0;
  logic        case_in_1_valid = 1'b0;
  logic [63:0] case_in_1_record = '0;
  logic        case_in_ready;
  logic        case_out_0_valid;
  logic [63:0] case_out_0_record;
  logic        case_out_1_valid;
  logic [63:0] case_out_1_record;
  logic [ 1:0] case_out_saved;
  logic        case_released;
  logic [ 1:0] case_held_count;
  logic        case_oldest_valid;
  logic [31:0] case_oldest_stamp;
  logic        case_idle;

  hl_cmp u_cases (
      .clk         (clk),
      .rst_n       (case_rst_n),
      .clear       (case_clear),
      .compress    (case_compress),
      .release_held(case_release),
      .in_0_valid  (case_in_0_valid),
      .in_0_record (case_in_0_record),
      .in_1_valid  (case_in_1_valid),
      .in_1_record (case_in_1_record),
      .in_time     ((case_in_1_valid && !case_in_1_record[63]) ? case_in_1_record[57:0] : case_in_0_record[57:0]),
      .in_stamp    (clock_count),
      .in_ready    (case_in_ready),
      .out_0_valid (case_out_0_valid),
      .out_0_record(case_out_0_record),
      .out_1_valid (case_out_1_valid),
      .out_1_record(case_out_1_record),
      .out_saved   (case_out_saved),
      .released    (case_released),
      .held_count  (case_held_count),
      .oldest_valid(case_oldest_valid),
      .oldest_stamp(case_oldest_stamp),
      .idle        (case_idle)
  );

  logic        [63:0] case_written       [ $];
  logic        [63:0] case_expected      [ $];
  logic        [57:0] case_time;
  logic        [63:0] case_tag           [32];
  logic        [57:0] case_delta         [32];
  int unsigned        case_flushes;
  int unsigned        case_released_seen;
  int unsigned        case_errors;
  bit                 cases_done;

  // Slots saved by one record
  function automatic int unsigned case_slots_saved(input logic [63:0] record);
    if (record[63] && record[62:60] == `HL_KIND_TRIPLE) return 2;
    if (record[63] && record[62:60] == `HL_KIND_PAIR) return 1;
    return 0;
  endfunction

  // Collect the output, check the saved slots
  always @(posedge clk) begin
    int unsigned saved;
    if (case_rst_n && !case_clear) begin
      saved = 0;
      if (case_out_0_valid) begin
        case_written.push_back(case_out_0_record);
        saved += case_slots_saved(case_out_0_record);
      end
      if (case_out_1_valid) begin
        case_written.push_back(case_out_1_record);
        saved += case_slots_saved(case_out_1_record);
      end
      if (case_out_saved != 2'(saved)) begin
        $error("tb_hl_cmp: cases: %0d slots saved, %0d reported", saved, case_out_saved);
        case_errors++;
      end
      if (case_released) case_released_seen++;
    end
  end

  // Record layouts of the specification
  function automatic logic [29:0] case_long_entry(input int index);
    return {case_tag[index][62], 1'b0, case_tag[index][61:58], case_delta[index][23:0]};
  endfunction

  function automatic logic [19:0] case_short_entry(input int index);
    return {case_tag[index][62], 1'b0, case_tag[index][61:58], case_delta[index][13:0]};
  endfunction

  function automatic logic [63:0] case_single(input int index);
    return {1'b1, `HL_KIND_SINGLE, 30'd0, case_long_entry(index)};
  endfunction

  function automatic logic [63:0] case_pair(input int first, input int second);
    return {1'b1, `HL_KIND_PAIR, case_long_entry(second), case_long_entry(first)};
  endfunction

  function automatic logic [63:0] case_triple(input int first, input int second, input int third);
    return {1'b1, `HL_KIND_TRIPLE, case_short_entry(third), case_short_entry(second), case_short_entry(first)};
  endfunction

  function automatic logic [63:0] case_marker(input int epoch);
    return {1'b1, `HL_KIND_ROLLOVER, 28'd0, 32'(epoch)};
  endfunction

  function automatic logic [63:0] case_overflow(input logic [3:0] channel, input int lost);
    return {1'b1, `HL_KIND_OVERFLOW, channel, 8'd0, 48'(lost)};
  endfunction

  // Present one intake clock and wait until it is taken
  task automatic case_send(input logic valid_1, input logic [63:0] record_0, input logic [63:0] record_1);
    case_in_0_valid = 1'b1;
    case_in_0_record = record_0;
    case_in_1_valid = valid_1;
    case_in_1_record = record_1;
    @(posedge clk);
    while (!case_in_ready) @(posedge clk);
    @(negedge clk);
    case_in_0_valid = 1'b0;
    case_in_1_valid = 1'b0;
  endtask

  // Send tag index at a delta from the tag before it
  task automatic case_send_tag(input int index, input logic edge_bit, input logic [3:0] channel,
                               input logic [57:0] delta);
    case_time = case_time + delta;
    case_delta[index] = delta;
    case_tag[index] = {1'b0, edge_bit, channel, case_time};
    case_send(1'b0, case_tag[index], '0);
  endtask

  task automatic case_send_lost_tag(input int index, input logic edge_bit, input logic [3:0] channel,
                                    input logic [57:0] delta, input int lost);
    case_time = case_time + delta;
    case_delta[index] = delta;
    case_tag[index] = {1'b0, edge_bit, channel, case_time};
    case_send(1'b1, case_overflow(channel, lost), case_tag[index]);
  endtask

  task automatic case_send_markers(input int count);
    for (int index = 0; index < count; index++) begin
      case_send(1'b0, case_marker(index), '0);
      case_expected.push_back(case_marker(index));
    end
  endtask

  // Fill block 0 with markers and anchor block 1 with tag 31, up to the slot before next
  task automatic case_reach_slot(input int next);
    case_send_markers(31);
    case_send_tag(31, 1'b1, 4'd15, 58'd100);
    case_expected.push_back(case_tag[31]);
    case_send_markers(next - 33);
  endtask

  // Send tag index with a release in the clock of its take
  task automatic case_send_tag_with_release(input int index, input logic edge_bit, input logic [3:0] channel,
                                            input logic [57:0] delta);
    case_time = case_time + delta;
    case_delta[index] = delta;
    case_tag[index] = {1'b0, edge_bit, channel, case_time};
    case_in_0_valid = 1'b1;
    case_in_0_record = case_tag[index];
    case_release = 1'b1;
    case_flushes++;
    @(posedge clk);
    if (!case_in_ready) begin
      $error("tb_hl_cmp: cases: tag %0d not taken with its release", index);
      case_errors++;
    end
    @(negedge clk);
    case_in_0_valid = 1'b0;
    case_release = 1'b0;
  endtask

  task automatic case_flush();
    @(negedge clk);
    case_release = 1'b1;
    case_flushes++;
    @(negedge clk);
    case_release = 1'b0;
  endtask

  task automatic case_mode(input logic value);
    @(negedge clk);
    case_compress = value;
    @(negedge clk);
  endtask

  task automatic case_expect_held(input string name, input int unsigned count);
    repeat (4) @(negedge clk);
    if (case_held_count != 2'(count)) begin
      $error("tb_hl_cmp: case %s: %0d tags held, %0d expected", name, case_held_count, count);
      case_errors++;
    end
  endtask

  // Start from a DMA reset
  task automatic case_start(input string name, input logic [57:0] start_time);
    $display("tb_hl_cmp: case %s", name);
    @(negedge clk);
    case_clear = 1'b1;
    @(negedge clk);
    case_clear = 1'b0;
    case_written.delete();
    case_expected.delete();
    case_flushes = 0;
    case_released_seen = 0;
    case_time = start_time;
  endtask

  // Compare with the expected stream
  task automatic case_end(input string name);
    repeat (8) @(negedge clk);
    if (!case_idle || case_held_count != 2'd0) begin
      $error("tb_hl_cmp: case %s: encoder not idle at the end", name);
      case_errors++;
    end
    if (case_released_seen != case_flushes) begin
      $error("tb_hl_cmp: case %s: %0d flushes, %0d released", name, case_flushes, case_released_seen);
      case_errors++;
    end
    if (case_written.size() != case_expected.size()) begin
      $error("tb_hl_cmp: case %s: %0d records written, %0d expected", name, case_written.size(), case_expected.size());
      case_errors++;
    end
    for (int index = 0; index < case_written.size() && index < case_expected.size(); index++) begin
      if (case_written[index] !== case_expected[index]) begin
        $error("tb_hl_cmp: case %s: record %0d is %016h, expected %016h", name, index, case_written[index],
               case_expected[index]);
        case_errors++;
      end
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    case_rst_n = 1'b1;

    // Run the specification's example, its words as printed there
    case_start("example", 58'h0_FFFF_FFFF);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_send_tag(1, 1'b1, 4'd3, 58'd1000);
    case_send_tag(2, 1'b0, 4'd5, 58'd0);
    case_send_tag(3, 1'b0, 4'd1, 58'd16383);
    case_send_tag(4, 1'b1, 4'd2, 58'd16384);
    case_send_tag(5, 1'b1, 4'd0, 58'd100);
    case_send_tag(6, 1'b0, 4'd7, 58'd16777216);
    case_send_tag(7, 1'b0, 4'd4, 58'd5);
    case_send_lost_tag(8, 1'b0, 4'd9, 58'd20, 3);
    case_flush();
    case_expected = {
      64'h0000_0001_0000_0000,
      64'hB07F_FF14_0008_C3E8,
      64'hC800_0019_2200_4000,
      64'h1C00_0001_0100_844B,
      64'hD000_0000_0400_0005,
      64'hA900_0000_0000_0003,
      64'hD000_0000_0900_0014
    };
    case_end("example");

    // Walk the coding table and the class bounds
    case_start("rules", 58'h123_4567);
    case_send_tag(0, 1'b0, 4'd1, 58'd77);
    case_expect_held("rules", 0);
    case_send_tag(1, 1'b1, 4'd2, 58'd16383);
    case_expect_held("rules", 1);
    case_send_tag(2, 1'b0, 4'd3, 58'd0);
    case_expect_held("rules", 2);
    case_send_tag(3, 1'b1, 4'd4, 58'd1);
    case_send_tag(4, 1'b0, 4'd5, 58'd16384);
    case_send_tag(5, 1'b1, 4'd6, 58'd5);
    case_send_tag(6, 1'b0, 4'd7, 58'd7);
    case_send_tag(7, 1'b1, 4'd8, 58'd16777215);
    case_send_tag(8, 1'b0, 4'd9, 58'd1000000);
    case_send_tag(9, 1'b1, 4'd10, 58'd16385);
    case_send_tag(10, 1'b0, 4'd11, 58'd3);
    case_send_tag(11, 1'b1, 4'd12, 58'd16777216);
    case_send_tag(12, 1'b0, 4'd13, 58'd20000);
    case_send_tag(13, 1'b1, 4'd14, 58'h2_0000_0000_0000);
    case_send_tag(14, 1'b0, 4'd15, 58'd9);
    case_send_tag(15, 1'b1, 4'd0, 58'd10);
    case_send_tag(16, 1'b0, 4'd1, 58'd30000);
    case_expect_held("rules", 1);
    case_send_tag(17, 1'b1, 4'd2, 58'd11);
    case_send_tag(18, 1'b0, 4'd3, 58'd12);
    case_send_tag(19, 1'b1, 4'd4, 58'd13);
    case_send_tag(20, 1'b0, 4'd5, 58'h100_0000_0000);
    case_send_tag(21, 1'b1, 4'd6, 58'd14);
    case_send_tag(22, 1'b0, 4'd7, 58'd15);
    case_send(1'b0, case_marker(7), '0);
    case_send_tag(23, 1'b1, 4'd8, 58'd16);
    case_flush();
    case_send_tag(24, 1'b0, 4'd9, 58'd17);
    case_send_tag(25, 1'b1, 4'd10, 58'd18);
    case_flush();
    case_expected = {
      case_tag[0],
      case_triple(1, 2, 3),
      case_pair(4, 5),
      case_pair(6, 7),
      case_pair(8, 9),
      case_single(10),
      case_tag[11],
      case_single(12),
      case_tag[13],
      case_pair(14, 15),
      case_pair(16, 17),
      case_pair(18, 19),
      case_tag[20],
      case_pair(21, 22),
      case_marker(7),
      case_single(23),
      case_pair(24, 25)
    };
    case_end("rules");

    // Cross the time wrap and the borrow at bit 29, and step back in time
    case_start("wrap", 58'h3FF_FFFF_FFFF_FF00);
    case_send_tag(0, 1'b0, 4'd1, 58'd0);
    case_send_tag(1, 1'b1, 4'd2, 58'h200);
    case_send_tag(2, 1'b0, 4'd3, 58'h1FFF_FE00);
    case_send_tag(3, 1'b1, 4'd4, 58'd40);
    case_send_tag(4, 1'b0, 4'd5, 58'h10_0000);
    case_send_tag(5, 1'b1, 4'd6, 58'h3FF_FFFF_FFFF_FFFF);
    case_send_tag(6, 1'b0, 4'd7, 58'd3);
    case_send_tag(7, 1'b1, 4'd8, 58'h3FF_FFFF_E000_0000);
    case_flush();
    case_expected = {
      case_tag[0], case_single(1), case_tag[2], case_pair(3, 4), case_tag[5], case_single(6), case_tag[7]
    };
    case_end("wrap");

    // Run the anchor cases of the specification, slot 64 starting a block
    case_start("anchor overflow after one", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(63);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send_lost_tag(2, 1'b1, 4'd2, 58'd100, 6);
    case_send_tag(3, 1'b0, 4'd3, 58'd100);
    case_send_tag(4, 1'b1, 4'd4, 58'd100);
    case_send_tag(5, 1'b0, 4'd5, 58'd100);
    case_flush();
    case_expected.push_back(case_single(1));
    case_expected.push_back(case_overflow(4'd2, 6));
    case_expected.push_back(case_tag[2]);
    case_expected.push_back(case_triple(3, 4, 5));
    case_end("anchor overflow after one");

    case_start("anchor overflow after two", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(63);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send_tag(2, 1'b1, 4'd2, 58'd100);
    case_send_lost_tag(3, 1'b1, 4'd3, 58'd100, 1);
    case_send_tag(4, 1'b0, 4'd4, 58'd100);
    case_send_tag(5, 1'b1, 4'd5, 58'd100);
    case_send_tag(6, 1'b0, 4'd6, 58'd100);
    case_flush();
    case_expected.push_back(case_pair(1, 2));
    case_expected.push_back(case_overflow(4'd3, 1));
    case_expected.push_back(case_tag[3]);
    case_expected.push_back(case_triple(4, 5, 6));
    case_end("anchor overflow after two");

    case_start("anchor overflow into the last slot", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(62);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send_lost_tag(2, 1'b1, 4'd2, 58'd100, 2);
    case_flush();
    case_expected.push_back(case_single(1));
    case_expected.push_back(case_overflow(4'd2, 2));
    case_expected.push_back(case_tag[2]);
    case_end("anchor overflow into the last slot");

    case_start("anchor long tag", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(63);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send_tag(2, 1'b1, 4'd2, 58'd100);
    case_send_tag(3, 1'b0, 4'd3, 58'd20000);
    case_send_tag(4, 1'b1, 4'd4, 58'd100);
    case_flush();
    case_expected.push_back(case_pair(1, 2));
    case_expected.push_back(case_tag[3]);
    case_expected.push_back(case_single(4));
    case_end("anchor long tag");

    case_start("anchor triple", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(63);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send_tag(2, 1'b1, 4'd2, 58'd100);
    case_send_tag(3, 1'b0, 4'd3, 58'd100);
    case_send_tag(4, 1'b1, 4'd4, 58'd100);
    case_send_tag(5, 1'b0, 4'd5, 58'd100);
    case_flush();
    case_expected.push_back(case_triple(1, 2, 3));
    case_expected.push_back(case_tag[4]);
    case_expected.push_back(case_single(5));
    case_end("anchor triple");

    case_start("anchor marker", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(63);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send(1'b0, case_marker(99), '0);
    case_send_tag(2, 1'b1, 4'd2, 58'd100);
    case_send_tag(3, 1'b0, 4'd3, 58'd100);
    case_send_tag(4, 1'b1, 4'd4, 58'd100);
    case_send_tag(5, 1'b0, 4'd5, 58'd100);
    case_flush();
    case_expected.push_back(case_single(1));
    case_expected.push_back(case_marker(99));
    case_expected.push_back(case_tag[2]);
    case_expected.push_back(case_triple(3, 4, 5));
    case_end("anchor marker");

    // Write a wide tag into slot 64, which clears the anchor
    case_start("anchor wide tag", 58'h4000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_expected.push_back(case_tag[0]);
    case_reach_slot(63);
    case_send_tag(1, 1'b0, 4'd1, 58'd100);
    case_send_tag(2, 1'b1, 4'd2, 58'd16777216);
    case_send_tag(3, 1'b0, 4'd3, 58'd100);
    case_flush();
    case_expected.push_back(case_single(1));
    case_expected.push_back(case_tag[2]);
    case_expected.push_back(case_single(3));
    case_end("anchor wide tag");

    // Release in the clock of a long tag's take, with two short tags held
    case_start("release with a long tag", 58'h6000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_send_tag(1, 1'b1, 4'd1, 58'd100);
    case_send_tag(2, 1'b0, 4'd2, 58'd100);
    case_send_tag_with_release(3, 1'b1, 4'd3, 58'd20000);
    case_expected = {case_tag[0], case_pair(1, 2), case_single(3)};
    case_end("release with a long tag");

    // Change modes, with plain records counted as ring records
    case_start("mode", 58'h8000);
    case_mode(1'b0);
    for (int index = 0; index < 30; index++) begin
      case_send_tag(0, 1'b0, 4'(index), 58'd50);
      case_expected.push_back(case_tag[0]);
    end
    case_mode(1'b1);
    case_send_tag(1, 1'b1, 4'd1, 58'd50);
    case_send_tag(2, 1'b0, 4'd2, 58'd50);
    case_send_tag(3, 1'b1, 4'd3, 58'd50);
    case_send_tag(4, 1'b0, 4'd4, 58'd50);
    case_send_tag(5, 1'b1, 4'd5, 58'd50);
    case_send_tag(6, 1'b0, 4'd6, 58'd50);
    case_mode(1'b0);
    case_send_tag(7, 1'b1, 4'd7, 58'd50);
    case_mode(1'b1);
    case_send_tag(8, 1'b0, 4'd8, 58'd50);
    case_send_tag(9, 1'b1, 4'd9, 58'd50);
    case_flush();
    case_expected.push_back(case_tag[1]);
    case_expected.push_back(case_triple(2, 3, 4));
    case_expected.push_back(case_tag[5]);
    case_expected.push_back(case_single(6));
    case_expected.push_back(case_tag[7]);
    case_expected.push_back(case_tag[8]);
    case_expected.push_back(case_single(9));
    case_end("mode");

    // Turn compression off for one clock with a tag held
    case_start("mode toggle", 58'h8000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_send_tag(1, 1'b1, 4'd1, 58'd10);
    @(negedge clk);
    case_compress = 1'b0;
    @(negedge clk);
    case_compress = 1'b1;
    case_send_tag(2, 1'b0, 4'd2, 58'd10);
    case_send_tag(3, 1'b1, 4'd3, 58'd10);
    case_flush();
    case_expected = {case_tag[0], case_single(1), case_tag[2], case_single(3)};
    case_end("mode toggle");

    // Reset with a tag held
    case_start("reset", 58'h8000);
    case_send_tag(0, 1'b0, 4'd0, 58'd1);
    case_send_tag(1, 1'b1, 4'd1, 58'd10);
    case_expect_held("reset", 1);
    @(negedge clk);
    case_clear = 1'b1;
    @(negedge clk);
    case_clear = 1'b0;
    case_send_tag(2, 1'b0, 4'd2, 58'd10);
    case_send_tag(3, 1'b1, 4'd3, 58'd10);
    case_flush();
    case_expected = {case_tag[0], case_tag[2], case_single(3)};
    case_end("reset");

    if (case_errors != 0) errors += case_errors;
    $display("tb_hl_cmp: directed cases done, %0d errors", case_errors);
    cases_done = 1'b1;
  end

  // Stop a run that hangs
  localparam int WATCHDOG_CLOCKS = 1_000_000;

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_hl_cmp: watchdog, no end after %0d clocks", WATCHDOG_CLOCKS);
  end

  final begin
    if (!cases_done) $error("tb_hl_cmp: the directed cases did not finish");
  end

endmodule
