  // Stream compression tests

  localparam logic [19:0] CMP_STREAM_CTRL = 20'h00070;
  localparam int CMP_BLOCK = 32;
  localparam logic [2:0] CMP_KIND_TRIPLE = 3'd3;
  localparam logic [2:0] CMP_KIND_PAIR = 3'd4;
  localparam logic [2:0] CMP_KIND_SINGLE = 3'd5;
  // A tag more than this many clocks after the one before it is wide
  localparam int CMP_WIDE_CLOCKS = 4200;
  localparam int CMP_QUEUE_DEPTH = 1024;
  localparam int CMP_LOSSY = 15;
  localparam int CMP_EXTRA = 14;

  // Block-start cases the ring consumer has seen, numbered from each DMA reset
  logic [63:0] cmp_previous_record = '0;
  longint      cmp_overflow_first = 0;
  longint      cmp_rollover_first = 0;
  longint      cmp_pair_boundary = 0;

  function automatic int cmp_tags_in(logic [63:0] record);
    if (!record[63]) return 1;
    case (record[62:60])
      CMP_KIND_TRIPLE: return 3;
      CMP_KIND_PAIR: return 2;
      CMP_KIND_SINGLE: return 1;
      default: return 0;
    endcase
  endfunction

  // Records of the current DMA epoch
  logic [63:0] cmp_epoch[$];

  function automatic void cmp_observe(longint number, logic [63:0] record);
    if (number == 0) cmp_epoch.delete();
    cmp_epoch.push_back(record);
    if (number % CMP_BLOCK == 0 && record[63]) begin
      if (record[62:60] == `HL_KIND_ROLLOVER) cmp_rollover_first++;
      if (record[62:60] == `HL_KIND_OVERFLOW) begin
        cmp_overflow_first++;
        if (number > 0 && cmp_previous_record[63] && cmp_previous_record[62:60] == CMP_KIND_PAIR)
          cmp_pair_boundary++;
      end
    end
    cmp_previous_record = record;
  endfunction

  task automatic cmp_set(bit on);
    write_register(CMP_STREAM_CTRL, 32'(on));
    write_register(`HL_REG_APPLY, 32'h1);
    note($sformatf("COMPRESS %0d", on));
  endtask

  // Bring the block up with compression taken by the apply that enables the channels
  task automatic cmp_bring_up(int log2_bytes, logic [CHANNELS-1:0] enable, int offsets[CHANNELS],
                              logic [31:0] control_bits = 32'h0F);
    reset_block();
    wait_tables_ready();
    configure_ring(ring_base, log2_bytes);
    set_offsets(offsets);
    write_register(CMP_STREAM_CTRL, 32'h1);
    expect_register(CMP_STREAM_CTRL, '1, 32'h1, "STREAM_CTRL before the apply");
    set_channels(enable, control_bits);
    note("COMPRESS 1");
    clear_irq();
    consumed = 0;
    consumer_resume();
  endtask

  // One tag on a rising-only channel: the line rises and falls again five periods later
  function automatic void cmp_pulse(int channel, real at);
    u_line.add_edge(channel, at, 1);
    u_line.add_edge(channel, at + 5.0 * PERIOD, 0);
  endfunction

  // One tag on a rising-only channel from a pulse of one period, so that the next can follow three periods on
  function automatic void cmp_pulse_short(int channel, real at);
    u_line.add_edge(channel, at, 1);
    u_line.add_edge(channel, at + PERIOD, 0);
  endfunction

  task automatic cmp_wait_head(logic [31:0] expected, int limit, string what);
    logic [31:0] head;
    int          waited = 0;
    read_register(`HL_REG_RING_HEAD, head);
    while (head != expected && waited < limit) begin
      wait_clocks(20);
      waited += 20;
      read_register(`HL_REG_RING_HEAD, head);
    end
    if (head != expected)
      fail($sformatf("%s: RING_HEAD %0d after %0d clocks, expected %0d", what, head, waited, expected));
  endtask

  // Wait for the ring consumer to read up to a head already reached
  task automatic cmp_wait_consumed(logic [31:0] head, string what);
    int waited = 0;
    while (32'(consumed) != head && waited < 1000) begin
      wait_clocks(10);
      waited += 10;
    end
    if (32'(consumed) != head) fail($sformatf("%s: %0d records consumed, RING_HEAD %0d", what, consumed, head));
  endtask

  // Flush until the head stays put, with the memory answering in 10 to 40 clocks
  task automatic cmp_settle(output logic [31:0] head);
    logic [31:0] previous;
    int          still = 0;
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    read_register(`HL_REG_RING_HEAD, previous);
    while (still < 300) begin
      wait_clocks(50);
      read_register(`HL_REG_RING_HEAD, head);
      if (head == previous) still += 50;
      else still = 0;
      previous = head;
    end
  endtask

  // Write exactly one record: a lone tag goes out full or is released as a single by the flush
  task automatic cmp_step(int channel, inout logic [31:0] head);
    cmp_pulse(channel, u_line.edge_time(edge_now() + 4) + 0.37 * PERIOD);
    wait_clocks(150);
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    head++;
    cmp_wait_head(head, 1000, "one record per lone tag");
  endtask

  task automatic cmp_steps_to(int slot, int channel, inout logic [31:0] head);
    int steps = 0;
    while (head % CMP_BLOCK != slot) begin
      cmp_step(channel, head);
      steps++;
    end
    $display("%s: %0d lone tags to record %0d", test_name, steps, head);
  endtask

  // Load the coarse counter with every channel disabled and idle and nothing held, then enable them again
  task automatic cmp_load(logic [63:0] value, logic [CHANNELS-1:0] enable, logic [31:0] control_bits,
                          output longint start);
    set_channels('0, control_bits);
    for (int channel = 0; channel < CHANNELS; channel++) wait_idle(channel);
    write_register(`HL_REG_LOAD_LO, value[31:0]);
    write_register(`HL_REG_LOAD_HI, value[63:32]);
    write_register(`HL_REG_LOAD, 32'h1);
    expect_register(`HL_REG_ERROR, 32'h2, 32'h0, "ERROR.LOAD after a load with nothing held");
    start = load_edge + 4;
    set_channels(enable, control_bits);
  endtask

  // Time of an edge at a phase of a clock, checked clear of every tap of the mirrored lines
  function automatic real cmp_at(longint index, real phase);
    real at = u_line.edge_time(index) + phase;
    if (!u_line.clear_of_taps(0, at)) fail($sformatf("edge at clock %0d phase %.1f ps meets a tap", index, phase));
    return at;
  endfunction

  // Leave tags held: a wide tag goes out full and the two short ones after it are held
  task automatic cmp_hold_two();
    longint start;
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'd0);
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    wait_clocks(CMP_WIDE_CLOCKS);
    start = edge_now() + 8;
    for (int channel = 0; channel < 3; channel++)
      u_line.add_edge(channel, u_line.edge_time(start + channel) + 0.37 * PERIOD, !u_line.current_level(channel));
    wait_clocks(200);
  endtask

  // The encoder's record number, anchor flag and held tags, by the classes of the tags it takes (0 short,
  // 1 long, 2 wide)
  typedef struct {
    longint number;
    bit     flag;
    int     held;
    bit     held_short[2];
  } cmp_state_t;

  function automatic void cmp_count_write(inout cmp_state_t state, input bit full_tag);
    bit full = full_tag;
    do begin
      state.number++;
      if (full) state.flag = 0;
      if (state.number % CMP_BLOCK == 0) state.flag = 1;
      full = state.flag && state.held > 0;
      if (full) begin
        state.held--;
        state.held_short[0] = state.held_short[1];
      end
    end while (full);
  endfunction

  function automatic void cmp_count_tag(inout cmp_state_t state, input int kind);
    if (state.flag) begin
      cmp_count_write(state, 1);
    end else if (kind == 2) begin
      if (state.held > 0) begin
        state.held = 0;
        cmp_count_write(state, 0);
      end
      cmp_count_write(state, 1);
    end else if (state.held == 0) begin
      state.held = 1;
      state.held_short[0] = kind == 0;
    end else if (state.held == 1 && kind == 0 && state.held_short[0]) begin
      state.held = 2;
      state.held_short[1] = 1;
    end else if (state.held == 1 || kind == 0) begin
      state.held = 0;
      cmp_count_write(state, 0);
    end else begin
      // The new tag is held before the pair goes out
      state.held = 1;
      state.held_short[0] = 0;
      cmp_count_write(state, 0);
    end
  endfunction

  task automatic cmp_read_counts(int channel, output longint accepted, output longint lost);
    logic [47:0] value;
    u_host.read_wide(channel_register(channel, `HL_CH_ACCEPTED_LO), value);
    accepted = longint'(value);
    u_host.read_wide(channel_register(channel, `HL_CH_LOST_LO), value);
    lost = longint'(value);
  endtask

  // Poll a queue level until it reaches a value (at) or leaves it
  task automatic cmp_wait_level(int channel, int value, bit at, int limit, string what);
    logic [31:0] level;
    int          waited = 0;
    read_register(channel_register(channel, `HL_CH_QUEUE_LEVEL), level);
    while ((level[10:0] == value) != at && waited < limit) begin
      wait_clocks(10);
      waited += 10;
      read_register(channel_register(channel, `HL_CH_QUEUE_LEVEL), level);
    end
    if ((level[10:0] == value) != at) fail($sformatf("%s: queue level %0d after %0d clocks", what, level, waited));
    $display("%s: queue level %0d after %0d clocks", test_name, level, waited);
  endtask

  // Poll a queue level until it has stayed put for 1000 clocks
  task automatic cmp_wait_still(int channel, output logic [31:0] level);
    logic [31:0] previous;
    int          still = 0;
    int          waited = 0;
    read_register(channel_register(channel, `HL_CH_QUEUE_LEVEL), previous);
    while (still < 1000 && waited < 20000) begin
      wait_clocks(50);
      waited += 50;
      read_register(channel_register(channel, `HL_CH_QUEUE_LEVEL), level);
      if (level == previous) still += 50;
      else still = 0;
      previous = level;
    end
    if (still < 1000) fail($sformatf("queue level still moving after %0d clocks", waited));
    level = previous & 32'h7FF;
  endtask

  // Random traffic with host flushes, an overload burst and sparse traffic
  task automatic test_cmp_random();
    int     offsets[CHANNELS];
    longint first;
    int     flushes = 0;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 8001) - 4000;
    u_memory.awready_percent = 70;
    u_memory.wready_percent = 80;
    cmp_bring_up(13, '1, offsets);
    first = edge_now();

    $display("cmp-random: sixteen channels at about 0.7 tags per clock with host flushes");
    interval_min = 8.0;
    interval_max = 40.0;
    traffic_all(TRAFFIC_RANDOM);
    repeat (12) begin
      wait_clocks(150 + $urandom % 450);
      write_register(`HL_REG_DMA_CTRL, 32'h3);
      flushes++;
    end

    $display("cmp-random: overload at about four tags per clock for 1200 clocks");
    interval_min = 0.4;
    interval_max = 7.6;
    wait_clocks(1200);
    traffic_stop();
    wait_clocks(3000);

    $display("cmp-random: sparse traffic with long and wide deltas");
    interval_min = 100.0;
    interval_max = 6000.0;
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(12000);
    traffic_stop();
    drain();
    log_counters("cmp-random");
    segment("cmp_random", first, edge_now(), "exact", 0, 0);
    $display("cmp-random: %0d host flushes, %0d full tags, %0d coded records with %0d tags, %0d overflow records",
             flushes, tag_records, coded_records, coded_tags, overflow_records);
  endtask

  // Held tags and no later traffic, released by a host flush and by the timeout
  task automatic test_cmp_held();
    int          offsets[CHANNELS];
    longint      first;
    logic [31:0] head;
    logic [31:0] status;
    logic [31:0] expected_head = 0;
    longint      driven = 0;
    foreach (offsets[channel]) offsets[channel] = 0;
    u_memory.latency_min = 10;
    u_memory.latency_max = 40;
    cmp_bring_up(13, 16'h000F, offsets, 32'h07);
    write_register(`HL_REG_IRQ_TIMER, 32'd200);
    first = edge_now();

    for (int round = 0; round < 4; round++) begin
      int     held;
      bit     by_timeout;
      longint start;
      held = round % 2 + 1;
      by_timeout = round >= 2;
      write_register(`HL_REG_FLUSH_TIMEOUT, by_timeout ? 32'd1000 : 32'd0);
      clear_irq();

      // A lead tag, full because the one before it is far, then the tags to hold
      $display("cmp-held: %s with %0d tag%s held and no later traffic", by_timeout ? "flush timeout" : "host flush",
               held, held > 1 ? "s" : "");
      note($sformatf("CMP_HELD %0d %0d", held, by_timeout));
      start = edge_now() + 8;
      cmp_pulse(0, u_line.edge_time(start) + 0.37 * PERIOD);
      for (int index = 1; index <= held; index++) cmp_pulse(index, u_line.edge_time(start + index) + 0.37 * PERIOD);
      driven += held + 1;
      wait_clocks(300);
      read_register(`HL_REG_RING_HEAD, head);
      if (head != expected_head) fail($sformatf("round %0d: RING_HEAD %0d before the flush, expected %0d", round, head,
                                                expected_head));
      read_register(`HL_REG_IRQ_STATUS, status);
      if (status[`HL_IRQ_TIMER]) fail($sformatf("round %0d: timer interrupt before the flush", round));

      // Without a flush the tags stay where they are
      if (!by_timeout) begin
        wait_clocks(1500);
        read_register(`HL_REG_RING_HEAD, head);
        if (head != expected_head) fail($sformatf("round %0d: RING_HEAD %0d with no flush", round, head));
        write_register(`HL_REG_DMA_CTRL, 32'h3);
      end
      expected_head += 2;
      cmp_wait_head(expected_head, by_timeout ? 2000 : 600, $sformatf("round %0d", round));
      wait_clocks(300);
      expect_irq(`HL_IRQ_TIMER, 1, $sformatf("round %0d: timer interrupt after the flush", round));
      if (tag_records + coded_tags != driven)
        fail($sformatf("round %0d: %0d tags in the ring, %0d driven", round, tag_records + coded_tags, driven));
      wait_clocks(CMP_WIDE_CLOCKS);
    end
    drain();
    log_counters("cmp-held");
    segment("cmp_held", first, edge_now(), "exact", 0, 0);
  endtask

  // Block starts: a rollover marker after a held tag, then an overflow record after a pair
  task automatic test_cmp_anchors();
    int          offsets[CHANNELS];
    longint      first;
    logic [31:0] head;
    longint      wrap_edge;
    longint      start;
    longint      accepted_before;
    longint      accepted_after;
    longint      lost_before;
    longint      lost_after;
    longint      ahead;
    int          extra;
    logic [31:0] level;
    logic [31:0] held_level;
    int          blocks;
    foreach (offsets[channel]) offsets[channel] = 0;
    u_memory.latency_min = 10;
    u_memory.latency_max = 40;
    cmp_bring_up(13, 16'h00FF, offsets, 32'h07);
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'd0);
    first = edge_now();

    // Lone tags up to record 30 of a block, then a lead tag in 30 and tag a held for 31
    $display("cmp-anchors: rollover marker in a block's first slot with a tag held before it");
    cmp_settle(head);
    cmp_steps_to(CMP_BLOCK - 2, 0, head);
    segment("cmp_steps", first, edge_now(), "exact", 0, 0);
    cmp_load((64'd1 << 46) - 64'd2000, 16'h00FF, 32'h07, start);
    first = edge_now();
    wrap_edge = start + 2000;
    if (wrap_edge - edge_now() < 500) fail("counter load too slow to reach the wrap");
    note($sformatf("WRAP %0d", wrap_edge));
    cmp_pulse(1, u_line.edge_time(wrap_edge - 400) + 0.37 * PERIOD);
    cmp_pulse(2, u_line.edge_time(wrap_edge - 100) + 0.37 * PERIOD);

    // Tag b after the wrap is full, and c, d and e make a triple
    for (int index = 0; index < 4; index++)
      cmp_pulse(3 + index, u_line.edge_time(wrap_edge + 10 + index) + 0.37 * PERIOD);
    while (edge_now() < wrap_edge + 200) @(negedge clk);
    expect_irq(`HL_IRQ_ROLLOVER, 1, "rollover");
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    head += 5;
    cmp_wait_head(head, 1000, "single, marker, full tag and triple around the wrap");
    cmp_wait_consumed(head, "records around the wrap");
    if (cmp_rollover_first == 0) fail("no rollover marker in a block's first slot");
    segment("cmp_wrap", first, edge_now(), "exact", 0, 0);

    // Overflow record behind a pair in a block's first slot. The numbering starts at a DMA reset with the ring
    // consumer stopped, so the ring fills with short tags of one channel and its queue drops tags. The channel's
    // counters give the tags ahead of the flagged one, and the encoder's count of records and held tags sets how
    // many tags of a second channel go between them. The flagged tag must reach the queue while it is more than
    // half full, or the drops end in a tagless entry, so the host frees the ring a block at a time and holds it
    // full again until the queue has room but stays above half full, and the tags are driven only then.
    $display("cmp-anchors: flagged tag and its overflow record at a block boundary with two tags held");
    set_channels((16'h1 << CMP_LOSSY) | (16'h1 << CMP_EXTRA), 32'h0F);
    write_register(channel_register(CMP_EXTRA, `HL_CH_CTRL), 32'h07);
    write_register(`HL_REG_APPLY, 32'h1);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (channel != CMP_LOSSY && channel != CMP_EXTRA) wait_idle(channel);
    cmp_settle(head);
    cmp_wait_consumed(head, "records before the DMA reset");
    consumer_pause();
    note($sformatf("SOFT %0d", `HL_RESET_DMA));
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_DMA);
    note("SOFT_END");
    ring_epoch++;
    consumed = 0;
    write_register(`HL_REG_DMA_CTRL, 32'h1);
    clear_irq();
    first = edge_now();
    cmp_read_counts(CMP_LOSSY, accepted_before, lost_before);

    // Fill the ring and the queue, then stop with the drop run open
    u_memory.latency_min = 100;
    u_memory.latency_max = 400;
    interval_period[CMP_LOSSY] = PERIOD * 1.52;
    next_edge[CMP_LOSSY] = u_line.edge_time(edge_now() + 4) + 0.37 * PERIOD;
    traffic[CMP_LOSSY] = TRAFFIC_PERIODIC;
    cmp_wait_level(CMP_LOSSY, CMP_QUEUE_DEPTH, 1, 30000, "queue full behind the full ring");
    wait_clocks(300);
    traffic_stop();
    wait_clocks(CMP_WIDE_CLOCKS);
    cmp_read_counts(CMP_LOSSY, accepted_after, lost_after);
    ahead = accepted_after - accepted_before - (lost_after - lost_before);
    if (lost_after == lost_before) fail("no tag dropped behind the full ring");

    // A wide tag of the second channel goes out full, and the short tags after it bring two held to slot 31
    extra = -1;
    for (int count = 0; count < 4 * CMP_BLOCK && extra < 0; count++) begin
      cmp_state_t state;
      state.number = 0;
      state.flag = 1;
      state.held = 0;
      state.held_short = '{0, 0};
      repeat (ahead) cmp_count_tag(state, 0);
      cmp_count_tag(state, 2);
      repeat (count) cmp_count_tag(state, 0);
      if (state.held == 2 && state.number % CMP_BLOCK == CMP_BLOCK - 1) extra = count;
    end
    $display("cmp-anchors: %0d tags of channel %0d ahead of the drops, a wide tag and %0d short tags of channel %0d",
             ahead, CMP_LOSSY, extra, CMP_EXTRA);
    if (extra < 0) fail("no count of short tags leaves two held before a block's last slot");

    // Free the ring a block at a time until the queue has drained to three quarters, holding it full in between
    expect_register(channel_register(CMP_LOSSY, `HL_CH_STATUS), 32'h1 << `HL_CH_STATUS_LOSS,
                    32'h1 << `HL_CH_STATUS_LOSS, "loss pending behind the full ring");
    blocks = 0;
    held_level = CMP_QUEUE_DEPTH;
    while (held_level > CMP_QUEUE_DEPTH * 3 / 4 && blocks < CMP_QUEUE_DEPTH / CMP_BLOCK) begin
      consume_once(consumed + CMP_BLOCK);
      blocks++;
      cmp_wait_head(32'(consumed + (longint'(1) << (ring_log2 - 3))), 2000, "ring full again after a block was freed");
      cmp_wait_still(CMP_LOSSY, held_level);
    end
    $display("cmp-anchors: %0d blocks freed, queue held at %0d with the ring full", blocks, held_level);
    if (held_level <= CMP_QUEUE_DEPTH / 2 || held_level >= CMP_QUEUE_DEPTH)
      fail($sformatf("queue held at %0d with the ring full, not between half and full", held_level));
    expect_register(channel_register(CMP_LOSSY, `HL_CH_STATUS), 32'h1 << `HL_CH_STATUS_LOSS,
                    32'h1 << `HL_CH_STATUS_LOSS, "loss still pending once the queue has room");

    // Drive the second channel, the flagged tag and three more while the ring is held full
    start = edge_now() + 4;
    cmp_pulse_short(CMP_EXTRA, u_line.edge_time(start) + 0.37 * PERIOD);
    for (int index = 1; index <= extra; index++)
      cmp_pulse_short(CMP_EXTRA, u_line.edge_time(start + 3 * index) + 0.37 * PERIOD);
    for (int index = 0; index < 4; index++)
      u_line.add_edge(CMP_LOSSY, u_line.edge_time(start + 3 * extra + 2 + 2 * index) + 0.37 * PERIOD,
                      index % 2 == 0);
    while (edge_now() < start + 3 * extra + 20) @(negedge clk);
    cmp_wait_level(CMP_LOSSY, held_level + 4, 1, 200, "flagged tag and three more in the held queue");
    read_register(channel_register(CMP_LOSSY, `HL_CH_QUEUE_LEVEL), level);
    if (level <= CMP_QUEUE_DEPTH / 2)
      fail($sformatf("queue level %0d once the flagged tag was driven, a tagless entry may have ended the drops",
                     level));

    // Release the ring
    consumer_resume();

    // No flush until every tag has passed the encoder, since a flush releases held tags
    cmp_wait_level(CMP_LOSSY, 0, 1, 4000, "queue empty after the flagged tag");
    cmp_wait_level(CMP_EXTRA, 0, 1, 1000, "second channel's queue empty");
    wait_clocks(200);
    drain();
    $display("cmp-anchors: %0d overflow records in a block's first slot, %0d of them after a pair",
             cmp_overflow_first, cmp_pair_boundary);
    segment("cmp_boundary", first, edge_now(), "exact", ring_epoch, ring_epoch);
    if (cmp_overflow_first == 0) fail("no overflow record in a block's first slot");
    if (cmp_pair_boundary == 0) fail("no overflow record in a block's first slot after a pair");
    log_counters("cmp-anchors");
  endtask

  // Deltas of exactly 0, 2^14 - 1, 2^14, 2^24 - 1 and 2^24 from channel offsets on mirrored lines
  task automatic test_cmp_deltas();
    int          offsets[CHANNELS];
    longint      first;
    logic [31:0] head;
    longint      base;
    longint      start;
    longint      wrap_edge;
    real         phase;
    foreach (offsets[channel]) offsets[channel] = 0;
    offsets[2] = 16383;
    offsets[3] = 32767;
    offsets[4] = 32766;
    offsets[5] = 32766;
    u_memory.latency_min = 10;
    u_memory.latency_max = 40;
    u_line.mirror(1);
    cmp_bring_up(13, 16'h00FF, offsets, 32'h07);
    first = edge_now();

    // A phase clear of every tap, so that equal phases give equal codes
    base = edge_now() + 40;
    phase = 0.1 * PERIOD;
    while (phase < 0.9 * PERIOD && !u_line.clear_of_taps(0, u_line.edge_time(base) + phase)) phase += 7.3;
    $display("cmp-deltas: deltas 0, 16383 and 16384 at one instant, 2^24 - 1 and 2^24 after 4096 and 8192 periods");
    for (int channel = 0; channel < 4; channel++) cmp_pulse(channel, cmp_at(base, phase));
    cmp_pulse(4, cmp_at(base + 4096, phase));
    cmp_pulse(5, cmp_at(base + 8192, phase));
    while (edge_now() < base + 8192 + 200) @(negedge clk);
    cmp_settle(head);
    segment("cmp_bounds", first, edge_now(), "exact", 0, 0);

    // A counter load 2^40 periods on gives a delta far above 2^24
    $display("cmp-deltas: a tag after a counter load to 2^40");
    cmp_load(64'd1 << 40, 16'h00FF, 32'h07, start);
    first = edge_now();
    cmp_pulse(6, cmp_at(edge_now() + 20, phase));
    wait_clocks(200);
    cmp_settle(head);
    segment("cmp_far", first, edge_now(), "exact", 0, 0);

    // A tag every period from 20 before the wrap to 20 after it, so that one is coded across the wrap
    $display("cmp-deltas: a tag every period across the 58-bit wrap with the rollover marker among them");
    cmp_load((64'd1 << 46) - 64'd2000, 16'h00FF, 32'h07, start);
    first = edge_now();
    wrap_edge = start + 2000;
    if (wrap_edge - edge_now() < 500) fail("counter load too slow to reach the wrap");
    note($sformatf("WRAP %0d", wrap_edge));
    cmp_pulse(6, cmp_at(wrap_edge - 400, phase));
    for (int index = 0; index < 40; index++) begin
      int channels[4] = '{0, 1, 6, 7};
      cmp_pulse_short(channels[index % 4], cmp_at(wrap_edge - 20 + index, phase));
    end
    while (edge_now() < wrap_edge + 200) @(negedge clk);
    expect_irq(`HL_IRQ_ROLLOVER, 1, "rollover");
    cmp_settle(head);
    u_line.mirror(0);
    log_counters("cmp-deltas");
    segment("cmp_wrap", first, edge_now(), "exact", 0, 0);
  endtask

  // Mode changes at full rate, DMA soft resets in mid-traffic and a DMA error stop
  task automatic test_cmp_modes();
    int          offsets[CHANNELS];
    longint      first;
    longint      failed_burst;
    logic [31:0] status;
    logic [31:0] head;
    logic [31:0] later;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    cmp_bring_up(14, '1, offsets);

    // Compression turned off and on at one tag per clock
    first = edge_now();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * CHANNELS;
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + PERIOD * channel + random_real(0.0, PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    for (int change = 0; change < 6; change++) begin
      wait_clocks(600 + $urandom % 400);
      $display("cmp-modes: compression %s at edge %0d", change % 2 ? "on" : "off", edge_now());
      cmp_set(change % 2 == 1);
    end
    wait_clocks(600);
    traffic_stop();

    // Plain mode with tags held for certain
    $display("cmp-modes: compression off with tags held and no traffic");
    cmp_hold_two();
    cmp_set(0);
    wait_clocks(200);
    cmp_set(1);
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'd64);
    drain();
    segment("cmp_modes", first, edge_now(), "exact", 0, 0);

    // A DMA soft reset with tags held for certain
    $display("cmp-modes: DMA soft reset with tags held and no traffic");
    first = edge_now();
    cmp_hold_two();
    consumer_pause();
    note($sformatf("SOFT %0d", `HL_RESET_DMA));
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_DMA);
    note("SOFT_END");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE");
    ring_epoch++;
    consumed = 0;
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'd64);
    write_register(`HL_REG_DMA_CTRL, 32'h1);
    consumer_resume();
    segment("cmp_dma_held", first, edge_now(), "gap", ring_epoch - 1, ring_epoch);

    // DMA soft resets in mid-traffic drop the held tags
    interval_min = 8.0;
    interval_max = 24.0;
    for (int step = 0; step < 3; step++) begin
      first = edge_now();
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(1000 + $urandom % 1000);
      $display("cmp-modes: DMA soft reset in mid-traffic at edge %0d", edge_now());
      consumer_pause();
      note($sformatf("SOFT %0d", `HL_RESET_DMA));
      u_host.random_delays = 0;
      write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_DMA);
      note("SOFT_END");
      read_register(`HL_REG_RING_HEAD, head);
      if (head != 0) fail($sformatf("RING_HEAD %0d in the first clock after a DMA reset", head));
      u_host.random_delays = 1;
      expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE");
      ring_epoch++;
      consumed = 0;
      write_register(`HL_REG_DMA_CTRL, 32'h1);
      consumer_resume();
      wait_clocks(1500);
      traffic_stop();
      drain();
      segment($sformatf("cmp_dma_%0d", step), first, edge_now(), "gap", ring_epoch - 1, ring_epoch);
    end

    // Error stop: a flush and the timeout write nothing more
    first = edge_now();
    failed_burst = u_memory.bursts + 20;
    u_memory.error_burst = failed_burst;
    traffic_all(TRAFFIC_RANDOM);
    $display("cmp-modes: error response on burst %0d", failed_burst);
    while (u_memory.bursts <= failed_burst) @(negedge clk);
    wait_clocks(800);
    read_register(`HL_REG_DMA_STATUS, status);
    if (!status[1]) fail($sformatf("DMA_STATUS 0x%08h after an error", status));
    expect_irq(`HL_IRQ_DMA_ERROR, 1, "DMA error");
    traffic_stop();
    read_register(`HL_REG_RING_HEAD, head);
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    wait_clocks(1000);
    read_register(`HL_REG_RING_HEAD, later);
    if (later != head) fail($sformatf("RING_HEAD moved from %0d to %0d after an error stop", head, later));
    consumer_pause();
    consume_once();
    u_memory.error_burst = -1;
    segment("cmp_error", first, edge_now(), "prefix", ring_epoch, ring_epoch);

    // Restart with a DMA soft reset and run on
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_CHANNELS);
    note("CLEAR");
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_DMA);
    expect_register(`HL_REG_RING_HEAD, '1, 32'h0, "RING_HEAD after DMA reset");
    ring_epoch++;
    consumed = 0;
    write_register(`HL_REG_DMA_CTRL, 32'h1);
    clear_irq();
    consumer_resume();
    wait_clocks(64);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(2000);
    traffic_stop();
    drain();
    log_counters("cmp-modes");
    segment("cmp_after", first, edge_now(), "exact", ring_epoch, ring_epoch);
  endtask

  // Ring held full for 10,000 clocks at one tag per clock, then released
  task automatic test_cmp_held_full();
    int     offsets[CHANNELS];
    longint first;
    foreach (offsets[channel]) offsets[channel] = 0;
    cmp_bring_up(13, 16'h000F, offsets);
    first = edge_now();
    for (int channel = 0; channel < 4; channel++) begin
      interval_period[channel] = PERIOD * 4;
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + PERIOD * channel + random_real(0.0, 0.5 * PERIOD);
      traffic[channel] = TRAFFIC_PERIODIC;
    end
    wait_clocks(2000);
    $display("cmp-held-full: ring held full for 10000 clocks at one tag per clock");
    consumer_pause();
    note("HOLD");
    wait_clocks(10000);
    note("RELEASE");
    poll_min = 4;
    poll_max = 8;
    consumer_resume();
    wait_clocks(20000);
    traffic_stop();
    drain();
    log_counters("cmp-held-full");
    segment("cmp_held_full", first, edge_now(), "exact", 0, 0);
    $display("cmp-held-full: %0d overflow records after the hold", overflow_records);
    if (overflow_records < 4) fail("fewer than four overflow records after the ring was held full");
  endtask

  // Stream target with compression: one tag per clock into the memory model
  task automatic test_cmp_stream();
    int     offsets[CHANNELS];
    longint first;
    longint records;
    longint tags;
    real    ratio;
    for (int channel = 0; channel < CHANNELS; channel++) offsets[channel] = (channel < CHANNELS / 2) ? -32768 : 32767;
    poll_min = 16;
    poll_max = 32;
    u_memory.latency_min = 100;
    u_memory.latency_max = 400;
    cmp_bring_up(20, '1, offsets);
    first = edge_now();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * CHANNELS;
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + PERIOD * channel + random_real(0.0, PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    $display("cmp-stream: %0d tags at one per clock with compression, offsets -32768 and +32767", stream_tags);
    while (total_edges() < stream_tags) begin
      wait_clocks(4096);
      if (edge_now() % 65536 < 4096)
        $display("cmp-stream: %0d edges driven, %0d records consumed", total_edges(), consumed);
    end
    traffic_stop();
    drain();
    log_counters("cmp-stream");
    segment("cmp_stream", first, edge_now(), "exact", 0, 0);

    records = tag_records + coded_records + overflow_records + rollover_records;
    tags = tag_records + coded_tags;
    ratio = real'(tags) / real'(records);
    $display("cmp-stream: %0d tags in %0d records, compression ratio %.3f tags per record (make %s)",
             tags, records, ratio, make_target);

    log_stream_rate("cmp-stream", "tags", tags);
    if (overflow_records != 0) fail($sformatf("%0d overflow records", overflow_records));
    if (tags < stream_tags) fail($sformatf("%0d tags in the ring, %0d driven", tags, stream_tags));
    $fdisplay(log_file, "G %0d RATIO %.6f", edge_now(), ratio);
  endtask

  task automatic run_compress_test(string name, output bit found);
    found = 1;
    case (name)
      "cmp-random": test_cmp_random();
      "cmp-held": test_cmp_held();
      "cmp-anchors": test_cmp_anchors();
      "cmp-deltas": test_cmp_deltas();
      "cmp-modes": test_cmp_modes();
      "cmp-held-full": test_cmp_held_full();
      "cmp-stream": test_cmp_stream();
      default: found = 0;
    endcase
  endtask
