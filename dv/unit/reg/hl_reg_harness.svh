// Register block harness

  localparam int LEVEL_WIDTH = $clog2(`HL_QUEUE_DEPTH) + 1;
  localparam int COUNTERS = 5;

  typedef enum int {
    ORDER_RANDOM,
    ORDER_ADDRESS_FIRST,
    ORDER_DATA_FIRST,
    ORDER_TOGETHER
  } order_t;

  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  // AXI4-Lite
  logic        s_axil_awvalid = 0;
  logic        s_axil_awready;
  logic [19:0] s_axil_awaddr = '0;
  logic [ 2:0] s_axil_awprot = '0;
  logic        s_axil_wvalid = 0;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [ 3:0] s_axil_wstrb = '0;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 0;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_arvalid = 0;
  logic        s_axil_arready;
  logic [19:0] s_axil_araddr = '0;
  logic [ 2:0] s_axil_arprot = '0;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 0;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        irq;

  // Channel side
  logic                              apply_token;
  logic [CHANNELS*16-1:0]            pending_ctrl;
  logic [CHANNELS*16-1:0]            pending_offset;
  logic [CHANNELS*16-1:0]            pending_dead_time;
  logic [CHANNELS*16-1:0]            pending_divider;
  logic [CHANNELS-1:0]               token_out = '0;
  logic [CHANNELS-1:0]               offset_error = '0;
  logic                              flush;
  logic [CHANNELS-1:0]               cal_select;
  logic [CHANNELS-1:0]               channel_idle = '1;
  logic [CHANNELS-1:0]               active_version = '0;
  logic [CHANNELS-1:0]               table_ready = '0;
  logic [CHANNELS-1:0]               queue_empty = '1;
  logic [CHANNELS-1:0]               loss_pending = '0;
  logic [CHANNELS*LEVEL_WIDTH-1:0]   queue_level = '0;
  logic [CHANNELS-1:0]               loss_event = '0;
  logic [CHANNELS-1:0]               miss_event = '0;
  logic [2:0]                        counter_select;
  logic [CHANNELS*48-1:0]            counter_value = '0;
  logic                              table_reset;
  logic [CHANNELS-1:0]               table_write_valid;
  logic [CHANNELS-1:0]               window_write_valid;
  logic [CHANNELS-1:0]               table_write_ready = '0;
  logic [1:0]                        table_write_line;
  logic [7:0]                        table_write_code;
  logic [12:0]                       table_write_value;
  logic [7:0]                        window_write_window;
  logic [4:0]                        window_write_guard;
  logic [CHANNELS-1:0]               table_swap;
  logic [CHANNELS-1:0]               table_busy = '0;

  // Coarse counter and stream
  logic                              load_valid;
  logic [45:0]                       load_value;
  logic [45:0]                       coarse_count = '0;
  logic [31:0]                       epoch = '0;
  logic                              rollover_event = 0;
  logic                              merge_empty = 1;
  logic                              analysis_idle = 1;
  logic                              dma_enable;
  logic                              dma_flush;
  logic [63:0]                       ring_base;
  logic [4:0]                        ring_size;
  logic [31:0]                       ring_tail;
  logic [31:0]                       irq_threshold;
  logic [31:0]                       irq_timer;
  logic [31:0]                       flush_timeout;
  logic                              dma_soft_reset;
  logic                              dma_soft_reset_done = 0;
  logic [31:0]                       ring_head = '0;
  logic                              dma_running = 0;
  logic                              dma_stopped = 0;
  logic [1:0]                        dma_error_response = '0;
  logic                              dma_outstanding_none = 1;
  logic                              dma_empty = 1;
  logic [63:0]                       dma_error_address = '0;
  logic                              dma_threshold_event = 0;
  logic                              dma_timer_event = 0;
  logic                              dma_error_event = 0;

  // Unit register port, resets and causes
  logic [`HL_UNITS-1:0]              unit_request;
  logic                              unit_write;
  logic [19:0]                       unit_address;
  logic [31:0]                       unit_write_data;
  logic [3:0]                        unit_write_strobe;
  logic [`HL_UNITS-1:0]              unit_done = '0;
  logic [`HL_UNITS*32-1:0]           unit_read_data = '0;
  logic [`HL_UNITS-1:0]              unit_error = '0;
  logic                              cal_soft_reset;
  logic                              analysis_soft_reset;
  logic [`HL_UNITS-1:0]              unit_reset_busy = '0;
  logic                              cal_done_event = 0;
  logic                              cal_timeout_event = 0;
  logic                              cal_error_event = 0;
  bit                                cal_unit_running = 0;
  logic                              measure_event = 0;
  logic                              histogram_event = 0;
  logic                              wander_event = 0;
  logic                              offset_load = 0;
  logic [CHANNELS-1:0]               offset_load_mask = '0;
  logic [CHANNELS*16-1:0]            proposed_offset = '0;

  hl_reg #(
    .CHANNELS (CHANNELS),
    .HAS_HST  (HAS_HST),
    .HAS_WND  (HAS_WND),
    .HST_BANKS(HST_BANKS)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_awprot       (s_axil_awprot),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_wstrb        (s_axil_wstrb),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_araddr       (s_axil_araddr),
    .s_axil_arprot       (s_axil_arprot),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .irq                 (irq),
    .apply_token         (apply_token),
    .pending_ctrl        (pending_ctrl),
    .pending_offset      (pending_offset),
    .pending_dead_time   (pending_dead_time),
    .pending_divider     (pending_divider),
    .token_out           (token_out),
    .offset_error        (offset_error),
    .flush               (flush),
    .cal_select          (cal_select),
    .channel_idle        (channel_idle),
    .active_version      (active_version),
    .table_ready         (table_ready),
    .queue_empty         (queue_empty),
    .loss_pending        (loss_pending),
    .queue_level         (queue_level),
    .loss_event          (loss_event),
    .miss_event          (miss_event),
    .counter_select      (counter_select),
    .counter_value       (counter_value),
    .table_reset         (table_reset),
    .table_write_valid   (table_write_valid),
    .window_write_valid  (window_write_valid),
    .table_write_ready   (table_write_ready),
    .table_write_line    (table_write_line),
    .table_write_code    (table_write_code),
    .table_write_value   (table_write_value),
    .window_write_window (window_write_window),
    .window_write_guard  (window_write_guard),
    .table_swap          (table_swap),
    .table_busy          (table_busy),
    .load_valid          (load_valid),
    .load_value          (load_value),
    .coarse_count        (coarse_count),
    .epoch               (epoch),
    .rollover_event      (rollover_event),
    .merge_empty         (merge_empty),
    .analysis_idle       (analysis_idle),
    .dma_enable          (dma_enable),
    .dma_flush           (dma_flush),
    .ring_base           (ring_base),
    .ring_size           (ring_size),
    .ring_tail           (ring_tail),
    .irq_threshold       (irq_threshold),
    .irq_timer           (irq_timer),
    .flush_timeout       (flush_timeout),
    .dma_soft_reset      (dma_soft_reset),
    .dma_soft_reset_done (dma_soft_reset_done),
    .ring_head           (ring_head),
    .dma_running         (dma_running),
    .dma_stopped         (dma_stopped),
    .dma_error_response  (dma_error_response),
    .dma_outstanding_none(dma_outstanding_none),
    .dma_empty           (dma_empty),
    .dma_error_address   (dma_error_address),
    .dma_threshold_event (dma_threshold_event),
    .dma_timer_event     (dma_timer_event),
    .dma_error_event     (dma_error_event),
    .unit_request        (unit_request),
    .unit_write          (unit_write),
    .unit_address        (unit_address),
    .unit_write_data     (unit_write_data),
    .unit_write_strobe   (unit_write_strobe),
    .unit_done           (unit_done),
    .unit_read_data      (unit_read_data),
    .unit_error          (unit_error),
    .cal_soft_reset      (cal_soft_reset),
    .analysis_soft_reset (analysis_soft_reset),
    .unit_reset_busy     (unit_reset_busy),
    .cal_done_event      (cal_done_event),
    .cal_timeout_event   (cal_timeout_event),
    .cal_error_event     (cal_error_event),
    .measure_event       (measure_event),
    .histogram_event     (histogram_event),
    .wander_event        (wander_event),
    .offset_load         (offset_load),
    .offset_load_mask    (offset_load_mask),
    .proposed_offset     (proposed_offset)
  );

  // Unit models: a word store per unit, a random answer delay, SLVERR on
  // word offsets that end in 0xFC, and a busy time after each soft reset
  typedef struct {
    int unit;
    bit write;
    logic [19:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
  } unit_access_t;

  logic [31:0] unit_store[`HL_UNITS][logic [19:0]];
  unit_access_t unit_log[$];
  int unit_delay_max = 6;
  int unit_reset_clocks = 30;
  int unit_requests_seen = 0;
  int cal_resets_seen = 0;
  int analysis_resets_seen = 0;
  longint unit_reset_done_cycle = 0;

  function automatic bit unit_refuses(logic [19:0] address);
    return address[7:0] == 8'hFC;
  endfunction

  for (genvar unit = 0; unit < `HL_UNITS; unit++) begin : g_unit_model
    int countdown = 0;
    int reset_countdown = 0;
    bit answered_write;
    logic [19:0] answered_address;

    always @(posedge clk) begin
      unit_done[unit] <= 1'b0;
      if (rst_n && unit_request[unit]) begin
        unit_access_t access;
        if (countdown != 0) begin
          errors++;
          $display("FAIL unit %0d: a request while one is outstanding", unit);
        end
        if ($countones(unit_request) != 1) begin
          errors++;
          $display("FAIL unit port: request not one-hot (%b)", unit_request);
        end
        access.unit = unit;
        access.write = unit_write;
        access.address = unit_address;
        access.data = unit_write_data;
        access.strobe = unit_write_strobe;
        unit_log.push_back(access);
        unit_requests_seen++;
        answered_write = unit_write;
        answered_address = unit_address;
        countdown = 1 + ($urandom % unit_delay_max);
      end else if (countdown > 0 && reset_countdown == 0) begin
        countdown--;
        if (countdown == 0) begin
          unit_done[unit] <= 1'b1;
          unit_error[unit] <= unit_refuses(answered_address);
          if (answered_write) begin
            logic [31:0] old;
            logic [31:0] mask;
            old = unit_store[unit].exists(answered_address) ? unit_store[unit][answered_address] : 0;
            mask = {{8{unit_write_strobe[3]}}, {8{unit_write_strobe[2]}}, {8{unit_write_strobe[1]}},
                    {8{unit_write_strobe[0]}}};
            if (!unit_refuses(answered_address)) unit_store[unit][answered_address] = (old & ~mask) | (unit_write_data & mask);
            unit_read_data[unit*32+:32] <= $urandom;
          end else begin
            unit_read_data[unit*32+:32] <= unit_store[unit].exists(answered_address) ?
                                           unit_store[unit][answered_address] : 32'h0;
          end
        end
      end
    end

    // Stay busy for a while after the unit's soft reset
    always @(posedge clk) begin
      if ((unit == `HL_UNIT_CDT) ? (cal_soft_reset || (table_reset && cal_unit_running)) : analysis_soft_reset) begin
        reset_countdown = unit_reset_clocks + unit;
        unit_reset_busy[unit] <= 1'b1;
      end else if (reset_countdown > 0) begin
        reset_countdown--;
        if (reset_countdown == 0) begin
          unit_reset_busy[unit] <= 1'b0;
          unit_reset_done_cycle = cycle;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cal_soft_reset) cal_resets_seen++;
    if (analysis_soft_reset) analysis_resets_seen++;
  end

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Free-running coarse count, preset by the test
  logic        coarse_set = 0;
  logic [45:0] coarse_set_value;

  always @(posedge clk) coarse_count <= coarse_set ? coarse_set_value : coarse_count + 1'b1;

  task automatic coarse_preset(logic [45:0] value);
    @(posedge clk);
    coarse_set <= 1;
    coarse_set_value <= value;
    @(posedge clk);
    coarse_set <= 0;
    @(posedge clk);
  endtask

  // Channel responders

  // Return each channel's token after its own delay
  int token_delay[CHANNELS];
  int token_countdown[CHANNELS];
  longint last_token_cycle;
  int apply_tokens_seen = 0;

  initial begin
    foreach (token_delay[channel]) begin
      token_delay[channel] = 4 + channel * 3;
      token_countdown[channel] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && apply_token) apply_tokens_seen++;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      token_out[channel] <= 1'b0;
      if (rst_n && apply_token) begin
        token_countdown[channel] = token_delay[channel];
      end else if (token_countdown[channel] > 0) begin
        token_countdown[channel]--;
        if (token_countdown[channel] == 0) begin
          token_out[channel] <= 1'b1;
          last_token_cycle = cycle + 1;
        end
      end
    end
  end

  // Table reset sequence, after rst_n and after each table_reset
  int table_sequence_clocks = 40;
  int table_countdown = 0;
  int table_resets_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_countdown = table_sequence_clocks;
      table_ready <= '0;
    end else begin
      if (table_reset) begin
        table_resets_seen++;
        table_countdown = table_sequence_clocks;
      end
      if (table_countdown > 0) begin
        table_countdown--;
        table_ready <= '0;
      end else begin
        table_ready <= '1;
      end
    end
  end

  // Take table writes with random backpressure
  typedef struct {
    logic [CHANNELS-1:0] table_valid;
    logic [CHANNELS-1:0] window_valid;
    logic [1:0]          line;
    logic [7:0]          code;
    logic [12:0]         value;
    logic [7:0]          window;
    logic [4:0]          guard;
    longint              taken_cycle;
  } table_write_t;

  table_write_t table_writes[$];
  int table_ready_percent = 100;
  longint table_valid_cycles = 0;

  always @(posedge clk) begin
    if (|((table_write_valid | window_write_valid) & table_write_ready)) begin
      table_writes.push_back('{table_write_valid, window_write_valid, table_write_line, table_write_code,
                               table_write_value, window_write_window, window_write_guard, cycle});
    end
    if (|(table_write_valid | window_write_valid)) table_valid_cycles++;
    table_write_ready <= ($urandom % 100 < table_ready_percent) ? '1 : '0;
  end

  // Stream writer soft reset
  int dma_reset_clocks = 20;
  int dma_countdown = 0;
  int dma_resets_seen = 0;
  longint dma_done_cycle = 0;

  always @(posedge clk) begin
    dma_soft_reset_done <= 1'b0;
    if (rst_n && dma_soft_reset) begin
      dma_resets_seen++;
      dma_countdown = dma_reset_clocks;
    end else if (dma_countdown > 0) begin
      dma_countdown--;
      if (dma_countdown == 0) begin
        dma_soft_reset_done <= 1'b1;
        dma_done_cycle = cycle + 1;
      end
    end
  end

  // Channel counters behind the read bus, one clock after the select
  logic [47:0] counters[CHANNELS][COUNTERS];

  initial begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        counters[channel][counter] = {16'(channel * 16 + counter + 1), 32'($urandom)};
      end
    end
  end

  always @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      counter_value[channel*48+:48] <= (int'(counter_select) < COUNTERS) ? counters[channel][counter_select] : 48'hx;
    end
  end

  // Pulse monitors
  int flush_pulses = 0;
  int dma_flush_pulses = 0;
  int load_pulses = 0;
  longint load_cycle = 0;
  logic [45:0] loaded_value;
  logic [CHANNELS-1:0] swapped = '0;
  int swap_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && flush) flush_pulses++;
    if (rst_n && dma_flush) dma_flush_pulses++;
    if (rst_n && load_valid) begin
      load_pulses++;
      load_cycle = cycle;
      loaded_value = load_value;
    end
    if (rst_n && |table_swap) begin
      swap_pulses++;
      swapped = table_swap;
    end
  end

  // Ready must stay low in every clock after one with rst_n low
  logic reset_seen = 0;
  always @(posedge clk) begin
    if (reset_seen && (s_axil_awready || s_axil_wready || s_axil_arready)) begin
      errors++;
      $error("ready high in the clock after rst_n was low (cycle %0d)", cycle);
    end
    reset_seen <= !rst_n;
  end

  // Host tasks

  function automatic int pause();
    case ($urandom % 8)
      0, 1, 2, 3: return 0;
      4, 5: return 1;
      6: return 2;
      default: return 3 + $urandom % 5;
    endcase
  endfunction

  function automatic order_t pick_order(order_t order);
    if (order != ORDER_RANDOM) return order;
    return order_t'(1 + $urandom % 3);
  endfunction

  longint write_accept_cycle;
  longint write_response_cycle;
  longint read_accept_cycle;
  longint read_response_cycle;

  task automatic write_raw(input logic [19:0] address, input logic [31:0] data, input logic [3:0] strobe,
                           output logic [1:0] response, input order_t order = ORDER_RANDOM);
    order_t chosen = pick_order(order);
    longint address_cycle;
    longint data_cycle;
    bit address_done = 0;
    bit data_done = 0;
    fork
      begin
        if (chosen == ORDER_DATA_FIRST) wait (data_done);
        if (chosen != ORDER_TOGETHER) repeat (pause()) @(posedge clk);
        s_axil_awvalid <= 1;
        s_axil_awaddr <= address;
        s_axil_awprot <= 3'($urandom);
        do @(posedge clk); while (!s_axil_awready);
        address_cycle = cycle;
        s_axil_awvalid <= 0;
        s_axil_awaddr <= 20'($urandom);
        address_done = 1;
      end
      begin
        if (chosen == ORDER_ADDRESS_FIRST) wait (address_done);
        if (chosen != ORDER_TOGETHER) repeat (pause()) @(posedge clk);
        s_axil_wvalid <= 1;
        s_axil_wdata <= data;
        s_axil_wstrb <= strobe;
        do @(posedge clk); while (!s_axil_wready);
        data_cycle = cycle;
        s_axil_wvalid <= 0;
        s_axil_wdata <= $urandom;
        s_axil_wstrb <= 4'($urandom);
        data_done = 1;
      end
    join
    write_accept_cycle = (address_cycle > data_cycle) ? address_cycle : data_cycle;
    if (chosen == ORDER_ADDRESS_FIRST && address_cycle >= data_cycle ||
        chosen == ORDER_DATA_FIRST && data_cycle >= address_cycle) begin
      errors++;
      $error("write 0x%05h: handshakes not in the requested order", address);
    end
    repeat (pause()) @(posedge clk);
    s_axil_bready <= 1;
    do @(posedge clk); while (!s_axil_bvalid);
    write_response_cycle = cycle;
    response = s_axil_bresp;
    s_axil_bready <= 0;
  endtask

  task automatic read_raw(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response);
    repeat (pause()) @(posedge clk);
    s_axil_arvalid <= 1;
    s_axil_araddr <= address;
    s_axil_arprot <= 3'($urandom);
    do @(posedge clk); while (!s_axil_arready);
    read_accept_cycle = cycle;
    s_axil_arvalid <= 0;
    s_axil_araddr <= 20'($urandom);
    repeat (pause()) @(posedge clk);
    s_axil_rready <= 1;
    do @(posedge clk); while (!s_axil_rvalid);
    read_response_cycle = cycle;
    data = s_axil_rdata;
    response = s_axil_rresp;
    s_axil_rready <= 0;
  endtask

  function automatic string response_name(logic [1:0] response);
    case (response)
      `HL_RESP_OKAY: return "OKAY";
      `HL_RESP_EXOKAY: return "EXOKAY";
      `HL_RESP_SLVERR: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  // Checked accesses
  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  task automatic write(input logic [19:0] address, input logic [31:0] data, input logic [3:0] strobe = 4'hF,
                       input logic [1:0] expected = `HL_RESP_OKAY, input order_t order = ORDER_RANDOM);
    logic [1:0] response;
    write_raw(address, data, strobe, response, order);
    check(response === expected, $sformatf("write 0x%05h = 0x%08h strobe %b answered %s, expected %s", address,
                                           data, strobe, response_name(response), response_name(expected)));
  endtask

  task automatic read(input logic [19:0] address, output logic [31:0] data,
                      input logic [1:0] expected = `HL_RESP_OKAY);
    logic [1:0] response;
    read_raw(address, data, response);
    check(response === expected, $sformatf("read 0x%05h answered %s, expected %s", address,
                                           response_name(response), response_name(expected)));
  endtask

  task automatic read_expect(input logic [19:0] address, input logic [31:0] expected, input string name);
    logic [31:0] data;
    read(address, data);
    check(data === expected, $sformatf("%s (0x%05h) read 0x%08h, expected 0x%08h", name, address, data, expected));
  endtask

  function automatic logic [19:0] channel_address(int channel, logic [5:0] offset);
    return `HL_REG_CHANNEL_BASE + `HL_REG_CHANNEL_STRIDE * 20'(channel) + 20'(offset);
  endfunction

  // Reset for a number of clocks, then release on a clock edge
  task automatic reset_dut(int clocks);
    @(posedge clk);
    rst_n <= 0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1;
  endtask

  task automatic wait_tables_ready();
    while (!(&table_ready)) @(posedge clk);
  endtask
