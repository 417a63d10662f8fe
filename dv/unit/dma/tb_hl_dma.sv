// Stream writer unit test

`include "hl_defs.vh"

module tb_hl_dma;

  localparam int BLOCK_RECORDS = `HL_BURST_RECORDS;
  localparam int BUFFER_RECORDS = 256;
  localparam int STREAM_RECORDS = 24000;
  localparam int TIMEOUT_SLACK = 8;
  localparam int IRQ_SLACK = 4;
  localparam logic [63:0] RING_BASE = 64'h0000_0012_3400_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Design under test
  logic                          in_valid;
  logic                          in_ready;
  logic [`HL_MREC_WIDTH-1:0]     in_record;
  logic                          enable;
  logic                          flush;
  logic [63:0]                   ring_base;
  logic [4:0]                    ring_size;
  logic [31:0]                   ring_tail;
  logic [31:0]                   irq_threshold;
  logic [31:0]                   irq_timer;
  logic [31:0]                   flush_timeout;
  logic                          soft_reset;
  logic                          soft_reset_done;
  logic [31:0]                   ring_head;
  logic                          running;
  logic                          stopped;
  logic [1:0]                    error_response;
  logic                          outstanding_none;
  logic                          empty;
  logic [63:0]                   error_address;
  logic                          threshold_event;
  logic                          timer_event;
  logic                          error_event;

  `include "hl_axi_mem_instance.svh"

  hl_dma u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_record       (in_record),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_awlock    (m_axi_awlock),
    .m_axi_awcache   (m_axi_awcache),
    .m_axi_awprot    (m_axi_awprot),
    .m_axi_awqos     (m_axi_awqos),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .enable          (enable),
    .flush           (flush),
    .compress        (1'b0),
    .ring_base       (ring_base),
    .ring_size       (ring_size),
    .ring_tail       (ring_tail),
    .irq_threshold   (irq_threshold),
    .irq_timer       (irq_timer),
    .flush_timeout   (flush_timeout),
    .soft_reset      (soft_reset),
    .soft_reset_done (soft_reset_done),
    .ring_head       (ring_head),
    .running         (running),
    .stopped         (stopped),
    .error_response  (error_response),
    .outstanding_none(outstanding_none),
    .empty           (empty),
    .error_address   (error_address),
    .threshold_event (threshold_event),
    .timer_event     (timer_event),
    .error_event     (error_event)
  );

  // Reference model of the ring, numbered from the last soft reset
  logic [63:0]     expected[$];
  longint unsigned accept_cycle[$];
  longint unsigned aw_cycle[$];
  longint unsigned aw_error_cycle;
  int unsigned     acked_head[$];
  logic [`HL_MREC_WIDTH-1:0] stimulus[$];
  int unsigned     tail;
  int unsigned     slot_index;
  int unsigned     burst_index;
  int unsigned     burst_first;
  int unsigned     response_count;
  int unsigned     acked_sum;
  bit              acked_failed;
  int unsigned     head_seen;
  longint unsigned cycle;
  int              errors;
  int              input_percent;
  int              host_percent;
  int              host_chunk;
  bit              host_enable;
  bit              check_stream_rate;
  longint unsigned stall_cycles;
  longint unsigned full_ring_cycles;
  longint unsigned pair_cycles;
  longint unsigned partial_bursts;
  longint unsigned odd_start_bursts;
  longint unsigned timeout_bursts;
  int unsigned     reported;
  int unsigned     differ_clocks;
  int unsigned     above_threshold_clocks;
  int unsigned     head_history[3];
  int unsigned     threshold_events;
  int unsigned     timer_events;
  int unsigned     error_events;
  int unsigned     flush_mark;
  bit              check_timeout_upper;
  logic [63:0]     first_error_address;
  logic            awvalid_before;
  bit              resetting;
  bit              stop_seen;
  logic [57:0]     tag_time;

  function automatic void fail(string message);
    errors++;
    $error("tb_hl_dma: %s", message);
  endfunction

  function automatic int unsigned ring_records();
    return 32'd1 << (ring_size - 3);
  endfunction

  function automatic logic [63:0] record_address(int unsigned number);
    return (ring_base & ~((64'd1 << ring_size) - 1)) | (64'(number & (ring_records() - 32'd1)) << 3);
  endfunction

  // Merge records
  function automatic logic [`HL_MREC_WIDTH-1:0] make_entry(bit loss, bit tagless);
    logic [3:0] channel = 4'($urandom_range(15));
    logic [47:0] count = {16'($urandom), 32'($urandom)};
    logic [63:0] record;
    tag_time += 58'($urandom_range(4096, 1));
    record = {1'b0, 1'($urandom), channel, tag_time};
    return {tagless, loss, count, record};
  endfunction

  function automatic void queue_entries(int count, int loss_percent, int tagless_percent);
    for (int index = 0; index < count; index++) begin
      bit loss = ($urandom_range(99) < loss_percent);
      bit tagless = loss && ($urandom_range(99) < tagless_percent);
      stimulus.push_back(make_entry(loss, tagless));
    end
  endfunction

  // Expand an accepted entry into the records the ring must hold
  function automatic void expect_entry(logic [`HL_MREC_WIDTH-1:0] entry);
    logic [63:0] record = entry[`HL_MREC_RECORD_MSB:0];
    if (entry[`HL_MREC_LOSS_BIT]) begin
      expected.push_back({1'b1, `HL_KIND_OVERFLOW, record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB], 8'h00,
                          entry[`HL_MREC_COUNT_MSB:`HL_MREC_COUNT_LSB]});
      accept_cycle.push_back(cycle);
    end
    if (!entry[`HL_MREC_LOSS_BIT] || !entry[`HL_MREC_TAGLESS_BIT]) begin
      expected.push_back(record);
      accept_cycle.push_back(cycle);
    end
  endfunction

  // Clock count and input driver
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        expect_entry(in_record);
        if (in_record[`HL_MREC_LOSS_BIT] && !in_record[`HL_MREC_TAGLESS_BIT]) pair_cycles++;
        void'(stimulus.pop_front());
        in_valid <= 1'b0;
      end
      if (stimulus.size() > 0 && (in_valid && !in_ready || $urandom_range(99) < input_percent)) begin
        in_valid <= 1'b1;
        in_record <= stimulus[0];
      end
    end
  end

  // Stream rate: the input never stalls while buffers and ring have room
  always @(posedge clk) begin
    if (rst_n && check_stream_rate && in_valid && !in_ready) begin
      if (expected.size() - int'(tail) + 2 * BLOCK_RECORDS + BUFFER_RECORDS < int'(ring_records())) begin
        stall_cycles++;
      end
    end
    if (rst_n && in_valid && !in_ready && expected.size() - tail + BUFFER_RECORDS >= ring_records()) begin
      full_ring_cycles++;
    end
  end

  // Host: consume written records and check them against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_tail <= '0;
    end else if (host_enable && !resetting && ring_head != tail && $urandom_range(99) < host_percent) begin
      automatic int unsigned count = $urandom_range(host_chunk, 1);
      for (int index = 0; index < count && tail != ring_head; index++) begin
        automatic logic [63:0] value = u_memory.read64(record_address(tail));
        if (tail >= expected.size()) begin
          fail($sformatf("head %0d passes the %0d records accepted", ring_head, expected.size()));
        end else if (value !== expected[tail]) begin
          fail($sformatf("record %0d at %h reads %h, expected %h", tail, record_address(tail), value, expected[tail]));
        end
        tail++;
      end
      ring_tail <= tail;
    end
  end

  // Writes in record order, at their addresses, never past the tail
  always @(posedge clk) begin
    while (u_memory.record_log.size() > 0) begin
      automatic logic [63:0] addr = u_memory.record_log[0].addr;
      automatic logic [63:0] data = u_memory.record_log[0].data;
      void'(u_memory.record_log.pop_front());
      if (slot_index >= expected.size()) begin
        fail($sformatf("record %0d written before it was accepted", slot_index));
      end else begin
        if (addr != record_address(slot_index)) begin
          fail($sformatf("record %0d written at %h, expected %h", slot_index, addr, record_address(slot_index)));
        end
        if (data !== expected[slot_index]) begin
          fail($sformatf("record %0d written as %h, expected %h", slot_index, data, expected[slot_index]));
        end
      end
      if (slot_index - ring_tail >= ring_records()) begin
        fail($sformatf("record %0d written with the tail at %0d and %0d records in the ring", slot_index, ring_tail,
                       ring_records()));
      end
      slot_index++;
    end
  end

  // Bursts: head steps, partial bursts and the flush timeout
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      aw_cycle.push_back(cycle);
    end
    while (u_memory.burst_log.size() > 0) begin
      automatic int unsigned slots = u_memory.burst_log[0].slots;
      automatic logic [1:0] resp = u_memory.burst_log[0].resp;
      automatic logic [63:0] u_memory_burst_address = u_memory.burst_log[0].addr;
      automatic int unsigned last = burst_first + slots;
      void'(u_memory.burst_log.pop_front());
      if (resp == `HL_RESP_OKAY && !acked_failed) begin
        acked_sum += slots;
        acked_head.push_back(acked_sum);
      end else if (resp != `HL_RESP_OKAY && !acked_failed) begin
        acked_failed = 1'b1;
        first_error_address = u_memory_burst_address;
      end
      if (burst_first % BLOCK_RECORDS != 0) odd_start_bursts++;
      if (last % BLOCK_RECORDS != 0) begin
        partial_bursts++;
        if (burst_first >= flush_mark && flush_timeout == 0) begin
          fail($sformatf("partial burst %0d without a flush or a timeout", burst_index));
        end else if (burst_first >= flush_mark && burst_index < aw_cycle.size()) begin
          automatic longint unsigned age = aw_cycle[burst_index] - accept_cycle[burst_first];
          timeout_bursts++;
          if (age < 64'(flush_timeout) || (check_timeout_upper && age > 64'(flush_timeout) + 64'(TIMEOUT_SLACK))) begin
            fail($sformatf("partial burst %0d of records %0d to %0d issued %0d clocks after its oldest record",
                           burst_index, burst_first, last - 1, age));
          end
        end
      end
      burst_first = last;
      burst_index++;
    end
  end

  // Head: advances only over acknowledged bursts, in order
  always @(posedge clk) begin
    if (rst_n && m_axi_bvalid && m_axi_bready) response_count++;
    if (rst_n && !resetting && ring_head != head_seen) begin
      if (acked_head.size() == 0) begin
        fail($sformatf("head moved to %0d with no acknowledged burst", ring_head));
      end else begin
        automatic int unsigned step = acked_head.pop_front();
        if (ring_head != step) fail($sformatf("head moved to %0d, expected %0d", ring_head, step));
      end
      head_seen = ring_head;
    end
  end

  // Interrupt moderation against the head trace
  always @(posedge clk) begin
    if (!rst_n || resetting) begin
      reported = 0;
      differ_clocks = 0;
      above_threshold_clocks = 0;
    end else begin
      if (threshold_event || timer_event) begin
        if (threshold_event) begin
          threshold_events++;
          if (irq_threshold == 0 || head_history[1] - reported < irq_threshold) begin
            fail($sformatf("threshold event with head %0d and reported head %0d", head_history[1], reported));
          end
        end
        if (timer_event) begin
          timer_events++;
          if (irq_timer == 0 || differ_clocks < irq_timer || differ_clocks > irq_timer + IRQ_SLACK) begin
            fail($sformatf("timer event after %0d clocks of unreported head", differ_clocks));
          end
        end
        reported = head_history[0];
        differ_clocks = 0;
        above_threshold_clocks = 0;
      end else begin
        differ_clocks = (ring_head != reported) ? differ_clocks + 1 : 0;
        above_threshold_clocks = (irq_threshold != 0 && ring_head - reported >= irq_threshold) ?
                                 above_threshold_clocks + 1 : 0;
        if (irq_timer != 0 && differ_clocks > irq_timer + IRQ_SLACK) begin
          fail($sformatf("no timer event after %0d clocks of unreported head", differ_clocks));
          differ_clocks = 0;
        end
        if (above_threshold_clocks > IRQ_SLACK) begin
          fail($sformatf("no threshold event with head %0d and reported head %0d", ring_head, reported));
          above_threshold_clocks = 0;
        end
      end
      head_history[2] = head_history[1];
      head_history[1] = head_history[0];
      head_history[0] = ring_head;
    end
  end

  // Errors: one event, and no burst issued once stopped
  always @(posedge clk) begin
    if (rst_n && error_event) error_events++;
    if (rst_n && stopped) stop_seen = 1'b1;
    if (rst_n && stop_seen && !resetting && m_axi_awvalid && !awvalid_before) begin
      fail("burst issued after the writer stopped");
    end
    awvalid_before <= m_axi_awvalid;
  end

  // Tasks
  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle(string what, int limit);
    int waited = 0;
    while (!(stimulus.size() == 0 && !in_valid && empty && outstanding_none && ring_head == expected.size() &&
             (!host_enable || tail == ring_head))) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail($sformatf("%s: not idle after %0d clocks (head %0d, tail %0d, %0d records, %0d entries left)", what,
                       limit, ring_head, tail, expected.size(), stimulus.size()));
        break;
      end
    end
  endtask

  task automatic start_epoch();
    expected.delete();
    accept_cycle.delete();
    aw_cycle.delete();
    acked_head.delete();
    tail = 0;
    slot_index = 0;
    burst_index = 0;
    burst_first = 0;
    acked_sum = 0;
    acked_failed = 1'b0;
    head_seen = 0;
    stop_seen = 1'b0;
    flush_mark = 0;
    response_count = 0;
    head_history = '{0, 0, 0};
  endtask

  task automatic dma_soft_reset();
    int waited = 0;
    @(negedge clk);
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
    resetting = 1'b1;
    if (in_ready) fail("input ready in the clock after a soft reset");
    while (!soft_reset_done) begin
      @(negedge clk);
      if (soft_reset_done) break;
      if (in_ready) fail("input ready during a soft reset");
      if (++waited > 4000) begin
        fail("soft reset never finished");
        break;
      end
    end
    if (u_memory.outstanding != 0) fail($sformatf("soft reset done with %0d bursts outstanding", u_memory.outstanding));
    if (u_memory.address_queue.size() != 0) fail("soft reset done with write data missing");
    if (ring_head != 0 || stopped || !empty || !outstanding_none || error_response != 2'b00) begin
      fail($sformatf("state after soft reset: head %0d, stopped %0b, empty %0b, none outstanding %0b, response %0d",
                     ring_head, stopped, empty, outstanding_none, error_response));
    end
    start_epoch();
    ring_tail = 0;
    resetting = 1'b0;
  endtask

  task automatic set_ring(logic [4:0] size, logic [63:0] base);
    ring_size = size;
    ring_base = base;
    u_memory.set_ring(base, int'(size));
  endtask

  task automatic report_phase(string name);
    $display("tb_hl_dma: %s done at clock %0d, %0d records, %0d errors so far", name, cycle, expected.size(), errors);
  endtask

  // Phases
  task automatic phase_stream();
    $display("tb_hl_dma: stream of %0d records at one per clock, latency 100 to 400", STREAM_RECORDS);
    set_ring(5'd16, RING_BASE);
    u_memory.awready_percent = 80;
    u_memory.wready_percent = 90;
    input_percent = 100;
    host_percent = 100;
    host_chunk = 64;
    host_enable = 1'b1;
    queue_entries(STREAM_RECORDS, 0, 0);
    check_stream_rate = 1'b1;
    stall_cycles = 0;
    wait_for_stimulus(STREAM_RECORDS * 2);
    check_stream_rate = 1'b0;
    flush_command();
    wait_idle("stream", 5000);
    $display("tb_hl_dma: stream stalled %0d clocks with ring space, %0d bursts outstanding at most", stall_cycles,
             u_memory.peak_outstanding);
    if (stall_cycles != 0) fail($sformatf("input stalled %0d clocks while the ring had space", stall_cycles));
    if (u_memory.peak_outstanding < 8) fail("stream never had eight bursts outstanding");
    report_phase("stream");
  endtask

  task automatic wait_for_stimulus(int limit);
    int waited = 0;
    while (stimulus.size() != 0) begin
      @(posedge clk);
      if (++waited > limit) begin
        fail($sformatf("input not taken after %0d clocks, %0d entries left", limit, stimulus.size()));
        break;
      end
    end
  endtask

  task automatic flush_command();
    @(negedge clk);
    flush = 1'b1;
    flush_mark = expected.size() + 2;
    @(negedge clk);
    flush = 1'b0;
  endtask

  task automatic phase_small_ring();
    $display("tb_hl_dma: small ring with a slow host");
    set_ring(5'd13, 64'h0000_0001_0000_2000);
    u_memory.awready_percent = 50;
    u_memory.wready_percent = 50;
    u_memory.latency_min = 20;
    u_memory.latency_max = 200;
    input_percent = 70;
    host_percent = 2;
    host_chunk = 64;
    full_ring_cycles = 0;
    queue_entries(6000, 0, 0);
    clocks(2000);
    host_enable = 1'b0;
    clocks(5000);
    host_enable = 1'b1;
    wait_for_stimulus(200000);
    flush_command();
    host_percent = 50;
    wait_idle("small ring", 20000);
    $display("tb_hl_dma: small ring held full for %0d clocks", full_ring_cycles);
    if (full_ring_cycles < 2000) fail("the ring was never held full");
    report_phase("small ring");
  endtask

  task automatic phase_loss();
    $display("tb_hl_dma: loss-flagged and tagless entries");
    set_ring(5'd14, RING_BASE);
    u_memory.awready_percent = 90;
    u_memory.wready_percent = 90;
    u_memory.latency_min = 100;
    u_memory.latency_max = 400;
    input_percent = 100;
    host_percent = 100;
    host_chunk = 64;
    pair_cycles = 0;
    queue_entries(2000, 25, 30);
    queue_entries(200, 100, 0);
    queue_entries(200, 100, 100);
    queue_entries(100, 0, 0);
    wait_for_stimulus(20000);
    flush_command();
    wait_idle("loss", 5000);
    $display("tb_hl_dma: %0d entries gave two records", pair_cycles);
    if (pair_cycles < 500) fail("too few entries with an overflow record and a tag");
    report_phase("loss");
  endtask

  task automatic phase_flush();
    int groups[] = '{1, 3, 5, 7, 33, 63, 2, 31, 1};
    $display("tb_hl_dma: flush timeout with odd record counts");
    dma_soft_reset();
    u_memory.awready_percent = 100;
    u_memory.wready_percent = 70;
    u_memory.latency_min = 10;
    u_memory.latency_max = 30;
    flush_timeout = 40;
    check_timeout_upper = 1'b1;
    partial_bursts = 0;
    timeout_bursts = 0;
    odd_start_bursts = 0;
    foreach (groups[index]) begin
      queue_entries(groups[index], 0, 0);
      wait_for_stimulus(1000);
      clocks(300);
      if (ring_head != expected.size()) fail($sformatf("timeout left %0d records unwritten", expected.size() - ring_head));
    end
    $display("tb_hl_dma: %0d bursts by timeout, %0d starting mid-block", timeout_bursts, odd_start_bursts);
    if (timeout_bursts != 9 || odd_start_bursts != 8) fail("expected nine bursts by timeout, eight mid-block");

    $display("tb_hl_dma: flush command");
    check_timeout_upper = 1'b0;
    flush_timeout = 0;
    foreach (groups[index]) begin
      int unsigned head_before = ring_head;
      queue_entries(groups[index], 0, 0);
      wait_for_stimulus(1000);
      clocks(200);
      if (groups[index] % BLOCK_RECORDS != 0 && ring_head == expected.size()) begin
        fail("partial burst written without a flush");
      end
      flush_command();
      clocks(200);
      if (ring_head != expected.size()) begin
        fail($sformatf("flush left %0d records unwritten (head was %0d)", expected.size() - ring_head, head_before));
      end
    end
    flush_command();
    wait_idle("flush", 2000);
    report_phase("flush");
  endtask

  task automatic phase_interrupts();
    $display("tb_hl_dma: interrupt threshold and timer");
    dma_soft_reset();
    u_memory.wready_percent = 90;
    u_memory.latency_min = 100;
    u_memory.latency_max = 400;
    flush_timeout = 64;
    threshold_events = 0;
    timer_events = 0;
    irq_threshold = 100;
    irq_timer = 300;
    input_percent = 30;
    queue_entries(3000, 0, 0);
    wait_for_stimulus(50000);
    wait_idle("threshold and timer", 5000);
    clocks(1000);
    irq_threshold = 0;
    irq_timer = 150;
    input_percent = 5;
    queue_entries(500, 0, 0);
    wait_for_stimulus(50000);
    wait_idle("timer", 5000);
    clocks(1000);
    irq_threshold = 64;
    irq_timer = 0;
    input_percent = 100;
    queue_entries(2000, 0, 0);
    wait_for_stimulus(50000);
    wait_idle("threshold", 5000);
    $display("tb_hl_dma: %0d threshold and %0d timer events", threshold_events, timer_events);
    if (threshold_events < 20 || timer_events < 5) fail("too few interrupt events");
    clocks(20);
    irq_threshold = 0;
    irq_timer = 0;
    report_phase("interrupts");
  endtask

  task automatic check_error(logic [1:0] code, string name);
    int waited = 0;
    logic [63:0] failed_address;
    while (!stopped && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    if (!stopped) begin
      fail($sformatf("%s never stopped the writer", name));
      return;
    end
    clocks(3000);
    failed_address = first_error_address;
    if (!outstanding_none) fail($sformatf("%s: bursts still outstanding", name));
    if (in_ready) fail($sformatf("%s: input still ready with the writer stopped", name));
    if (error_events != 1) fail($sformatf("%s: %0d error events", name, error_events));
    if (error_response != code) fail($sformatf("%s: response %0d, expected %0d", name, error_response, code));
    if (acked_head.size() != 0 || ring_head != acked_sum) begin
      fail($sformatf("%s: head %0d, expected %0d", name, ring_head, acked_sum));
    end
    if (error_address != record_address(acked_sum) || error_address != failed_address) begin
      fail($sformatf("%s: error address %h, expected %h (burst at %h)", name, error_address,
                     record_address(acked_sum), failed_address));
    end
    if (running) fail($sformatf("%s: still running", name));
    $display("tb_hl_dma: %s stopped with head %0d at address %h", name, ring_head, error_address);
    dma_soft_reset();
    error_events = 0;
  endtask

  task automatic phase_errors();
    $display("tb_hl_dma: SLVERR by burst number");
    u_memory.awready_percent = 80;
    u_memory.wready_percent = 80;
    input_percent = 100;
    host_percent = 100;
    error_events = 0;
    dma_soft_reset();
    u_memory.error_burst = longint'(u_memory.bursts) + 20;
    u_memory.error_response = `HL_RESP_SLVERR;
    queue_entries(4000, 0, 0);
    check_error(`HL_RESP_SLVERR, "SLVERR");
    u_memory.error_burst = -1;

    $display("tb_hl_dma: DECERR by address range");
    u_memory.error_range_enable = 1'b1;
    u_memory.error_low = record_address(1000);
    u_memory.error_high = record_address(1000) + 64'hff;
    u_memory.error_range_response = `HL_RESP_DECERR;
    queue_entries(4000, 10, 20);
    check_error(`HL_RESP_DECERR, "DECERR");
    u_memory.error_range_enable = 1'b0;
    if (error_address != 0) fail("error address kept after soft reset");
    report_phase("errors");
  endtask

  task automatic phase_soft_reset();
    $display("tb_hl_dma: soft reset with bursts outstanding");
    u_memory.latency_min = 300;
    u_memory.latency_max = 400;
    queue_entries(3000, 5, 20);
    clocks(1500);
    if (u_memory.outstanding < 4) fail($sformatf("only %0d bursts outstanding at the soft reset", u_memory.outstanding));
    dma_soft_reset();
    $display("tb_hl_dma: soft reset done, traffic resumes from record 0");
    wait_for_stimulus(20000);
    flush_command();
    wait_idle("after soft reset", 5000);
    report_phase("soft reset");
  endtask

  task automatic phase_enable();
    int accepted;
    longint unsigned bursts_before;
    $display("tb_hl_dma: enable low");
    u_memory.latency_min = 100;
    u_memory.latency_max = 400;
    enable = 1'b0;
    bursts_before = u_memory.bursts;
    queue_entries(600, 0, 0);
    clocks(1000);
    accepted = expected.size() - ring_head;
    if (u_memory.bursts != bursts_before) fail("burst issued with enable low");
    if (in_ready) fail("input still ready with the buffers full");
    if (accepted < BUFFER_RECORDS - 2 || accepted > BUFFER_RECORDS) begin
      fail($sformatf("%0d records taken with enable low", accepted));
    end
    $display("tb_hl_dma: %0d records held with enable low", accepted);
    enable = 1'b1;
    wait_for_stimulus(20000);
    flush_command();
    wait_idle("enable", 5000);
    report_phase("enable");
  endtask

  // Sequence
  initial begin
    errors = 0;
    cycle = 0;
    tag_time = '0;
    enable = 1'b1;
    flush = 1'b0;
    soft_reset = 1'b0;
    irq_threshold = 0;
    irq_timer = 0;
    flush_timeout = 0;
    u_memory.log_enable = 1'b1;
    host_enable = 1'b1;
    host_percent = 100;
    host_chunk = 64;
    input_percent = 100;
    check_stream_rate = 1'b0;
    check_timeout_upper = 1'b0;
    resetting = 1'b0;
    set_ring(5'd16, RING_BASE);
    start_epoch();
    clocks(5);
    if (m_axi_awvalid || m_axi_wvalid || in_ready) fail("valid or ready driven during reset");
    @(negedge clk);
    rst_n = 1'b1;

    phase_stream();
    phase_small_ring();
    phase_loss();
    phase_flush();
    phase_interrupts();
    phase_errors();
    phase_soft_reset();
    phase_enable();

    errors += u_memory.errors;
    if (errors == 0) begin
      $display("tb_hl_dma: PASS after %0d clocks", cycle);
    end else begin
      $fatal(1, "tb_hl_dma: FAIL with %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #4_000_000;
    $fatal(1, "tb_hl_dma: FAIL, watchdog expired");
  end

endmodule
