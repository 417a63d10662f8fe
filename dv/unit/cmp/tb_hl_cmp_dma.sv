// Held tags in the stream writer

`include "hl_defs.vh"

module tb_hl_cmp_dma;

  localparam logic [63:0] RING_BASE = 64'h0000_0004_0000_0000;
  localparam int TIMEOUT = 100;
  localparam int TIMEOUT_SLACK = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                      in_valid;
  logic                      in_ready;
  logic [`HL_MREC_WIDTH-1:0] in_record;
  logic                      enable;
  logic                      flush;
  logic                      compress;
  logic [63:0]               ring_base;
  logic [4:0]                ring_size;
  logic [31:0]               ring_tail;
  logic [31:0]               flush_timeout;
  logic [31:0]               irq_timer;
  logic                      soft_reset;
  logic                      soft_reset_done;
  logic [31:0]               ring_head;
  logic                      running;
  logic                      stopped;
  logic [1:0]                error_response;
  logic                      outstanding_none;
  logic                      empty;
  logic [63:0]               error_address;
  logic                      threshold_event;
  logic                      timer_event;
  logic                      error_event;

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
      .compress        (compress),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_tail       (ring_tail),
      .irq_threshold   (32'd0),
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

  int errors;
  int unsigned written;
  longint unsigned cycle;

  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    $error("tb_hl_cmp_dma: %s", message);
    errors++;
  endfunction

  // Record the clock of every intake handshake and write address, and whether a burst issued
  // while a record waited in the encoder's stage or queue
  longint unsigned accept_clock;
  longint unsigned address_clocks[$];
  bit              queued_at_issue;

  always @(posedge clk) begin
    if (in_valid && in_ready) accept_clock <= cycle;
    if (m_axi_awvalid && m_axi_awready) address_clocks.push_back(cycle);
    if (u_dut.issue && (u_dut.stage_valid_reg || u_dut.u_cmp.head_valid_reg || u_dut.u_cmp.tail_valid_reg)) begin
      queued_at_issue <= 1'b1;
    end
  end

  function automatic logic [63:0] tag(input logic [3:0] channel, input logic [57:0] time_value);
    return {1'b0, 1'b0, channel, time_value};
  endfunction

  function automatic logic [29:0] entry(input logic [3:0] channel, input logic [23:0] delta);
    return {1'b0, 1'b0, channel, delta};
  endfunction

  function automatic logic [63:0] single(input logic [29:0] first);
    return {1'b1, `HL_KIND_SINGLE, 30'd0, first};
  endfunction

  function automatic logic [63:0] pair(input logic [29:0] first, input logic [29:0] second);
    return {1'b1, `HL_KIND_PAIR, second, first};
  endfunction

  function automatic logic [63:0] overflow(input logic [3:0] channel, input logic [47:0] count);
    return {1'b1, `HL_KIND_OVERFLOW, channel, 8'd0, count};
  endfunction

  task automatic send(input logic [63:0] record);
    @(negedge clk);
    in_valid = 1'b1;
    in_record = {2'b00, 48'd0, record};
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Send a flagged tag, which the intake writes behind its overflow record
  task automatic send_lost(input logic [63:0] record, input logic [47:0] count);
    @(negedge clk);
    in_valid = 1'b1;
    in_record = {1'b0, 1'b1, count, record};
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic host_flush();
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  task automatic wait_head(input int unsigned head, input int limit, output int waited);
    waited = 0;
    while (ring_head != head && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (ring_head != head) fail($sformatf("head %0d, expected %0d after %0d clocks", ring_head, head, limit));
  endtask

  task automatic expect_record(input int unsigned slot, input logic [63:0] value, input string what);
    logic [63:0] seen = u_memory.read64(RING_BASE + 64'(slot) * 8);
    if (seen !== value) fail($sformatf("%s: slot %0d holds %016h, expected %016h", what, slot, seen, value));
  endtask

  task automatic dma_reset();
    @(negedge clk);
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
    while (!soft_reset_done) @(negedge clk);
  endtask

  initial begin
    int waited;
    longint unsigned sent_cycle;
    in_valid = 1'b0;
    in_record = '0;
    enable = 1'b0;
    flush = 1'b0;
    compress = 1'b0;
    ring_base = RING_BASE;
    ring_size = 5'd13;
    ring_tail = 32'd0;
    flush_timeout = 32'd0;
    irq_timer = 32'd0;
    soft_reset = 1'b0;
    u_memory.set_ring(RING_BASE, 13);
    u_memory.latency_min = 4;
    u_memory.latency_max = 8;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    enable = 1'b1;
    compress = 1'b1;

    $display("tb_hl_cmp_dma: host flush with one held tag");
    send(tag(4'd1, 58'h1000));
    send(tag(4'd2, 58'h1010));
    repeat (200) @(posedge clk);
    if (ring_head != 0) fail("a partial burst went out without a flush");
    if (empty) fail("stream writer empty with a record waiting and a tag held");
    host_flush();
    wait_head(2, 100, waited);
    expect_record(0, tag(4'd1, 58'h1000), "anchor after reset");
    expect_record(1, single(entry(4'd2, 24'h10)), "single released by the flush");

    $display("tb_hl_cmp_dma: host flush with two held tags");
    send(tag(4'd3, 58'h1020));
    send(tag(4'd4, 58'h1021));
    repeat (50) @(posedge clk);
    if (u_dut.u_cmp.held_count != 2'd2) fail("two short tags not held");
    if (empty) fail("stream writer empty with two tags held");
    host_flush();
    wait_head(3, 100, waited);
    expect_record(2, pair(entry(4'd3, 24'h10), entry(4'd4, 24'h1)), "pair released by the flush");
    repeat (5) @(posedge clk);
    if (!empty) fail("stream writer not empty after the flush");

    $display("tb_hl_cmp_dma: flush timeout with one held tag");
    flush_timeout = TIMEOUT;
    send(tag(4'd5, 58'h5000));
    sent_cycle = cycle;
    wait_head(4, TIMEOUT + 100, waited);
    $display("tb_hl_cmp_dma: lone tag written %0d clocks after it was sent", cycle - sent_cycle);
    if (cycle - sent_cycle < TIMEOUT) fail("timeout burst too early");
    if (cycle - sent_cycle > TIMEOUT + TIMEOUT_SLACK + 20) fail("timeout burst too late");
    expect_record(3, single(entry(4'd5, 24'h3FDF)), "single released by the timeout");

    $display("tb_hl_cmp_dma: flush timeout with two held tags");
    send(tag(4'd6, 58'h5001));
    send(tag(4'd7, 58'h5003));
    sent_cycle = cycle;
    wait_head(5, TIMEOUT + 100, waited);
    $display("tb_hl_cmp_dma: two tags written %0d clocks after the second was sent", cycle - sent_cycle);
    expect_record(4, pair(entry(4'd6, 24'h1), entry(4'd7, 24'h2)), "pair released by the timeout");

    $display("tb_hl_cmp_dma: DMA soft reset drops a held tag");
    flush_timeout = 0;
    send(tag(4'd8, 58'h5004));
    repeat (10) @(posedge clk);
    if (u_dut.u_cmp.held_count != 2'd1) fail("tag not held");
    dma_reset();
    if (!empty) fail("held tag kept after a DMA soft reset");
    send(tag(4'd9, 58'h5005));
    host_flush();
    wait_head(1, 100, waited);
    expect_record(0, tag(4'd9, 58'h5005), "anchor after the DMA soft reset");

    // The second flush waits behind a burst whose address is not taken, and a tag is held
    // meanwhile. Its burst restarts the timeout, and the held tag must keep its arrival.
    $display("tb_hl_cmp_dma: held tag timed from its arrival while a burst waits");
    flush_timeout = TIMEOUT;
    u_memory.awready_percent = 0;
    send(tag(4'd1, 58'h100_0000_5005));
    host_flush();
    repeat (20) @(posedge clk);
    send(tag(4'd2, 58'h200_0000_5005));
    host_flush();
    send(tag(4'd3, 58'h200_0000_5105));
    repeat (3 * TIMEOUT) @(posedge clk);
    if (ring_head != 1) fail("head moved with no write address taken");
    if (u_dut.u_cmp.held_count != 2'd1) fail("tag not held behind the waiting burst");
    u_memory.awready_percent = 100;
    wait_head(4, 2 * TIMEOUT, waited);
    $display("tb_hl_cmp_dma: held tag written %0d clocks after the bursts were let go", waited);
    if (waited > TIMEOUT / 2) fail("held tag timed from the burst instead of its arrival");
    expect_record(1, tag(4'd1, 58'h100_0000_5005), "wide tag before the waiting burst");
    expect_record(2, tag(4'd2, 58'h200_0000_5005), "wide tag of the waiting burst");
    expect_record(3, single(entry(4'd3, 24'h100)), "single released by the timeout");

    $display("tb_hl_cmp_dma: timer interrupt after a lone held tag");
    irq_timer = 20;
    repeat (60) @(posedge clk);
    send(tag(4'd4, 58'h200_0000_5205));
    wait_head(5, TIMEOUT + 100, waited);
    expect_record(4, single(entry(4'd4, 24'h100)), "single released by the timeout");
    waited = 0;
    while (!timer_event && waited < 40) begin
      @(posedge clk);
      waited++;
    end
    if (!timer_event) fail("no timer interrupt after the held tag reached the ring");
    irq_timer = 0;
    flush_timeout = 0;

    $display("tb_hl_cmp_dma: compression off and on with a held tag");
    send(tag(4'd5, 58'h200_0000_5305));
    repeat (10) @(posedge clk);
    if (u_dut.u_cmp.held_count != 2'd1) fail("tag not held before the mode change");
    if (ring_head != 5 || !u_dut.u_cmp.oldest_valid) fail("held tag not alone in the stream writer");
    if (empty) fail("stream writer empty with one tag held, which would let a counter load through");
    @(negedge clk);
    compress = 1'b0;
    send(tag(4'd6, 58'h200_0000_5405));
    @(negedge clk);
    compress = 1'b1;
    send(tag(4'd7, 58'h200_0000_5406));
    send(tag(4'd8, 58'h200_0000_5407));
    host_flush();
    wait_head(9, 100, waited);
    expect_record(5, single(entry(4'd5, 24'h100)), "held tag written ahead of the plain records");
    expect_record(6, tag(4'd6, 58'h200_0000_5405), "plain tag");
    expect_record(7, tag(4'd7, 58'h200_0000_5406), "first tag after compression on is full");
    expect_record(8, single(entry(4'd8, 24'h1)), "single released by the flush");

    $display("tb_hl_cmp_dma: two held tags, then a flagged wide tag");
    send(tag(4'd9, 58'h200_0000_5408));
    send(tag(4'd10, 58'h200_0000_5409));
    send_lost(tag(4'd11, 58'h300_0000_0000), 48'd7);
    send(tag(4'd12, 58'h300_0000_0001));
    host_flush();
    wait_head(13, 100, waited);
    expect_record(9, pair(entry(4'd9, 24'h1), entry(4'd10, 24'h1)), "pair released by the overflow record");
    expect_record(10, overflow(4'd11, 48'd7), "overflow record");
    expect_record(11, tag(4'd11, 58'h300_0000_0000), "wide flagged tag");
    expect_record(12, single(entry(4'd12, 24'h1)), "single released by the flush");

    $display("tb_hl_cmp_dma: DMA error stop with a held tag");
    u_memory.error_burst = u_memory.bursts;
    send(tag(4'd13, 58'h400_0000_0000));
    host_flush();
    waited = 0;
    while (!stopped && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (!stopped) fail("no error stop");
    send(tag(4'd14, 58'h400_0000_0001));
    host_flush();
    flush_timeout = TIMEOUT;
    repeat (2 * TIMEOUT) @(posedge clk);
    if (ring_head != 13) fail($sformatf("head %0d moved after the error stop", ring_head));
    if (u_dut.u_cmp.held_count != 2'd1) fail("held tag not kept after the error stop");
    if (u_memory.written(RING_BASE + 14 * 8)) fail("a record reached the ring after the error stop");
    u_memory.error_burst = -1;
    flush_timeout = 0;
    dma_reset();
    if (u_dut.u_cmp.held_count != 2'd0) fail("held tag kept after the DMA soft reset");
    if (!empty) fail("stream writer not empty after the DMA soft reset");
    send(tag(4'd15, 58'h400_0000_0002));
    host_flush();
    wait_head(1, 100, waited);
    expect_record(0, tag(4'd15, 58'h400_0000_0002), "anchor after the error stop and reset");

    // A tag that reaches the encoder just before a flush's burst issues must time out as many
    // clocks after its arrival as a tag that reaches an empty stream writer. Send the second
    // tag 0 to 7 clocks after the flush, so its arrival moves across the clock of the issue.
    $display("tb_hl_cmp_dma: flush timeout of a tag in the encoder when a burst issues");
    begin
      longint unsigned reference_latency;
      int unsigned head_before;
      int boundary_cases;
      flush_timeout = TIMEOUT;
      send(tag(4'd8, 58'h400_0000_0010));
      wait_head(2, TIMEOUT + 100, waited);
      address_clocks.delete();
      send(tag(4'd9, 58'h400_0000_0011));
      sent_cycle = accept_clock;
      wait_head(3, TIMEOUT + 100, waited);
      if (address_clocks.size() != 1) fail($sformatf("%0d write addresses for one timeout", address_clocks.size()));
      reference_latency = address_clocks[0] - sent_cycle;
      $display("tb_hl_cmp_dma: lone held tag, write address %0d clocks after its handshake", reference_latency);
      if (reference_latency < TIMEOUT || reference_latency > TIMEOUT + TIMEOUT_SLACK) begin
        fail("lone held tag timed out outside its window");
      end
      expect_record(1, single(entry(4'd8, 24'he)), "single released by the timeout");
      expect_record(2, single(entry(4'd9, 24'h1)), "single released by the timeout");

      boundary_cases = 0;
      for (int delay = 0; delay < 8; delay++) begin
        head_before = ring_head;
        address_clocks.delete();
        send(tag(4'd10, 58'h400_0000_0020 + 58'(4 * delay)));
        @(negedge clk);
        queued_at_issue = 1'b0;
        fork
          begin
            flush = 1'b1;
            @(negedge clk);
            flush = 1'b0;
          end
          begin
            repeat (delay) @(negedge clk);
            in_valid = 1'b1;
            in_record = {2'b00, 48'd0, tag(4'd11, 58'h400_0000_0021 + 58'(4 * delay))};
            @(posedge clk);
            while (!in_ready) @(posedge clk);
            @(negedge clk);
            in_valid = 1'b0;
          end
        join
        sent_cycle = accept_clock;
        repeat (TIMEOUT + 60) @(posedge clk);
        if (!empty) begin
          fail($sformatf("records left in the stream writer after the tag %0d clocks after the flush", delay));
        end
        if (ring_head != head_before + address_clocks.size()) begin
          fail($sformatf("head %0d after %0d bursts from %0d", ring_head, address_clocks.size(), head_before));
        end
        if (address_clocks.size() == 2) begin
          if (queued_at_issue) boundary_cases++;
          $display("tb_hl_cmp_dma: second tag %0d clocks after the flush%s, write address %0d clocks after it",
                   delay, queued_at_issue ? " (in the encoder at the flush's burst)" : "",
                   address_clocks[1] - sent_cycle);
          if (address_clocks[1] - sent_cycle != reference_latency) begin
            fail($sformatf("tag sent %0d clocks after the flush timed out %0d clocks after its handshake, not %0d",
                           delay, address_clocks[1] - sent_cycle, reference_latency));
          end
        end else begin
          $display("tb_hl_cmp_dma: second tag %0d clocks after the flush went with the flush", delay);
          if (address_clocks.size() != 1) fail($sformatf("%0d write addresses for a flush", address_clocks.size()));
        end
      end
      $display("tb_hl_cmp_dma: %0d cases with the tag in the encoder at the flush's burst", boundary_cases);
      if (boundary_cases == 0) fail("no tag reached the encoder's stage or queue at a burst");
    end

    flush_timeout = 0;

    if (errors != 0) $fatal(1, "tb_hl_cmp_dma: FAIL, %0d errors", errors);
    $display("tb_hl_cmp_dma: PASS");
    $finish;
  end

endmodule
