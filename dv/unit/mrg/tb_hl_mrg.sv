// Merge unit testbench

`timescale 1ns / 1ps

`include "hl_defs.vh"

module tb_hl_mrg;

  localparam int CHANNELS = 16;
  localparam int INPUTS = CHANNELS + 1;
  localparam int MREC_WIDTH = `HL_MREC_WIDTH;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int SOURCE_WIDTH = `HL_SOURCE_WIDTH;
  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam longint PERIOD = `HL_PERIOD_LSB;
  localparam longint LAG = `HL_WM_LAG;
  localparam int ROLLOVER = int'(`HL_SOURCE_ROLLOVER);
  localparam int LAG_SPAN = `HL_WM_LAG * `HL_PERIOD_LSB;
  localparam int QUEUE_LIMIT = 24;
  localparam int DRAIN_LIMIT = 5000;
  localparam longint CYCLE_LIMIT = 100000;

  typedef logic [TIME_WIDTH-1:0] time_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [MREC_WIDTH-1:0] mrec_t;

  typedef struct {
    time_t  key_time;
    int     source;
    longint serial;
    mrec_t  record;
  } entry_t;

  // Reference model: a binary heap of every record not yet out, in key order
  class key_heap;
    entry_t items[$];

    static function bit is_before(entry_t a, entry_t b);
      time_t difference;
      difference = a.key_time - b.key_time;
      if (a.key_time != b.key_time) return difference[TIME_WIDTH-1];
      if (a.source != b.source) return a.source < b.source;
      return a.serial < b.serial;
    endfunction

    function int size();
      return items.size();
    endfunction

    function void clear();
      items.delete();
    endfunction

    function void push(entry_t item);
      int index;
      int parent;
      entry_t swap;
      items.push_back(item);
      index = items.size() - 1;
      while (index > 0) begin
        parent = (index - 1) / 2;
        if (!is_before(items[index], items[parent])) break;
        swap = items[parent];
        items[parent] = items[index];
        items[index] = swap;
        index = parent;
      end
    endfunction

    function entry_t pop();
      entry_t top;
      entry_t swap;
      int index;
      int child;
      top = items[0];
      items[0] = items[items.size()-1];
      void'(items.pop_back());
      index = 0;
      forever begin
        child = 2 * index + 1;
        if (child >= items.size()) break;
        if (child + 1 < items.size() && is_before(items[child+1], items[child])) child++;
        if (!is_before(items[child], items[index])) break;
        swap = items[child];
        items[child] = items[index];
        items[index] = swap;
        index = child;
      end
      return top;
    endfunction
  endclass

  logic                         clk;
  logic                         rst_n;
  logic                         flush;
  logic [           INPUTS-1:0] in_valid;
  logic [           INPUTS-1:0] in_ready;
  logic [INPUTS*MREC_WIDTH-1:0] in_record;
  logic [INPUTS*TIME_WIDTH-1:0] in_watermark;
  logic                         out_valid;
  logic                         out_ready;
  logic [       MREC_WIDTH-1:0] out_record;
  logic                         empty;

  hl_mrg #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_record   (in_record),
      .in_watermark(in_watermark),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_record  (out_record),
      .empty       (empty)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Testbench state
  key_heap              model;
  entry_t               queue                [INPUTS] [$];
  time_t                last_time            [INPUTS];
  logic                 has_last             [INPUTS];
  longint               offset               [INPUTS];
  logic                 fixed_watermark_valid[INPUTS];
  time_t                fixed_watermark      [INPUTS];
  count_t               count;
  logic    [      31:0] epoch;
  longint               serial;
  longint               cycle;
  int                   errors;
  int                   outputs;
  int                   flushes;
  int                   markers;
  int                   tie_outputs;
  int                   marker_outputs;
  logic                 previous_valid;
  time_t                previous_time;

  // Captured at the falling edge for the rising edge that follows
  logic    [INPUTS-1:0] in_fire;
  logic                 out_fire;
  mrec_t                out_captured;
  logic                 flush_captured;
  longint               first_out_cycle;

  // Stimulus controls
  int                   ready_percent;
  int                   rate_percent         [INPUTS];
  int                   tie_percent;
  int                   flush_per_mille;
  int                   jump_interval;
  logic                 generate_random;

  function automatic time_t base_time();
    return time_t'(count) * time_t'(PERIOD);
  endfunction

  function automatic time_t watermark(int source);
    if (fixed_watermark_valid[source]) return fixed_watermark[source];
    return base_time() - time_t'(LAG * PERIOD) + time_t'(offset[source]);
  endfunction

  function automatic logic time_before(time_t a, time_t b);
    time_t difference;
    difference = a - b;
    return difference[TIME_WIDTH-1];
  endfunction

  function automatic time_t time_later(time_t a, time_t b);
    return time_before(a, b) ? b : a;
  endfunction

  function automatic mrec_t random_payload();
    mrec_t record;
    record = '0;
    for (int word = 0; word < MREC_WIDTH; word += 32) begin
      record = (record << 32) | mrec_t'($urandom);
    end
    return record;
  endfunction

  // Queue a record on one input and in the model
  function automatic void add_record(int source, time_t record_time);
    entry_t item;
    mrec_t  record;
    record = random_payload();
    if (source == ROLLOVER) begin
      record = '0;
      record[`HL_REC_SPECIAL_BIT] = 1'b1;
      record[`HL_REC_KIND_MSB:`HL_REC_KIND_LSB] = `HL_KIND_ROLLOVER;
      record[31:0] = epoch;
      item.key_time = '0;
    end else begin
      record[`HL_REC_SPECIAL_BIT] = 1'b0;
      record[`HL_REC_TIME_MSB:0] = record_time;
      item.key_time = record_time;
    end
    item.source = source;
    item.serial = serial++;
    item.record = record;
    queue[source].push_back(item);
    model.push(item);
    last_time[source] = item.key_time;
    has_last[source]  = 1'b1;
  endfunction

  // Channel records can be no earlier than the watermark or the last record
  function automatic logic can_add(int source, time_t record_time);
    if (queue[source].size() >= QUEUE_LIMIT) return 1'b0;
    if (time_before(record_time, watermark(source))) return 1'b0;
    if (has_last[source] && time_before(record_time, last_time[source])) return 1'b0;
    return 1'b1;
  endfunction

  // Check and account for the transfers of the last rising edge
  task automatic account();
    entry_t expected;
    mrec_t  expected_record;
    if (out_fire) begin
      if (model.size() == 0) begin
        errors++;
        $error("tb_hl_mrg: output %h with no record in the model", out_captured);
      end else begin
        expected = model.pop();
        expected_record = expected.record;
        if (expected.source != ROLLOVER) begin
          expected_record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB] = `HL_CHANNEL_WIDTH'(expected.source - 1);
        end
        if (out_captured !== expected_record) begin
          errors++;
          $error("tb_hl_mrg: cycle %0d output %h, expected %h (source %0d, time %h)", cycle, out_captured,
                 expected_record, expected.source, expected.key_time);
        end
      end
      if (previous_valid && previous_time == expected.key_time) tie_outputs++;
      if (expected.source == ROLLOVER) marker_outputs++;
      previous_valid = 1'b1;
      previous_time  = expected.key_time;
      outputs++;
      if (first_out_cycle < 0) first_out_cycle = cycle;
    end

    for (int source = 0; source < INPUTS; source++) begin
      if (in_fire[source]) void'(queue[source].pop_front());
    end

    // The rollover source is not flushed, so its waiting markers stay in the model
    if (flush_captured) begin
      model.clear();
      for (int source = 1; source < INPUTS; source++) queue[source].delete();
      for (int index = 0; index < queue[0].size(); index++) model.push(queue[0][index]);
      flushes++;
    end
  endtask

  // Jump only while every record waiting is within 2^55 of the clock, so that
  // the records alive after a jump of 2^56 stay in key order
  function automatic logic jump_allowed();
    time_t age;
    if (model.size() == 0) return 1'b1;
    age = base_time() - model.items[0].key_time;
    return age < (time_t'(1) << (TIME_WIDTH - 3));
  endfunction

  // Advance the model clock, with forward jumps toward the wrap of the count
  task automatic advance_clock();
    count_t distance;
    count_t previous;
    previous = count;
    if (jump_interval > 0 && cycle % longint'(jump_interval) == 0 && jump_allowed()) begin
      distance = count_t'(0) - count;
      if (distance > (count_t'(1) << (COUNT_WIDTH - 2)) + 1000) begin
        count = count + (count_t'(1) << (COUNT_WIDTH - 2));
      end else if (distance > 500) begin
        count = count_t'(0) - count_t'($urandom_range(400, 100));
      end
    end
    count = count + 1;

    // Keep the last times from falling behind by more than half the time range
    for (int source = 1; source < INPUTS; source++) begin
      if (has_last[source] && time_before(last_time[source], watermark(source))) begin
        last_time[source] = watermark(source);
      end
    end

    if (count < previous) begin
      epoch++;
      markers++;
      add_record(ROLLOVER, '0);

      // Give some channels tags at time zero and just before it
      for (int source = 1; source < INPUTS; source++) begin
        if ($urandom_range(1) == 1 && can_add(source, '1)) add_record(source, '1);
        if ($urandom_range(1) == 1 && can_add(source, '0)) add_record(source, '0);
      end
    end
  endtask

  // Draw new channel records, some of them at one shared time
  task automatic generate_records();
    time_t shared_time;
    time_t record_time;
    shared_time = base_time() - time_t'(LAG * PERIOD) + time_t'($urandom_range(LAG_SPAN));
    for (int source = 1; source < INPUTS; source++) begin
      if ($urandom_range(99) < rate_percent[source]) begin
        if ($urandom_range(99) < tie_percent && can_add(source, shared_time)) begin
          add_record(source, shared_time);
        end else begin
          record_time = watermark(source) + time_t'($urandom_range(LAG_SPAN));
          if (has_last[source]) record_time = time_later(record_time, last_time[source]);
          if (can_add(source, record_time)) add_record(source, record_time);
        end
      end
    end
  endtask

  // Drive the inputs for the next rising edge and capture what it will move
  task automatic drive();
    for (int source = 0; source < INPUTS; source++) begin
      in_valid[source] = (queue[source].size() > 0);
      in_record[source*MREC_WIDTH+:MREC_WIDTH] = in_valid[source] ? queue[source][0].record : random_payload();
      in_watermark[source*TIME_WIDTH+:TIME_WIDTH] = in_valid[source] ? time_t'(random_payload()) : watermark(source);
    end
    out_ready = ($urandom_range(99) < ready_percent);
    flush = generate_random && ($urandom_range(999) < flush_per_mille);

    in_fire = in_valid & in_ready;
    out_fire = out_valid && out_ready;
    out_captured = out_record;
    flush_captured = flush;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("tb_hl_mrg: FAIL, no end after %0d clocks", CYCLE_LIMIT);
      $fatal(1, "tb_hl_mrg: timeout");
    end
    account();
    advance_clock();
    if (generate_random) generate_records();
    drive();
  endtask

  // Reset the design and the model, with the count a little before a wrap
  task automatic restart(count_t start);
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = '0;
    out_ready = 1'b0;
    in_fire = '0;
    out_fire = 1'b0;
    flush_captured = 1'b0;
    model.clear();
    count = start;
    generate_random = 1'b0;
    jump_interval = 0;
    for (int source = 0; source < INPUTS; source++) begin
      queue[source].delete();
      has_last[source] = 1'b0;
      fixed_watermark_valid[source] = 1'b0;
      offset[source] = 0;
      rate_percent[source] = 0;
    end
    repeat (4) @(negedge clk);
    drive();
    rst_n = 1'b1;
    outputs = 0;
    markers = 0;
    flushes = 0;
    tie_outputs = 0;
    marker_outputs = 0;
    previous_valid = 1'b0;
    first_out_cycle = -1;
  endtask

  task automatic drain(string name);
    int waited;
    generate_random = 1'b0;
    ready_percent = 100;
    waited = 0;
    while ((model.size() > 0 || !empty) && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (model.size() > 0 || !empty) begin
      errors++;
      $error("tb_hl_mrg: %s: %0d records never left the merge", name, model.size());
    end
  endtask

  // Random traffic with gaps, ties, wraps, flushes and backpressure
  task automatic random_phase(string name, int cycles, int rate_max, int ready, int ties_wanted, int flush_rate);
    restart(count_t'(0) - count_t'($urandom_range(3000, 500)));
    for (int source = 1; source < INPUTS; source++) begin
      offset[source] = longint'($urandom_range(16 * `HL_PERIOD_LSB)) - 8 * PERIOD;
      rate_percent[source] = $urandom_range(rate_max);
    end
    tie_percent = ties_wanted;
    flush_per_mille = flush_rate;
    jump_interval = 700;
    generate_random = 1'b1;
    for (int index = 0; index < cycles; index++) begin
      ready_percent = (index % 1000 < 100) ? 0 : ready;
      if (index % 1000 == 500) begin
        for (int source = 1; source < INPUTS; source++) rate_percent[source] = $urandom_range(rate_max);
      end
      step();
      if (index % 2000 == 0) $display("tb_hl_mrg: %s: cycle %0d, %0d records out", name, index, outputs);
    end
    drain(name);
    $display("tb_hl_mrg: %s: %0d records out, %0d of %0d markers, %0d equal times in a row, %0d flushes", name,
             outputs, marker_outputs, markers, tie_outputs, flushes);
    if (outputs == 0 || marker_outputs == 0 || tie_outputs == 0 || (flush_rate > 0 && flushes == 0)) begin
      errors++;
      $error("tb_hl_mrg: %s: traffic missed a case it must cover", name);
    end
  endtask

  function automatic void report_rate(string name, int moved, int window);
    $display("tb_hl_mrg: %s: %0d records in %0d clocks", name, moved, window);
    if (moved != window) begin
      errors++;
      $error("tb_hl_mrg: %s: rate %0d/%0d, expected one record per clock", name, moved, window);
    end
  endfunction

  // Two inputs with a backlog, the winner alternating every record
  task automatic backlog_phase(int records);
    int moved;
    restart(count_t'(1000));
    ready_percent = 100;
    for (int source = 0; source < INPUTS; source++) begin
      fixed_watermark_valid[source] = 1'b1;
      fixed_watermark[source] = base_time() + time_t'(records * PERIOD);
    end
    for (int index = 0; index < records; index++) begin
      add_record(1 + index % 2, base_time() + time_t'(index * (PERIOD / 2)));
    end
    while (first_out_cycle < 0) step();
    moved = 0;
    for (int index = 0; index < records - 40; index++) begin
      step();
      moved += int'(out_fire);
    end
    report_rate("alternating backlog", moved, records - 40);
    drain("alternating backlog");
  endtask

  // Live traffic of one record per clock over the given inputs, every other
  // input held back only by its watermark
  task automatic live_phase(string name, int first, int inputs, int group, int records);
    int moved;
    int window;
    int spread;
    restart(count_t'(5000));
    ready_percent = 100;
    moved = 0;
    window = 0;
    for (int index = 0; index < records; index++) begin
      spread = index % group;
      add_record(first + index % inputs, base_time() - time_t'((4 + longint'(spread)) * PERIOD));
      step();
      if (index >= 200 && index < records - 200) begin
        moved += int'(out_fire);
        window++;
      end
    end
    report_rate(name, moved, window);
    drain(name);
  endtask

  initial begin
    int seed;
    model = new();
    errors = 0;
    cycle = 0;
    serial = 0;
    epoch = 0;
    markers = 0;
    flushes = 0;
    tie_percent = 0;
    flush_per_mille = 0;
    ready_percent = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hl_mrg: seed %0d", seed);

    backlog_phase(2000);
    live_phase("alternating live", 1, 2, 1, 3000);
    live_phase("sixteen live", 1, 16, 1, 3000);
    live_phase("sixteen live with ties", 1, 16, 4, 3000);
    random_phase("random", 12000, 12, 80, 20, 0);
    random_phase("random heavy", 8000, 25, 60, 40, 0);
    random_phase("random with flush", 8000, 10, 90, 20, 2);

    if (errors == 0) begin
      $display("tb_hl_mrg: PASS");
    end else begin
      $display("tb_hl_mrg: FAIL, %0d errors", errors);
      $fatal(1, "tb_hl_mrg: failed");
    end
    $finish;
  end

endmodule
