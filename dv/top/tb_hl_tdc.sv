// Handloom-TDC top-level testbench

`timescale 1ps/1fs

`include "hl_defs.vh"

module tb_hl_tdc;

  parameter int CHANNELS = 16;
  parameter int HAS_HST = 1;
`ifdef HL_TB_NO_WND
  parameter int HAS_WND = 0;
`else
  parameter int HAS_WND = 1;
`endif

  localparam real    PERIOD = 1.0e6 / 480.0;
  localparam longint COARSE_TOP = 64'd1 << 46;

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;

  always #(PERIOD / 2.0) clk = !clk;

  `include "tb_hl_tdc_dut.svh"

  hl_delay_line #(
    .CHANNELS(CHANNELS)
  ) u_line (
    .clk       (clk),
    .cal_select(cal_select),
    .tap_data  (tap_data)
  );

  `include "hl_axil_host_instance.svh"

  // Run settings
  string  test_name = "main";
  string  out_dir = "build/top";
  string  make_target = "test-top-stream";
  int     seed = 1;
  longint stream_tags = 65536;
  longint timeout_clocks = 2000000;
  int     errors = 0;
  int     log_file = 0;
  longint clocks = 0;

  // Register helpers
  function automatic logic [19:0] channel_register(int channel, logic [5:0] offset);
    return `HL_REG_CHANNEL_BASE + `HL_REG_CHANNEL_STRIDE * 20'(channel) + 20'(offset);
  endfunction

  task automatic write_register(logic [19:0] address, logic [31:0] data,
                                logic [1:0] expected = `HL_RESP_OKAY);
    u_host.write(address, data, expected);
  endtask

  task automatic read_register(logic [19:0] address, output logic [31:0] data,
                               input logic [1:0] expected = `HL_RESP_OKAY);
    u_host.read(address, data, expected);
  endtask

  task automatic expect_register(logic [19:0] address, logic [31:0] mask, logic [31:0] expected, string what);
    logic [31:0] data;
    read_register(address, data);
    if ((data & mask) !== (expected & mask)) fail($sformatf("%s: read 0x%08h, expected 0x%08h under mask 0x%08h",
                                                            what, data, expected, mask));
  endtask

  function automatic void fail(string text);
    errors++;
    $error("%s: %s", test_name, text);
  endfunction

  // Edge numbers and the event log
  function automatic longint edge_now();
    return u_line.sample - u_line.origin;
  endfunction

  function automatic void note(string text);
    if (log_file != 0) $fdisplay(log_file, "X %0d %s", edge_now(), text);
  endfunction

  task automatic wait_clocks(longint count);
    repeat (count) @(negedge clk);
  endtask

  // Bus monitor, numbered like the delay line
  longint      monitor_edge = -1;
  bit          write_address_seen = 0;
  bit          write_data_seen = 0;
  logic [19:0] monitor_address;
  logic [31:0] monitor_data;
  logic [3:0]  monitor_strobe;
  logic [19:0] monitor_read_address;
  bit          reset_seen = 0;
  longint      load_edge = -1;
  // Coarse count minus edge number, which an accepted counter load changes
  longint      count_offset = 0;

  always @(posedge clk) begin
    automatic longint number;
    monitor_edge++;
    clocks++;
    number = monitor_edge - u_line.origin;
    if (!rst_n) begin
      if (reset_seen && (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0))
        fail("a subordinate ready is high during reset");
      reset_seen = 1;
      write_address_seen = 0;
      write_data_seen = 0;
    end else begin
      reset_seen = 0;
      if (s_axil_awvalid && s_axil_awready) begin
        write_address_seen = 1;
        monitor_address = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        write_data_seen = 1;
        monitor_data = s_axil_wdata;
        monitor_strobe = s_axil_wstrb;
      end
      if (write_address_seen && write_data_seen) begin
        if (log_file != 0)
          $fdisplay(log_file, "W %0d %05h %08h %h", number, monitor_address, monitor_data, monitor_strobe);
        if (monitor_address == `HL_REG_LOAD && monitor_data[0]) load_edge = number;
        write_address_seen = 0;
        write_data_seen = 0;
      end
      if (s_axil_bvalid && s_axil_bready && log_file != 0) $fdisplay(log_file, "B %0d %0d", number, s_axil_bresp);
      if (s_axil_arvalid && s_axil_arready) monitor_read_address = s_axil_araddr;
      if (s_axil_rvalid && s_axil_rready && log_file != 0)
        $fdisplay(log_file, "R %0d %05h %08h %0d", number, monitor_read_address, s_axil_rdata, s_axil_rresp);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (clocks > timeout_clocks) begin
      $display("FAIL %s: watchdog after %0d clocks", test_name, clocks);
      $fatal(1, "watchdog");
    end
  end

  // Traffic
  typedef enum int {
    TRAFFIC_OFF,
    TRAFFIC_RANDOM,
    TRAFFIC_PERIODIC
  } traffic_t;

  traffic_t traffic [CHANNELS];
  real      next_edge [CHANNELS];
  real      interval_min = 1.0;
  real      interval_max = 7.0;
  real      interval_period [CHANNELS];
  longint   edges_driven [CHANNELS];

  function automatic real random_real(real low, real high);
    return low + (high - low) * real'($urandom) / 4294967296.0;
  endfunction

  // Schedule edges a few clocks ahead of the delay line
  always @(negedge clk) begin
    if (u_line.origin_set) begin
      automatic real horizon = u_line.edge_time(edge_now() + 6);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (traffic[channel] == TRAFFIC_OFF) continue;
        if (next_edge[channel] < u_line.edge_time(edge_now() + 2))
          next_edge[channel] = u_line.edge_time(edge_now() + 2) + random_real(0.0, PERIOD);
        while (next_edge[channel] < horizon) begin
          u_line.add_edge(channel, next_edge[channel], !u_line.current_level(channel));
          edges_driven[channel]++;
          if (traffic[channel] == TRAFFIC_RANDOM)
            next_edge[channel] += PERIOD * random_real(interval_min, interval_max);
          else
            next_edge[channel] += interval_period[channel];
        end
      end
    end
  end

  function automatic longint total_edges();
    longint sum = 0;
    foreach (edges_driven[channel]) sum += edges_driven[channel];
    return sum;
  endfunction

  function automatic void traffic_all(traffic_t kind);
    for (int channel = 0; channel < CHANNELS; channel++) traffic[channel] = kind;
  endfunction

  // Stop edges and let the lines settle low
  task automatic traffic_stop();
    traffic_all(TRAFFIC_OFF);
    wait_clocks(8);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (u_line.current_level(channel)) u_line.add_edge(channel, u_line.edge_time(edge_now() + 2), 0);
    wait_clocks(8);
  endtask

  // Ring consumer
  logic [63:0] ring_base = 64'h0000_0040_0000_0000;
  int          ring_log2 = 16;
  int          ring_epoch = 0;
  longint      consumed = 0;
  bit          consumer_run = 0;
  bit          consumer_busy = 0;
  int          poll_min = 8;
  int          poll_max = 64;
  int          ring_file = 0;
  longint      overflow_records = 0;
  longint      rollover_records = 0;
  longint      tag_records = 0;
  longint      coded_records = 0;
  longint      coded_tags = 0;
  logic [31:0] last_head = 0;

  // Read the ring up to RING_HEAD, or up to a record count (limit) where the host holds the ring
  task automatic consume_once(longint limit = -1);
    logic [31:0] head;
    longint      records = longint'(1) << (ring_log2 - 3);
    read_register(`HL_REG_RING_HEAD, head);
    last_head = head;
    while (32'(consumed) != head && (limit < 0 || consumed < limit)) begin
      logic [63:0] address = ring_base + 64'(8 * (consumed % records));
      logic [63:0] record = u_memory.read64(address);
      if (!u_memory.written(address)) begin
        fail($sformatf("record %0d below RING_HEAD 0x%08h never written", consumed, head));
        record = 64'hDEAD_DEAD_DEAD_DEAD;
      end
      $fdisplay(ring_file, "%0d %0d %016h", ring_epoch, consumed, record);
      if (record[63] && record[62:60] == `HL_KIND_OVERFLOW) overflow_records++;
      else if (record[63] && record[62:60] == `HL_KIND_ROLLOVER) rollover_records++;
      else if (!record[63]) tag_records++;
      else if (cmp_tags_in(record) != 0) begin
        coded_records++;
        coded_tags += cmp_tags_in(record);
      end
      cmp_observe(consumed, record);
      consumed++;
      if (consumed - longint'(head) > records) begin
        fail($sformatf("head 0x%08h runs more than a ring ahead of the tail", head));
        break;
      end
    end
    write_register(`HL_REG_RING_TAIL, 32'(consumed));
  endtask

  initial begin
    wait (ring_file != 0);
    forever begin
      if (consumer_run) begin
        consumer_busy = 1;
        consume_once();
        consumer_busy = 0;
        wait_clocks(poll_min + $urandom % (poll_max - poll_min + 1));
      end else begin
        @(negedge clk);
      end
    end
  end

  task automatic consumer_pause();
    consumer_run = 0;
    while (consumer_busy) @(negedge clk);
  endtask

  task automatic consumer_resume();
    consumer_run = 1;
  endtask

  // Reset, configuration and drain
  bit first_reset = 1;

  task automatic reset_block(int length = 8);
    @(negedge clk);
    rst_n = 0;
    note("RESET");
    wait_clocks(length);
    rst_n = 1;
    if (first_reset) begin
      u_line.set_origin(u_line.sample + 1);
      u_memory.origin = u_line.origin + 1;
    end
    first_reset = 0;
    if (log_file != 0) $fdisplay(log_file, "X %0d ORIGIN", edge_now() + 1);
  endtask

  task automatic wait_tables_ready();
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(`HL_REG_STATUS, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("table sequence still busy after 200 reads");
    for (int channel = 0; channel < CHANNELS; channel++)
      expect_register(channel_register(channel, `HL_CH_STATUS), 32'h4, 32'h4, $sformatf("channel %0d READY", channel));
  endtask

  task automatic configure_ring(logic [63:0] base, int log2_bytes);
    ring_base = base;
    ring_log2 = log2_bytes;
    u_memory.set_ring(base, log2_bytes);
    write_register(`HL_REG_RING_BASE_LO, base[31:0]);
    write_register(`HL_REG_RING_BASE_HI, base[63:32]);
    write_register(`HL_REG_RING_SIZE, 32'(log2_bytes));
    write_register(`HL_REG_FLUSH_TIMEOUT, 32'd64);
    write_register(`HL_REG_IRQ_ENABLE, 32'h1FF);
    write_register(`HL_REG_DMA_CTRL, 32'h1);
    note($sformatf("RING %0d %016h %0d", ring_epoch, base, log2_bytes));
  endtask

  task automatic set_channels(logic [CHANNELS-1:0] enable, logic [31:0] control_bits = 32'h0F);
    for (int channel = 0; channel < CHANNELS; channel++)
      write_register(channel_register(channel, `HL_CH_CTRL), enable[channel] ? control_bits : 32'h0C);
    write_register(`HL_REG_APPLY, 32'h1);
  endtask

  task automatic set_offsets(int offsets [CHANNELS]);
    for (int channel = 0; channel < CHANNELS; channel++)
      write_register(channel_register(channel, `HL_CH_OFFSET), 32'(offsets[channel]) & 32'hFFFF);
  endtask

  // Wait until the queues are empty and the ring consumer has every record
  task automatic drain(longint quiet_clocks = 1500);
    logic [31:0] head;
    logic [31:0] previous;
    longint      still = 0;
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    read_register(`HL_REG_RING_HEAD, previous);
    while (still < quiet_clocks) begin
      wait_clocks(100);
      write_register(`HL_REG_DMA_CTRL, 32'h3);
      read_register(`HL_REG_RING_HEAD, head);
      if (head == previous && 32'(consumed) == head) still += 100;
      else still = 0;
      previous = head;
    end
    for (int channel = 0; channel < CHANNELS; channel++)
      expect_register(channel_register(channel, `HL_CH_QUEUE_LEVEL), 32'h7FF, 32'h0,
                      $sformatf("channel %0d queue level after drain", channel));
  endtask

  // Counters and status into the log
  task automatic log_counters(string segment);
    logic [47:0] value;
    logic [31:0] data;
    string       names [5] = '{"ACCEPTED", "FILTERED", "LOST", "MISS", "MISSING"};
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int counter = 0; counter < 5; counter++) begin
        u_host.read_wide(channel_register(channel, 6'(`HL_CH_ACCEPTED_LO + 8 * counter)), value);
        if (log_file != 0) $fdisplay(log_file, "C %0d %s %0d %s %0d", edge_now(), segment, channel, names[counter], value);
      end
    end
    read_register(`HL_REG_EPOCH, data);
    $fdisplay(log_file, "G %0d EPOCH %0d", edge_now(), data);
    read_register(`HL_REG_ERROR, data);
    $fdisplay(log_file, "G %0d ERROR %0d", edge_now(), data);
  endtask

  function automatic void segment(string name, longint first, longint last, string mode, int epoch_first,
                                  int epoch_last);
    if (log_file != 0)
      $fdisplay(log_file, "SEG %s %0d %0d %s %0d %0d", name, first, last, mode, epoch_first, epoch_last);
  endfunction

  task automatic wait_idle(int channel);
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(channel_register(channel, `HL_CH_STATUS), status);
      polls++;
    end while (!status[`HL_CH_STATUS_IDLE] && polls < 1000);
    if (!status[`HL_CH_STATUS_IDLE]) fail($sformatf("channel %0d not idle after 1000 reads", channel));
  endtask

  // Interrupt status with a clear
  task automatic expect_irq(int cause, bit expected, string what);
    logic [31:0] status;
    read_register(`HL_REG_IRQ_STATUS, status);
    if (status[cause] !== expected) fail($sformatf("%s: IRQ_STATUS bit %0d is %b", what, cause, status[cause]));
    if (status[cause]) write_register(`HL_REG_IRQ_STATUS, 32'(1) << cause);
  endtask

  task automatic clear_irq();
    write_register(`HL_REG_IRQ_STATUS, 32'h7FF);
  endtask

  // Start a run: reset, tables ready, ring and channels set
  task automatic bring_up(int log2_bytes, logic [CHANNELS-1:0] enable, int offsets [CHANNELS]);
    reset_block();
    wait_tables_ready();
    configure_ring(ring_base, log2_bytes);
    set_offsets(offsets);
    set_channels(enable);
    clear_irq();
    consumed = 0;
    consumer_resume();
  endtask

  // Main path
  task automatic test_main();
    int          offsets [CHANNELS];
    real         scale = random_real(0.75, 1.5);
    longint      first;
    longint      error_edge;
    logic [31:0] status;
    logic [31:0] head;
    logic [31:0] low;
    logic [31:0] high;
    longint      failed_burst;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 8001) - 4000;
    u_line.set_scale(scale);
    $display("main: PVT scale %.3f", scale);
    u_memory.awready_percent = 60;
    u_memory.wready_percent = 70;
    bring_up(16, '1, offsets);

    // Bursts at four edges per clock, drained at one record per clock
    first = edge_now();
    interval_min = 0.4;
    interval_max = 7.6;
    for (int burst = 0; burst < 2; burst++) begin
      $display("main: burst %0d at edge %0d", burst, edge_now());
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(1200);
      traffic_stop();
      wait_clocks(5000);
    end
    drain();
    log_counters("main1");
    segment("main1", first, edge_now(), "exact", 0, 0);
    $display("main: %0d records before the error test", consumed);

    // Error response in mid-run
    first = edge_now();
    failed_burst = u_memory.bursts + 40;
    u_memory.error_burst = failed_burst;
    traffic_all(TRAFFIC_RANDOM);
    while (u_memory.bursts <= failed_burst) @(negedge clk);
    wait_clocks(800);
    error_edge = edge_now();
    read_register(`HL_REG_DMA_STATUS, status);
    $display("main: DMA_STATUS 0x%08h after the error on burst %0d", status, failed_burst);
    if (!status[1] || status[3:2] != `HL_RESP_SLVERR) fail($sformatf("DMA_STATUS 0x%08h after an error", status));
    read_register(`HL_REG_DMA_ERROR_LO, low);
    read_register(`HL_REG_DMA_ERROR_HI, high);
    if ({high, low} !== u_memory.failed_address)
      fail($sformatf("DMA_ERROR 0x%h, failed burst at 0x%h", {high, low}, u_memory.failed_address));
    if (!irq) fail("irq low with DMA_ERROR enabled and set");
    expect_irq(`HL_IRQ_DMA_ERROR, 1, "DMA error");
    traffic_stop();
    wait_clocks(1000);
    consumer_pause();
    read_register(`HL_REG_RING_HEAD, head);
    consume_once();
    if (64'(ring_base + 64'(8 * (head % (1 << (ring_log2 - 3))))) != u_memory.failed_address)
      fail($sformatf("RING_HEAD %0d stops away from the failed burst at 0x%h", head, u_memory.failed_address));
    u_memory.error_burst = -1;

    // Empty the queues, then restart the stream with a DMA soft reset
    segment("main2", first, edge_now(), "prefix", 0, 0);
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_CHANNELS);
    note("CLEAR");
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_DMA);
    expect_register(`HL_REG_RING_HEAD, '1, 32'h0, "RING_HEAD after DMA reset");
    expect_register(`HL_REG_DMA_STATUS, 32'h2, 32'h0, "DMA_STATUS error after DMA reset");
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
    log_counters("main3");
    segment("main3", first, edge_now(), "exact", 1, 1);
  endtask

  // Report the rate over the write window, from the first burst written to the last, and log it for the checker
  task automatic log_stream_rate(string name, string unit, longint count);
    longint window = u_memory.last_write_cycle - u_memory.first_write_cycle + 1;
    real    rate = real'(count) / real'(window);
    $display("%s: %0d %s written in %0d clocks, %.4f tags per clock (make %s)", name, count, unit, window, rate,
             make_target);
    $fdisplay(log_file, "G %0d RATE %.6f %0d %0d", edge_now(), rate, count, window);
  endtask

  // Stream target
  task automatic test_stream();
    int     offsets [CHANNELS];
    longint first;
    for (int channel = 0; channel < CHANNELS; channel++) offsets[channel] = (channel < CHANNELS / 2) ? -32768 : 32767;
    poll_min = 16;
    poll_max = 32;
    bring_up(20, '1, offsets);

    // One tag per clock over all channels
    first = edge_now();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * CHANNELS;
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + PERIOD * channel + random_real(0.0, PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    $display("stream: %0d tags at one per clock, offsets -32768 and +32767", stream_tags);
    while (total_edges() < stream_tags) begin
      wait_clocks(4096);
      if (edge_now() % 65536 < 4096) $display("stream: %0d edges driven, %0d records consumed", total_edges(), consumed);
    end
    traffic_stop();
    drain();
    log_counters("stream");
    segment("stream", first, edge_now(), "exact", 0, 0);

    // Rate over the run
    log_stream_rate("stream", "records", u_memory.record_writes);
    if (overflow_records != 0) fail($sformatf("%0d overflow records", overflow_records));
    if (tag_records < stream_tags) fail($sformatf("%0d tags in the ring, %0d driven", tag_records, stream_tags));
  endtask

  // Corner cases
  task automatic test_corners();
    int          offsets [CHANNELS];
    longint      first;
    longint      wrap_edge;
    logic [31:0] status;
    logic [63:0] load;
    longint      release_edge;
    foreach (offsets[channel]) offsets[channel] = 0;
    bring_up(13, '0, offsets);

    // Load below the wrap with every channel disabled
    $display("corners: counter load below the wrap");
    load = COARSE_TOP - 64'd600;
    write_register(`HL_REG_LOAD_LO, load[31:0]);
    write_register(`HL_REG_LOAD_HI, load[63:32]);
    write_register(`HL_REG_LOAD, 32'h1);
    expect_register(`HL_REG_ERROR, 32'h2, 32'h0, "ERROR.LOAD after a load while idle");
    first = edge_now();
    set_channels('1);
    expect_register(`HL_REG_EPOCH, '1, 32'h0, "EPOCH before the wrap");

    // Edges at clock edges across the wrap, on every channel
    wrap_edge = load_edge + 4 + 600;
    note($sformatf("WRAP %0d", wrap_edge));
    if (wrap_edge - edge_now() < 20) fail("counter load too slow to reach the wrap");

    // Straddle each clock edge by a fraction of a tap, spread over the channels
    for (longint index = wrap_edge - 4; index <= wrap_edge + 4; index += 2)
      for (int channel = 0; channel < CHANNELS; channel++)
        u_line.add_edge(channel, u_line.edge_time(index) + 0.5 * (channel - CHANNELS / 2), !u_line.current_level(channel));
    while (edge_now() < wrap_edge + 40) @(negedge clk);
    expect_register(`HL_REG_EPOCH, '1, 32'h1, "EPOCH after the wrap");
    expect_irq(`HL_IRQ_ROLLOVER, 1, "rollover");
    traffic_stop();

    // Every channel at one instant on mirrored lines
    $display("corners: sixteen channels at one instant");
    u_line.mirror(1);
    for (int step = 0; step < 20; step++) begin
      real when = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
      while (!u_line.clear_of_taps(0, when)) when += 3.1;
      for (int channel = 0; channel < CHANNELS; channel++) u_line.add_edge(channel, when, !u_line.current_level(channel));
      wait_clocks(7);
    end
    traffic_stop();
    u_line.mirror(0);
    drain();
    segment("instant", first, edge_now(), "exact", 0, 0);

    // Ring held full at one tag per clock on four channels
    $display("corners: ring held full for 10000 clocks");
    first = edge_now();
    set_channels(16'h000F);
    for (int channel = 0; channel < 4; channel++) begin
      interval_period[channel] = PERIOD * 4;
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + PERIOD * channel + random_real(0.0, 0.5 * PERIOD);
      traffic[channel] = TRAFFIC_PERIODIC;
    end
    wait_clocks(2000);
    consumer_pause();
    note("HOLD");
    wait_clocks(10000);
    release_edge = edge_now();
    note("RELEASE");
    poll_min = 4;
    poll_max = 8;
    consumer_resume();
    wait_clocks(20000);
    traffic_stop();
    drain();
    segment("held", first, edge_now(), "exact", 0, 0);
    $display("corners: %0d overflow records after the hold", overflow_records);
    if (overflow_records < 4) fail("fewer than four overflow records after the ring was held full");

    // Drops at the end of traffic, reported by a tagless entry
    $display("corners: drops at the end of traffic");
    first = edge_now();
    consumer_pause();
    set_channels(16'h0001);
    interval_period[0] = PERIOD * 3.5;
    next_edge[0] = u_line.edge_time(edge_now() + 4);
    traffic[0] = TRAFFIC_PERIODIC;
    wait_clocks(3 * 1024 * 4 + 2000);
    traffic_stop();
    wait_clocks(500);
    note("TAGLESS");
    consumer_resume();
    drain();
    segment("tagless", first, edge_now(), "exact", 0, 0);

    // Offset apply on a live channel, then on a drained one
    $display("corners: offset apply on a live channel");
    first = edge_now();
    set_channels(16'h0003);
    traffic[1] = TRAFFIC_RANDOM;
    interval_min = 2.0;
    interval_max = 9.0;
    wait_clocks(500);
    write_register(channel_register(1, `HL_CH_OFFSET), 32'h0000_3000);
    write_register(`HL_REG_APPLY, 32'h1);
    expect_register(`HL_REG_ERROR, 32'h1, 32'h1, "ERROR.OFFSET after a live apply");
    expect_irq(`HL_IRQ_APPLY_ERROR, 1, "live offset apply");
    wait_clocks(500);
    traffic_stop();

    // The apply that disables the channel still finds it live
    set_channels(16'h0001);
    wait_idle(1);
    write_register(`HL_REG_ERROR, 32'h1);
    clear_irq();
    write_register(`HL_REG_APPLY, 32'h1);
    expect_register(`HL_REG_ERROR, 32'h1, 32'h0, "ERROR.OFFSET after an idle apply");
    set_channels(16'h0003);
    traffic[1] = TRAFFIC_RANDOM;
    wait_clocks(800);
    traffic_stop();
    drain();
    log_counters("corners");
    segment("offset", first, edge_now(), "exact", 0, 0);
  endtask

  // Resets
  task automatic test_resets();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] data;
    logic [1:0]  response;
    longint      soft_start;
    longint      soft_end;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    u_memory.awready_percent = 80;
    bring_up(14, '1, offsets);
    interval_min = 1.0;
    interval_max = 10.0;

    // Each soft reset alone in mid-traffic, three rounds
    for (int step = 0; step < 9; step++) begin
      int bit_index = (step % 3 == 0) ? `HL_RESET_CHANNELS : (step % 3 == 1) ? `HL_RESET_TABLES : `HL_RESET_DMA;
      first = edge_now();
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(1000 + $urandom % 1000);
      $display("resets: soft reset bit %0d in mid-traffic at edge %0d", bit_index, edge_now());
      if (bit_index == `HL_RESET_DMA) consumer_pause();
      soft_start = edge_now();
      note($sformatf("SOFT %0d", bit_index));
      u_host.random_delays = 0;
      write_register(`HL_REG_SOFT_RESET, 32'h1 << bit_index);
      note("SOFT_END");

      // First access after the reset
      case (bit_index)
        `HL_RESET_CHANNELS: begin
          read_register(channel_register(0, `HL_CH_LOST_LO), data);
          if (data != 0) fail($sformatf("CH_LOST_LO %0d in the first clock after a channel reset", data));
        end
        `HL_RESET_TABLES: begin
          read_register(channel_register(0, `HL_CH_STATUS), data);
          if (!data[`HL_CH_STATUS_READY] || data[`HL_CH_STATUS_VERSION])
            fail($sformatf("CH_STATUS 0x%08h in the first clock after a table reset", data));
        end
        default: begin
          read_register(`HL_REG_RING_HEAD, data);
          if (data != 0) fail($sformatf("RING_HEAD %0d in the first clock after a DMA reset", data));
        end
      endcase
      u_host.random_delays = 1;
      expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE");
      soft_end = edge_now();
      if (bit_index == `HL_RESET_DMA) begin
        expect_register(`HL_REG_RING_TAIL, '1, 32'h0, "RING_TAIL after a DMA reset");
        ring_epoch++;
        consumed = 0;
        write_register(`HL_REG_DMA_CTRL, 32'h1);
        consumer_resume();
      end
      wait_clocks(1500);
      traffic_stop();
      drain();

      // Edges around a channel or table reset are not compared
      if (bit_index == `HL_RESET_DMA) begin
        segment($sformatf("soft_dma_%0d", step), first, edge_now(), "gap", ring_epoch - 1, ring_epoch);
      end else begin
        segment($sformatf("soft%0d_before_%0d", bit_index, step), first, soft_start - 16,
                (bit_index == `HL_RESET_CHANNELS) ? "prefix" : "exact", ring_epoch, ring_epoch);
        segment($sformatf("soft%0d_after_%0d", bit_index, step), soft_end + 16, edge_now(), "exact", ring_epoch,
                ring_epoch);
      end
    end

    // Quiet channel reset so the counters start clean
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_CHANNELS);
    note("CLEAR");
    wait_clocks(64);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1500);
    traffic_stop();
    drain();
    log_counters("resets");
    segment("resets", first, edge_now(), "exact", ring_epoch, ring_epoch);

    // rst_n in mid-traffic, read in the first clock after it
    $display("resets: rst_n in mid-traffic at edge %0d", edge_now());
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1000);
    consumer_pause();
    u_host.random_delays = 0;
    reset_block(6);
    u_host.read_raw(`HL_REG_RING_SIZE, data, response);
    $display("resets: first read after rst_n accepted after %0d clocks", u_host.last_accept_clocks);
    if (data != 32'd13 || response != `HL_RESP_OKAY)
      fail($sformatf("RING_SIZE read 0x%08h (%0d) in the first clock after rst_n", data, response));
    traffic_stop();

    // rst_n again, write in the first clock after it
    reset_block(6);
    u_host.write(`HL_REG_SCRATCH, 32'h5A5A_1234);
    $display("resets: first write after rst_n accepted after %0d clocks", u_host.last_accept_clocks);
    u_host.random_delays = 1;
    expect_register(`HL_REG_SCRATCH, '1, 32'h5A5A_1234, "SCRATCH written in the first clock after rst_n");
    expect_register(channel_register(0, `HL_CH_CTRL), '1, 32'h0C, "CH_CTRL after rst_n");
    expect_register(`HL_REG_BUILD_ID, 32'hFFFF_F800, {8'h48, 8'h11, 5'(CHANNELS), 11'h0}, "BUILD_ID");
    read_register(channel_register(CHANNELS, `HL_CH_CTRL), data, `HL_RESP_SLVERR);
    read_register(20'h00700, data, `HL_RESP_SLVERR);

    // Traffic after rst_n
    wait_tables_ready();
    ring_epoch++;
    configure_ring(ring_base, 13);
    set_offsets(offsets);
    set_channels('1);
    consumed = 0;
    consumer_resume();
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1500);
    traffic_stop();
    drain();
    segment("after_rst", first, edge_now(), "exact", ring_epoch, ring_epoch);
  endtask

  // Build without the histogram unit
  localparam int NO_HST_RANDOM_READS = 40;

  task automatic test_no_hst();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] data;
    logic [31:0] expected;
    logic [19:0] addresses [8] = '{20'h02000, 20'h02010, 20'h02404, 20'h02800, 20'h02900, 20'h02FFC, 20'h40000,
                                   20'h7FFFC};
    if (HAS_HST != 0) fail("the no-hst test runs on the build with HAS_HST = 0");
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    bring_up(13, '1, offsets);
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);

    // Identify the build: no histogram unit, wander unit as built
    expected = {8'h48, 8'h11, 5'(CHANNELS), 1'(HAS_HST), 1'(HAS_WND), 9'h0};
    read_register(`HL_REG_BUILD_ID, data);
    $display("no-hst: BUILD_ID 0x%08h", data);
    if ((data & 32'hFFFF_FE00) !== expected)
      fail($sformatf("BUILD_ID 0x%08h, expected 0x%08h in bits 31:9", data, expected));

    // Check that every histogram address answers SLVERR and a write there changes nothing
    foreach (addresses[index]) begin
      read_register(addresses[index], data, `HL_RESP_SLVERR);
      write_register(addresses[index], 32'hFFFF_FFFF, `HL_RESP_SLVERR);
      read_register(addresses[index], data, `HL_RESP_SLVERR);
    end
    for (int step = 0; step < NO_HST_RANDOM_READS; step++) begin
      logic [19:0] address;
      address = ($urandom % 2) ? 20'h02000 + 20'($urandom % 'h1000) : 20'h40000 + 20'($urandom % 'h40000);
      read_register({address[19:2], 2'b00}, data, `HL_RESP_SLVERR);
    end
    $display("no-hst: %0d histogram accesses answered SLVERR", 3 * $size(addresses) + NO_HST_RANDOM_READS);

    // Check that the neighbouring units still answer
    write_register(`HL_REG_MSR_BASE + 20'h04, 32'h3);
    expect_register(`HL_REG_MSR_BASE + 20'h04, '1, 32'h3, "CTX_MODE of context 0 after a write of 3");
    write_register(`HL_REG_MSR_BASE + 20'h04, 32'h0);
    if (HAS_WND != 0) read_register(`HL_REG_WND_BASE + 20'h10, data);
    write_register(`HL_REG_SCRATCH, 32'h1234_5678);
    expect_register(`HL_REG_SCRATCH, '1, 32'h1234_5678, "SCRATCH");

    // Let the stream run on, then compare it with the model
    wait_clocks(1500);
    traffic_stop();
    drain();
    log_counters("no_hst");
    segment("no_hst", first, edge_now(), "exact", 0, 0);
  endtask

  // Calibration, analysis, wander and hardening tests
  `include "tb_hl_tdc_cal.svh"
  `include "tb_hl_tdc_analysis.svh"
  `include "tb_hl_tdc_wander.svh"
  `include "tb_hl_tdc_hardening.svh"
  `include "tb_hl_tdc_bounds.svh"
  `include "tb_hl_tdc_errors.svh"
  `include "tb_hl_tdc_storage.svh"
  `include "tb_hl_tdc_compress.svh"
  `include "tb_hl_tdc_reset_race.svh"
  `include "tb_hl_tdc_reset_pulse.svh"
  `include "tb_hl_tdc_msr_carries.svh"
  `include "tb_hl_tdc_pairing.svh"

  // Run
  longint wall_clocks = 0;

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("OUT=%s", out_dir));
    void'($value$plusargs("TARGET=%s", make_target));
    void'($value$plusargs("TAGS=%d", stream_tags));
    void'($value$plusargs("TIMEOUT=%d", timeout_clocks));
    void'($urandom(seed));
    u_line.draw(seed);
    traffic_all(TRAFFIC_OFF);
    foreach (edges_driven[channel]) edges_driven[channel] = 0;
    $display("%s: seed %0d, %0d channels, output in %s", test_name, seed, CHANNELS, out_dir);

    log_file = $fopen({out_dir, "/events.txt"}, "w");
    ring_file = $fopen({out_dir, "/ring.txt"}, "w");
    if (log_file == 0 || ring_file == 0) $fatal(1, "cannot write into %s", out_dir);
    u_line.open_log({out_dir, "/line.txt"});
    u_memory.open_dump({out_dir, "/memory.txt"});
    $fdisplay(log_file, "TEST %s %0d %0d", test_name, seed, CHANNELS);

    // Stamp the wall clock for the clock rate
    void'($system({"date +%s.%N > ", out_dir, "/wall_start.txt"}));
    wall_clocks = clocks;

    case (test_name)
      "main": test_main();
      "stream": test_stream();
      "corners": test_corners();
      "resets": test_resets();
      "no-hst": test_no_hst();
      default: begin
        bit found;
        found = 0;
        run_cal_test(test_name, found);
        if (!found) run_analysis_test(test_name, found);
        if (!found) run_wander_test(test_name, found);
        if (!found) run_hardening_test(test_name, found);
        if (!found) run_bounds_test(test_name, found);
        if (!found) run_errors_test(test_name, found);
        if (!found) run_storage_test(test_name, found);
        if (!found) run_compress_test(test_name, found);
        if (!found) run_reset_race_test(test_name, found);
        if (!found) run_reset_pulse_test(test_name, found);
        if (!found) run_msr_carries_test(test_name, found);
        if (!found) run_pairing_test(test_name, found);
        if (!found) fail($sformatf("unknown test %s", test_name));
      end
    endcase

    consumer_pause();
    void'($system({"date +%s.%N > ", out_dir, "/wall_end.txt"}));
    errors += u_host.errors + u_memory.errors;
    $fdisplay(log_file, "CLOCKS %0d", clocks - wall_clocks);
    $fdisplay(log_file, "END %0d %0d", edge_now(), errors);
    $display("%s: %0d clocks, %0d records consumed, %0d bubbles drawn, %0d tap samples logged",
             test_name, clocks, tag_records + overflow_records + rollover_records + coded_records, u_line.bubbles,
             u_line.logged_samples);
    $fclose(log_file);
    $fclose(ring_file);
    u_line.close_log();
    u_memory.close_dump();
    if (errors == 0) $display("PASS tb_hl_tdc %s (testbench checks)", test_name);
    else $display("FAIL tb_hl_tdc %s: %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "testbench checks failed");
    $finish;
  end

endmodule
