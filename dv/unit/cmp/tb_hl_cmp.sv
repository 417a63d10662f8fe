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

endmodule
