// Fine-time correction and coarse counter unit test

`timescale 1ns / 1ps
`include "hl_defs.vh"

module tb_hl_fin;

  localparam int LINES = `HL_LINES;
  localparam int CODES = `HL_CODES;
  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int COPIES = `HL_CHOICE_COPIES;
  localparam int CAP_LATENCY = `HL_CAP_LATENCY;
  localparam int LATENCY = `HL_FIN_LATENCY;
  localparam int CHOICE_LAG = `HL_CAP_LATENCY + `HL_FIN_CHOICE_STAGE;
  localparam int LOAD_DELAY = `HL_LOAD_DELAY;
  localparam longint COUNT_MODULUS = 64'd1 << COUNT_WIDTH;
  localparam longint TIME_MASK = (64'd1 << TIME_WIDTH) - 1;
  localparam int SEQUENCE_LIMIT = 100;
  localparam int WRITE_PATIENCE = 64;
  localparam int DEAD_SAMPLES = 2;

  typedef struct {
    bit           falling;
    bit           held;
    bit           version;
    bit           missing;
    int           sample;
    int           code[LINES];
    bit           late[LINES];
    int           source[LINES];
    bit           directed;
    longint       directed_average;
  } edge_t;

  typedef struct {
    bit     falling;
    bit     missing;
    bit     version;
    int     input_cycle;
    longint time_value;
    bit     directed;
    longint directed_time;
  } tag_t;

  typedef struct {
    bit       window;
    int       line;
    int       code;
    int       value;
    int       guard;
  } write_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Coarse counter
  logic                                  load_valid;
  logic [COUNT_WIDTH-1:0]                load_value;
  logic                                  rollover_ready;

  `include "hl_crs_instance.svh"

  // Fine-time correction
  logic                                  flush;
  logic                                  table_reset;
  logic                                  edge_valid;
  logic                                  edge_falling;
  logic                                  edge_held;
  logic                                  edge_version;
  logic [LINES*`HL_CODE_WIDTH-1:0]       edge_code;
  logic [LINES-1:0]                      edge_late;
  logic [2*LINES-1:0]                    edge_source;
  logic                                  edge_missing;
  logic                                  token_in;
  logic [`HL_OFFSET_WIDTH-1:0]           pending_offset;
  logic                                  channel_idle;
  logic                                  table_write_valid;
  logic                                  window_write_valid;
  logic [1:0]                            table_write_line;
  logic [`HL_CODE_WIDTH-1:0]             table_write_code;
  logic [`HL_TABLE_WIDTH-1:0]            table_write_value;
  logic [`HL_CODE_WIDTH-1:0]             window_write_window;
  logic [`HL_GUARD_WIDTH-1:0]            window_write_guard;
  logic                                  table_swap;

  `include "hl_fin_instance.svh"

  // Reference state, written from the interface specification
  int          cycle = -1;
  longint      sample_count[int];
  longint      load_lands[int];
  int          table_model[2][LINES][CODES];
  int          window_model[2][LINES];
  int          guard_model[2][LINES];
  bit          version_model;
  int          offset_model;
  longint      epoch_model;
  longint      marker_model[$];
  edge_t       schedule[int];
  tag_t        expected_tags[int];
  bit          expected_tokens[int];
  bit          expected_offset_error;
  write_t      write_queue[$];
  int          write_wait;
  int          table_ready_cycle;
  int          table_reset_cycle;
  bit          reset_pending;
  int          reset_request_cycle;
  int          table_resets_seen;
  int          drained_edges;
  bit          tables_started;
  bit          wrap_model[int];
  int          accepted_sample[2];

  // Stimulus requests from the test sequence
  bit          random_edges;
  int          edge_percent;
  int          held_percent;
  int          late_percent;
  int          missing_percent;
  int          quiet_until;
  int          ready_percent;
  bit          load_request;
  longint      load_request_value;
  bit          token_request;
  int          token_offset;
  bit          token_idle;
  bit          swap_request;
  bit          flush_request;
  bit          table_reset_request;

  // Results
  int          errors;
  int          tags_checked;
  int          held_tags;
  int          directed_tags;
  int          periods_seen[3];
  int          wraps_seen;
  int          markers_seen;
  int          swaps_seen;
  int          writes_seen;
  int          offset_errors_seen;
  int          flushes_seen;

  function automatic int linear_value(int code);
    return int'(((64'(2 * code + 1) * 1030792) + 32768) >> 16);
  endfunction

  // Both versions back to the linear table and the reset window and guard
  function automatic void reset_table_model();
    for (int version = 0; version < 2; version++) begin
      for (int line = 0; line < LINES; line++) begin
        window_model[version][line] = int'(`HL_WINDOW_RESET);
        guard_model[version][line] = int'(`HL_GUARD_DEFAULT);
        for (int code = 0; code < CODES; code++) begin
          table_model[version][line][code] = linear_value(code);
        end
      end
    end
  endfunction

  function automatic longint floor_quarter(longint value);
    return (value >= 0) ? value / 4 : -((3 - value) / 4);
  endfunction

  // Rounded average of the four looked-up values, a late line's value taken one period back
  function automatic longint model_average(edge_t edge_item);
    longint sum;
    int     from;
    sum = 0;
    for (int line = 0; line < LINES; line++) begin
      from = edge_item.source[line];
      sum += longint'(table_model[edge_item.version][from][edge_item.code[from]]) - (edge_item.late[from] ? 64'sd4096 : 64'sd0);
    end
    return floor_quarter(sum + 2);
  endfunction

  // Time of an edge from the equation of the interface specification
  function automatic longint model_time(edge_t edge_item, int offset);
    longint count;
    count = sample_count[edge_item.sample];
    return (count * 4096 - model_average(edge_item) + longint'(offset)) & TIME_MASK;
  endfunction

  function automatic int model_period(edge_t edge_item);
    longint average;
    average = model_average(edge_item);
    return (average <= 0) ? 0 : (average <= 4096) ? 1 : 2;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Random edge of one sample, in the form capture hands over
  function automatic edge_t random_edge(int sample, bit held, bit version);
    edge_t edge_item;
    int    line;
    int    present;
    edge_item.falling = 1'($urandom_range(1));
    edge_item.held = held;
    edge_item.version = version;
    edge_item.sample = sample;
    edge_item.directed = 1'b0;
    edge_item.directed_average = 0;
    for (line = 0; line < LINES; line++) begin
      edge_item.code[line] = $urandom_range(`HL_LAST_CODE);
      edge_item.late[line] = ($urandom_range(99) < late_percent);
      edge_item.source[line] = line;
    end
    // Substitute missing lines from the first present line among l^1, l^2, l^3
    present = $urandom_range(LINES - 1);
    edge_item.missing = 1'b0;
    for (line = 0; line < LINES; line++) begin
      if (line != present && $urandom_range(99) < missing_percent) begin
        edge_item.source[line] = -1;
        edge_item.missing = 1'b1;
      end
    end
    for (line = 0; line < LINES; line++) begin
      if (edge_item.source[line] < 0) begin
        for (int step = 1; step < LINES; step++) begin
          if (edge_item.source[line] < 0 && edge_item.source[line ^ step] == (line ^ step)) begin
            edge_item.source[line] = line ^ step;
          end
        end
      end
    end
    // An accepted edge has a line that saw it in its own sample
    edge_item.late[edge_item.source[$urandom_range(LINES - 1)]] = 1'b0;
    return edge_item;
  endfunction

  // Order key of an edge, larger for the older edge of a sample
  function automatic int order_key(edge_t edge_item);
    int key;
    int from;
    key = 0;
    for (int line = 0; line < LINES; line++) begin
      from = edge_item.source[line];
      key += (edge_item.late[from] ? 0 : 256) + edge_item.code[from];
    end
    return key;
  endfunction

  // Accept the edges of one sample as capture does
  task automatic capture_sample(int sample);
    bit    alive[2];
    bit    first_falling;
    bit    both;
    edge_t first;
    edge_t second;
    edge_t older;

    // Find the polarities past their dead time
    for (int polarity = 0; polarity < 2; polarity++) begin
      alive[polarity] = (sample > accepted_sample[polarity] + DEAD_SAMPLES);
    end
    if (!(alive[0] || alive[1]) || schedule.exists(sample + CAP_LATENCY) || $urandom_range(99) >= edge_percent) begin
      return;
    end

    // Accept one polarity, and with held_percent the other one too
    first_falling = (alive[0] && alive[1]) ? 1'($urandom_range(1)) : alive[1];
    both = alive[0] && alive[1] && ($urandom_range(99) < held_percent) &&
        !schedule.exists(sample + CAP_LATENCY + 1);
    first = random_edge(sample, 1'b0, version_model);
    first.falling = first_falling;
    accepted_sample[first_falling] = sample;
    if (both) begin
      second = random_edge(sample, 1'b1, version_model);
      second.falling = !first_falling;
      accepted_sample[!first_falling] = sample;

      // Send the older edge first, the rising one on equal keys
      if (order_key(second) > order_key(first) ||
          (order_key(second) == order_key(first) && !second.falling)) begin
        older = second;
        second = first;
        first = older;
        first.held = 1'b0;
        second.held = 1'b1;
      end
      schedule[sample+CAP_LATENCY+1] = second;
    end
    schedule[sample+CAP_LATENCY] = first;
  endtask

  function automatic edge_t uniform_edge(int sample, bit version, int code, int line, bit late);
    edge_t edge_item;
    edge_item.falling = 1'b0;
    edge_item.held = 1'b0;
    edge_item.version = version;
    edge_item.missing = 1'b0;
    edge_item.sample = sample;
    edge_item.directed = 1'b0;
    edge_item.directed_average = 0;
    for (int index = 0; index < LINES; index++) begin
      edge_item.code[index] = code;
      edge_item.late[index] = late;
      edge_item.source[index] = line;
    end
    return edge_item;
  endfunction

  function automatic bit edges_in_flight();
    return schedule.num() != 0 || expected_tags.num() != 0;
  endfunction

  // Check the outputs of the current cycle
  task automatic check_outputs();
    longint count;
    longint record_epoch;
    bit     expect_busy;

    count = sample_count[cycle];
    if (coarse_count !== COUNT_WIDTH'(count)) begin
      fail($sformatf("coarse count %0h, expected %0h", coarse_count, count));
    end
    if (wm_base !== TIME_WIDTH'(((count - `HL_WM_LAG) & (COUNT_MODULUS - 1)) << 12)) begin
      fail("watermark base wrong");
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      if (cycle - CHOICE_LAG - copy >= 0 &&
          choice_count[copy*COUNT_WIDTH+:COUNT_WIDTH] !== COUNT_WIDTH'(sample_count[cycle-CHOICE_LAG-copy])) begin
        fail($sformatf("choice copy %0d wrong", copy));
      end
    end
    if (epoch !== 32'(epoch_model)) begin
      fail($sformatf("epoch %0d, expected %0d", epoch, epoch_model));
    end

    // Rollover markers
    if (rollover_valid !== (marker_model.size() != 0)) begin
      fail("rollover marker valid wrong");
    end else if (rollover_valid) begin
      record_epoch = marker_model[0];
      if (rollover_record !== {50'd0, 1'b1, `HL_KIND_ROLLOVER, 28'd0, 32'(record_epoch)}) begin
        fail($sformatf("rollover record %h wrong", rollover_record));
      end
      if (rollover_watermark !== wm_base) begin
        fail("rollover watermark differs from the watermark base");
      end
    end

    // Tags, exactly at their latency
    if (expected_tags.exists(cycle)) begin
      tag_t expected = expected_tags[cycle];
      if (tag_valid !== 1'b1) begin
        fail($sformatf("missing tag of the edge that entered in cycle %0d", expected.input_cycle));
      end else if (tag_time !== TIME_WIDTH'(expected.time_value) || tag_falling !== expected.falling ||
                   tag_missing !== expected.missing) begin
        fail($sformatf("tag %h (falling %0b missing %0b), expected %h (%0b %0b)", tag_time, tag_falling,
                       tag_missing, expected.time_value, expected.falling, expected.missing));
      end else if (expected.directed && tag_time !== TIME_WIDTH'(expected.directed_time)) begin
        fail($sformatf("directed tag %h, expected %h", tag_time, expected.directed_time));
      end
      tags_checked++;
    end else if (tag_valid !== 1'b0) begin
      fail("unexpected tag");
    end
    if (token_out !== expected_tokens.exists(cycle)) begin
      fail("token out wrong");
    end

    expect_busy = 1'b0;
    for (int ahead = 0; ahead < LATENCY; ahead++) begin
      if (expected_tags.exists(cycle + ahead) || expected_tokens.exists(cycle + ahead)) begin
        expect_busy = 1'b1;
      end
    end
    if (busy !== expect_busy) begin
      fail($sformatf("busy %0b, expected %0b", busy, expect_busy));
    end

    // Offset rule
    if (active_offset !== 16'(offset_model)) begin
      fail($sformatf("active offset %0d, expected %0d", $signed(active_offset), offset_model));
    end
    if (offset_error !== expected_offset_error) begin
      fail("offset error pulse wrong");
    end
    if (offset_error) begin
      offset_errors_seen++;
    end

    // Tables and windows
    if (!tables_started) begin
      if (cycle == 0 && table_ready !== 1'b0) begin
        fail("table ready high during the reset sequence");
      end
      if (table_ready === 1'b1) begin
        tables_started = 1'b1;
        table_ready_cycle = cycle;
        $display("cycle %0d: table reset sequence done after %0d clocks", cycle, cycle - table_reset_cycle);
        if (cycle - table_reset_cycle >= SEQUENCE_LIMIT) begin
          fail("table reset sequence too long");
        end
      end else if (cycle - table_reset_cycle >= SEQUENCE_LIMIT) begin
        fail("table reset sequence never finished");
        tables_started = 1'b1;
      end
    end else if (table_ready !== 1'b1) begin
      fail("table ready dropped without a table reset");
    end
    if (!table_ready && !table_busy) begin
      fail("table busy low during the reset sequence");
    end
    if (active_version !== version_model) begin
      fail("active version wrong");
    end
    for (int line = 0; line < LINES; line++) begin
      if (active_window[line*8+:8] !== 8'(window_model[version_model][line]) ||
          active_guard[line*5+:5] !== 5'(guard_model[version_model][line])) begin
        fail($sformatf("window pair of line %0d wrong", line));
      end
    end
  endtask

  // Decide the inputs of the current cycle
  task automatic drive_inputs();
    edge_t edge_item;
    bit    offset_allowed;
    int    offset;

    load_valid = load_request;
    load_value = COUNT_WIDTH'(load_request_value);
    rollover_ready = ($urandom_range(99) < ready_percent);

    // Edges of this sample, handed to hl_fin as capture would
    if (random_edges && tables_started && cycle >= quiet_until) begin
      capture_sample(cycle);
    end

    // Offset token
    token_in = token_request;
    channel_idle = token_request ? token_idle : 1'($urandom_range(1));
    pending_offset = token_request ? 16'(token_offset) : 16'($urandom);
    offset_allowed = channel_idle || (16'(token_offset) == 16'(offset_model));
    offset = (token_in && offset_allowed) ? token_offset : offset_model;

    edge_valid = 1'b0;
    edge_falling = 1'($urandom_range(1));
    edge_held = 1'($urandom_range(1));
    edge_version = 1'($urandom_range(1));
    edge_code = {LINES{8'($urandom_range(255))}};
    edge_late = 4'($urandom);
    edge_source = 8'($urandom);
    edge_missing = 1'($urandom_range(1));
    if (schedule.exists(cycle)) begin
      tag_t expected;
      edge_item = schedule[cycle];
      schedule.delete(cycle);
      edge_valid = 1'b1;
      edge_falling = edge_item.falling;
      edge_held = edge_item.held;
      edge_version = edge_item.version;
      edge_missing = edge_item.missing;
      for (int line = 0; line < LINES; line++) begin
        edge_code[line*8+:8] = 8'(edge_item.code[line]);
        edge_late[line] = edge_item.late[line];
        edge_source[2*line+:2] = 2'(edge_item.source[line]);
      end
      expected.falling = edge_item.falling;
      expected.missing = edge_item.missing;
      expected.version = edge_item.version;
      expected.input_cycle = cycle;
      expected.time_value = model_time(edge_item, offset);
      expected.directed = edge_item.directed;
      expected.directed_time = (sample_count[edge_item.sample] * 4096 - edge_item.directed_average + longint'(offset)) & TIME_MASK;
      expected_tags[cycle+LATENCY] = expected;
      periods_seen[model_period(edge_item)]++;
      if (edge_item.held) begin
        held_tags++;
      end
      if (edge_item.directed) begin
        directed_tags++;
      end
    end

    if (token_in) begin
      expected_tokens[cycle+LATENCY] = 1'b1;
    end

    // Table and window writes
    table_write_valid = 1'b0;
    window_write_valid = 1'b0;
    table_write_line = 2'($urandom);
    table_write_code = 8'($urandom);
    table_write_value = 13'($urandom);
    window_write_window = 8'($urandom);
    window_write_guard = 5'($urandom);
    if (write_queue.size() != 0) begin
      write_t request = write_queue[0];
      table_write_valid = !request.window;
      window_write_valid = request.window;
      table_write_line = 2'(request.line);
      table_write_code = 8'(request.code);
      table_write_value = 13'(request.value);
      window_write_window = 8'(request.value);
      window_write_guard = 5'(request.guard);
    end

    table_swap = swap_request;
    flush = flush_request;
    table_reset = table_reset_request;
  endtask

  // Advance the reference state over the coming clock edge
  task automatic update_models();
    bit     offset_allowed;
    longint next_count;
    bit     wrap;

    // Offset rule
    offset_allowed = channel_idle || (pending_offset == 16'(offset_model));
    expected_offset_error = token_in && !offset_allowed;
    if (token_in && offset_allowed) begin
      offset_model = int'($signed(pending_offset));
    end

    // Writes go to the inactive version, never one an edge still uses
    if (table_write_valid || window_write_valid) begin
      if (table_write_ready) begin
        write_t request = write_queue.pop_front();
        bit     target = !version_model;
        foreach (schedule[index]) begin
          if (schedule[index].version == target && schedule[index].sample <= cycle) begin
            fail("write taken while capture holds an edge of the freed version");
          end
        end
        foreach (expected_tags[index]) begin
          if (expected_tags[index].version == target) begin
            fail("write taken while hl_fin holds an edge of the freed version");
          end
        end
        if (request.window) begin
          window_model[target][request.line] =
              (request.value == 0 || request.value > CODES) ? CODES : request.value;
          guard_model[target][request.line] = request.guard;
        end else begin
          table_model[target][request.line][request.code] = request.value;
        end
        writes_seen++;
        write_wait = 0;
      end else if (++write_wait > WRITE_PATIENCE) begin
        fail("write not taken within its patience");
        write_wait = 0;
      end
    end

    // A table reset waits until the edges of earlier samples have left hl_fin,
    // which keep the old tables, version and windows until then
    if (reset_pending && cycle == reset_request_cycle + CAP_LATENCY + LATENCY + 2) begin
      for (int ahead = 0; ahead < LATENCY; ahead++) begin
        if (expected_tags.exists(cycle + ahead)) begin
          fail("table reset sequence starts with an edge inside hl_fin");
        end
      end
      version_model = 1'b0;
      reset_table_model();
      reset_pending = 1'b0;
      table_reset_cycle = cycle + 1;
      table_resets_seen++;
    end
    if (table_reset) begin
      reset_pending = 1'b1;
      reset_request_cycle = cycle;
      tables_started = 1'b0;
      table_reset_cycle = cycle + 1;
      foreach (schedule[index]) begin
        drained_edges++;
      end
    end else if (table_swap && table_ready) begin
      version_model = !version_model;
      swaps_seen++;
      write_wait = 0;
    end

    // Flush drops every edge inside hl_fin, including this cycle's
    if (flush) begin
      for (int ahead = 1; ahead <= LATENCY; ahead++) begin
        expected_tags.delete(cycle + ahead);
      end
      flushes_seen++;
    end

    // Counter: a load lands LOAD_DELAY samples on
    wrap_model.delete(cycle);
    wrap = 1'b0;
    if (load_valid) begin
      load_lands[cycle+LOAD_DELAY] = longint'(load_value);
    end
    if (cycle < 0) begin
      next_count = 0;
    end else if (load_lands.exists(cycle + 1)) begin
      next_count = load_lands[cycle+1];
      load_lands.delete(cycle + 1);
      wrap = 1'b0;
    end else begin
      next_count = (sample_count[cycle] + 1) % COUNT_MODULUS;
      wrap = (next_count == 0);
    end
    if (wrap) begin
      wrap_model[cycle+1] = 1'b1;
    end
    sample_count[cycle+1] = next_count;
    if (sample_count.exists(cycle - 64)) begin
      sample_count.delete(cycle - 64);
    end

    // Markers: pop, then push the new epoch, keeping at most two
    if (rollover_valid && rollover_ready) begin
      void'(marker_model.pop_front());
      markers_seen++;
    end
    if (wrap) begin
      epoch_model = (epoch_model + 1) & 64'hffff_ffff;
      wraps_seen++;
      if (marker_model.size() == 2) begin
        marker_model[1] = epoch_model;
      end else begin
        marker_model.push_back(epoch_model);
      end
    end

    expected_tokens.delete(cycle);
    expected_tags.delete(cycle);
    load_request = 1'b0;
    token_request = 1'b0;
    swap_request = 1'b0;
    flush_request = 1'b0;
    table_reset_request = 1'b0;
  endtask

  // Per-cycle engine
  always @(negedge clk) begin
    if (rst_n) begin
      if (cycle >= 0) begin
        check_outputs();
      end
      drive_inputs();
      if (cycle >= 0 && rollover_event !== wrap_model.exists(cycle)) begin
        fail("rollover event wrong");
      end
      update_models();
      cycle++;
    end
  end

  // Test sequence helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int limit = 0;
    while ((edges_in_flight() || write_queue.size() != 0) && limit < 2000) begin
      @(posedge clk);
      limit++;
    end
    if (limit >= 2000) begin
      fail("pipeline did not drain");
    end
    wait_cycles(2);
  endtask

  task automatic wait_tables();
    int limit = 0;
    while (!tables_started && limit < 200) begin
      @(posedge clk);
      limit++;
    end
    wait_cycles(1);
  endtask

  task automatic send_token(int offset, bit idle);
    token_offset = offset;
    token_idle = idle;
    token_request = 1'b1;
    @(posedge clk);
  endtask

  task automatic send_swap();
    swap_request = 1'b1;
    @(posedge clk);
  endtask

  task automatic write_entry(int line, int code, int value);
    write_t request;
    request.window = 1'b0;
    request.line = line;
    request.code = code;
    request.value = value;
    request.guard = 0;
    write_queue.push_back(request);
  endtask

  task automatic write_window(int line, int window, int guard);
    write_t request;
    request.window = 1'b1;
    request.line = line;
    request.code = 0;
    request.value = window;
    request.guard = guard;
    write_queue.push_back(request);
  endtask

  // Load the counter while the channel is idle, as the load rule requires
  task automatic load_counter(longint value);
    bit saved = random_edges;
    random_edges = 1'b0;
    wait_quiet();
    load_request_value = value;
    load_request = 1'b1;
    @(posedge clk);
    quiet_until = cycle + LOAD_DELAY + 3;
    random_edges = saved;
  endtask

  task automatic schedule_edge(edge_t edge_item, int input_cycle);
    if (schedule.exists(input_cycle)) begin
      fail("test sequence scheduled two edges in one cycle");
    end
    schedule[input_cycle] = edge_item;
  endtask

  // Sweep every code of every line and version through lookups
  task automatic sweep_tables(int code_step);
    edge_t edge_item;
    int    sample;
    int    count;
    count = 0;
    for (int version = 0; version < 2; version++) begin
      for (int line = 0; line < LINES; line++) begin
        for (int code = 0; code < CODES; code += code_step) begin
          sample = cycle + 1;
          edge_item = uniform_edge(sample, 1'(version), code, line, 1'b0);

          // Alternate the polarities and leave every third clock free, the
          // fastest rate that the dead time allows
          edge_item.falling = 1'(count % 2);
          schedule_edge(edge_item, sample + CAP_LATENCY);
          @(posedge clk);
          if (count % 2 == 1) begin
            @(posedge clk);
          end
          count++;
        end
      end
    end
    wait_quiet();
  endtask

  task automatic random_traffic(int cycles, int write_percent, int swap_percent, int token_percent);
    random_edges = 1'b1;
    for (int step = 0; step < cycles; step++) begin
      if ($urandom_range(99) < write_percent && write_queue.size() < 8) begin
        if ($urandom_range(7) == 0) begin
          write_window($urandom_range(LINES - 1), $urandom_range(255), $urandom_range(31));
        end else begin
          write_entry($urandom_range(LINES - 1), $urandom_range(CODES - 1), $urandom_range(8191));
        end
      end
      if ($urandom_range(999) < swap_percent * 10) begin
        swap_request = 1'b1;
      end
      if ($urandom_range(999) < token_percent * 10) begin
        token_offset = ($urandom_range(3) == 0) ? offset_model : int'($signed(16'($urandom)));
        token_idle = 1'($urandom_range(1));
        token_request = 1'b1;
      end
      @(posedge clk);
    end
    random_edges = 1'b0;
    wait_quiet();
  endtask

  // One edge from a chosen set of table entries, entered at its own latency
  task automatic directed_edge(int codes[LINES], bit late[LINES], bit held, longint directed_average);
    edge_t edge_item;
    int    sample = cycle + 2;
    edge_item = uniform_edge(sample, version_model, 0, 0, 1'b0);
    edge_item.held = held;
    for (int line = 0; line < LINES; line++) begin
      edge_item.code[line] = codes[line];
      edge_item.late[line] = late[line];
      edge_item.source[line] = line;
    end
    edge_item.directed = 1'b1;
    edge_item.directed_average = directed_average;
    schedule_edge(edge_item, sample + CAP_LATENCY + held);
    wait_quiet();
  endtask

  // Test sequence
  initial begin
    int    codes[LINES];
    bit    late[LINES];
    int    entries[8];
    edge_t edge_item;
    bit    first_falling;

    $display("tb_hl_fin: start");
    errors = 0;
    random_edges = 1'b0;
    edge_percent = 60;
    held_percent = 25;
    late_percent = 30;
    missing_percent = 15;
    ready_percent = 70;
    quiet_until = 0;
    load_request = 1'b0;
    token_request = 1'b0;
    swap_request = 1'b0;
    flush_request = 1'b0;
    table_reset_request = 1'b0;
    version_model = 1'b0;
    offset_model = 0;
    epoch_model = 0;
    expected_offset_error = 1'b0;
    write_wait = 0;
    tables_started = 1'b0;
    table_reset_cycle = 0;
    reset_pending = 1'b0;
    reset_request_cycle = 0;
    table_resets_seen = 0;
    drained_edges = 0;
    accepted_sample = '{-100, -100};
    sample_count[0] = 0;
    reset_table_model();

    // Quiet inputs through reset
    load_valid = 1'b0;
    load_value = '0;
    rollover_ready = 1'b0;
    flush = 1'b0;
    table_reset = 1'b0;
    edge_valid = 1'b0;
    edge_falling = 1'b0;
    edge_held = 1'b0;
    edge_version = 1'b0;
    edge_code = '0;
    edge_late = '0;
    edge_source = '0;
    edge_missing = 1'b0;
    token_in = 1'b0;
    pending_offset = '0;
    channel_idle = 1'b0;
    table_write_valid = 1'b0;
    window_write_valid = 1'b0;
    table_write_line = '0;
    table_write_code = '0;
    table_write_value = '0;
    window_write_window = '0;
    window_write_guard = '0;
    table_swap = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("tb_hl_fin: reset sequence and linear table content");
    wait_tables();
    sweep_tables(1);

    $display("tb_hl_fin: random traffic with table writes, windows, swaps and tokens");
    random_traffic(3000, 40, 2, 1);

    $display("tb_hl_fin: lines straddling the clock edge (average exactly 0)");
    write_entry(0, 0, 16);
    write_entry(1, 0, 15);
    write_entry(2, 3, 4081);
    write_entry(3, 5, 4080);
    write_entry(0, 1, 1);
    write_entry(1, 1, 3);
    wait_quiet();
    send_swap();
    wait_cycles(1);
    codes = '{0, 0, 3, 5};
    late = '{1'b0, 1'b0, 1'b1, 1'b1};
    directed_edge(codes, late, 1'b0, 0);
    directed_edge(codes, late, 1'b1, 0);

    // Averages at both sides of the range boundaries
    $display("tb_hl_fin: period choice at the range boundaries");
    entries = '{1, 2, 4095, 4096, 4097, 4098, 8190, 8191};
    for (int value = 0; value < 8; value++) begin
      write_entry(0, 10, entries[value]);
      write_entry(1, 10, entries[value]);
      write_entry(2, 10, entries[value]);
      write_entry(3, 10, entries[value]);
      wait_quiet();
      send_swap();
      wait_cycles(20);
      codes = '{10, 10, 10, 10};
      late = '{1'b0, 1'b0, 1'b0, 1'b0};
      directed_edge(codes, late, 1'($urandom_range(1)), longint'(entries[value]));
      late = '{1'b0, 1'b1, 1'b1, 1'b1};
      directed_edge(codes, late, 1'($urandom_range(1)), floor_quarter(4 * entries[value] - 3 * 4096 + 2));
    end

    // An edge placed two periods back in the first sample after the wrap, with
    // the last boundary table still active (8191 on code 10 of every line)
    $display("tb_hl_fin: edge before the period boundary in the first sample after the wrap");
    codes = '{10, 10, 10, 10};
    late = '{1'b0, 1'b0, 1'b0, 1'b0};
    for (int delay = LOAD_DELAY + 3; delay < LOAD_DELAY + 43; delay++) begin
      load_counter(COUNT_MODULUS - 24);
      wait_cycles(delay);
      directed_edge(codes, late, 1'b0, 8191);
    end

    $display("tb_hl_fin: held edge keeps the count of its own sample");
    for (int pair = 0; pair < 20; pair++) begin
      automatic int sample = cycle + 2;
      edge_item = random_edge(sample, 1'b0, version_model);
      schedule_edge(edge_item, sample + CAP_LATENCY);
      first_falling = edge_item.falling;
      edge_item = random_edge(sample, 1'b1, version_model);
      edge_item.falling = !first_falling;
      schedule_edge(edge_item, sample + CAP_LATENCY + 1);
      wait_cycles(3);
    end
    wait_quiet();

    $display("tb_hl_fin: offsets at both ends of the range");
    send_token(-32768, 1'b1);
    random_traffic(400, 10, 0, 0);
    send_token(32767, 1'b1);
    random_traffic(400, 10, 0, 0);

    $display("tb_hl_fin: offset rule");
    begin
      automatic int errors_before = offset_errors_seen;
      send_token(1234, 1'b0);
      wait_cycles(3);
      if (offset_model != 32767 || offset_errors_seen != errors_before + 1) begin
        fail("offset changed on a live channel or no offset error");
      end
      send_token(32767, 1'b0);
      wait_cycles(3);
      if (offset_errors_seen != errors_before + 1) begin
        fail("unchanged offset on a live channel raised an offset error");
      end
      send_token(-5, 1'b1);
      wait_cycles(3);
      if (offset_model != -5 || offset_errors_seen != errors_before + 1) begin
        fail("offset on an idle channel did not take effect");
      end
      random_edges = 1'b1;
      wait_cycles(20);
      send_token(700, 1'b0);
      wait_cycles(5);
      send_token(-700, 1'b1);
      random_traffic(200, 0, 0, 0);
    end

    $display("tb_hl_fin: counter wrap at 2^46");
    ready_percent = 30;
    load_counter(COUNT_MODULUS - 40);
    send_token(-32768, 1'b1);
    random_traffic(200, 10, 1, 0);
    load_counter(COUNT_MODULUS - 1);
    random_traffic(60, 0, 0, 0);
    send_token(32767, 1'b1);
    load_counter(COUNT_MODULUS - 3);
    random_traffic(60, 0, 0, 0);
    // Two wraps close together leave the newest epoch in the second entry
    ready_percent = 0;
    load_counter(COUNT_MODULUS - 2);
    wait_cycles(10);
    load_counter(COUNT_MODULUS - 2);
    wait_cycles(10);
    load_counter(COUNT_MODULUS - 2);
    wait_cycles(10);
    ready_percent = 70;
    wait_cycles(10);
    load_counter(12345);
    random_traffic(100, 10, 0, 0);

    $display("tb_hl_fin: flush during traffic");
    random_edges = 1'b1;
    repeat (5) begin
      wait_cycles($urandom_range(20, 5));
      flush_request = 1'b1;
      @(posedge clk);
    end
    random_edges = 1'b0;
    wait_quiet();

    $display("tb_hl_fin: swaps during full-rate traffic");
    edge_percent = 100;
    held_percent = 0;
    random_traffic(2000, 60, 5, 1);
    edge_percent = 60;
    held_percent = 25;

    $display("tb_hl_fin: freed version stays busy after a swap");
    begin
      automatic int busy_cycles = 0;
      random_edges = 1'b1;
      wait_cycles(30);
      send_swap();
      random_edges = 1'b0;
      write_entry(2, 100, 777);
      @(negedge clk);
      while (table_busy === 1'b1 && busy_cycles < 100) begin
        @(negedge clk);
        busy_cycles++;
      end
      $display("cycle %0d: table busy for %0d clocks after the swap", cycle, busy_cycles);
      if (busy_cycles < CAP_LATENCY + 1 || busy_cycles >= 100) begin
        fail("table busy after a swap out of range");
      end
      wait_quiet();
    end

    $display("tb_hl_fin: table reset during full-rate traffic, with held edges in flight");
    edge_percent = 100;
    held_percent = 40;
    repeat (4) begin
      random_edges = 1'b1;
      wait_cycles($urandom_range(40, 20));
      table_reset_request = 1'b1;
      @(posedge clk);
      wait_cycles($urandom_range(3, 0));
      if ($urandom_range(1)) begin
        send_swap();
      end
      wait_tables();
      wait_cycles($urandom_range(30, 5));
      random_edges = 1'b0;
      wait_quiet();
      sweep_tables(23);
    end
    edge_percent = 60;
    held_percent = 25;
    if (drained_edges == 0) begin
      fail("no edge was in flight at a table reset");
    end

    $display("tb_hl_fin: table reset during operation");
    random_traffic(300, 50, 2, 0);
    table_reset_request = 1'b1;
    @(posedge clk);
    wait_cycles(2);
    if (table_ready !== 1'b0 || table_busy !== 1'b1) begin
      fail("table reset did not start the sequence");
    end
    wait_tables();
    sweep_tables(7);
    random_traffic(500, 30, 2, 1);

    // Report
    $display("tb_hl_fin: %0d tags checked (%0d held, %0d directed), periods C/C-1/C-2 %0d/%0d/%0d",
             tags_checked, held_tags, directed_tags, periods_seen[0], periods_seen[1], periods_seen[2]);
    $display("tb_hl_fin: %0d writes, %0d swaps, %0d offset errors, %0d flushes, %0d wraps, %0d markers popped",
             writes_seen, swaps_seen, offset_errors_seen, flushes_seen, wraps_seen, markers_seen);
    $display("tb_hl_fin: %0d table resets, %0d edges in flight at them", table_resets_seen, drained_edges);
    if (periods_seen[0] == 0 || periods_seen[1] == 0 || periods_seen[2] == 0 || wraps_seen < 4 ||
        markers_seen == 0 || swaps_seen < 10 || writes_seen < 100 || table_resets_seen < 5) begin
      fail("test did not reach every case");
    end
    if (errors == 0) begin
      $display("tb_hl_fin: PASS");
    end else begin
      $error("tb_hl_fin: FAIL, %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $error("tb_hl_fin: FAIL, timeout");
    $finish;
  end

endmodule
