  // rst_n pulses in mid-traffic

  localparam int PULSE_COUNT = 3;
  localparam int PULSE_READ = 0;
  localparam int PULSE_WRITE = 1;
  localparam int PULSE_BOTH = 2;
  localparam int PULSE_CAL_LIMIT = 1500;
  localparam int PULSE_BINS = 32;
  localparam int PULSE_SHIFT = 12;
  localparam int PULSE_RING_LOG2 = 15;

  // Roles drawn per run
  int                  pulse_cal_channel;
  logic [CHANNELS-1:0] pulse_traffic;
  int                  pulse_banks [2];
  int                  pulse_offsets [CHANNELS];
  logic [31:0]         pulse_masks [16];
  logic [31:0]         pulse_scratch;

  // Outputs of the accesses in the first clock after a pulse
  logic [31:0]         pulse_read_data;
  logic [1:0]          pulse_read_response;
  logic [1:0]          pulse_write_response;

  // Port checks: nothing taken while rst_n is low, and no burst, interrupt or source select after it
  // until the testbench enables them
  bit     pulse_armed = 0;
  bit     pulse_low_before = 0;
  longint pulse_clock = 0;
  longint pulse_read_clock = -1;
  longint pulse_write_clock = -1;
  bit     pulse_address_seen = 0;
  bit     pulse_data_seen = 0;
  bit     pulse_dma_quiet = 0;
  bit     pulse_irq_quiet = 0;
  bit     pulse_select_quiet = 0;
  longint pulse_low_clocks = 0;
  longint pulse_quiet_clocks = 0;

  always @(posedge clk) begin
    if (pulse_armed) begin
      // Outputs launched in a clock that followed an edge with rst_n low
      if (pulse_low_before) begin
        pulse_low_clocks++;
        if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0)
          fail($sformatf("subordinate ready high after an edge with rst_n low (aw %b, w %b, ar %b)",
                         s_axil_awready, s_axil_wready, s_axil_arready));
        if (s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
          fail($sformatf("subordinate response valid after an edge with rst_n low (b %b, r %b)", s_axil_bvalid,
                         s_axil_rvalid));
        if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)
          fail($sformatf("manager awvalid %b, wvalid %b after an edge with rst_n low", m_axi_awvalid,
                         m_axi_wvalid));
        if (irq !== 1'b0) fail("irq high after an edge with rst_n low");
        if (cal_select !== '0) fail($sformatf("cal_select 0x%h after an edge with rst_n low", cal_select));
      end
      if (pulse_dma_quiet || pulse_irq_quiet || pulse_select_quiet) pulse_quiet_clocks++;
      if (pulse_dma_quiet && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0))
        fail($sformatf("manager awvalid %b, wvalid %b after reset, before DMA_CTRL was written", m_axi_awvalid,
                       m_axi_wvalid));
      if (pulse_irq_quiet && irq !== 1'b0) fail("irq high after reset, before IRQ_ENABLE was written");
      if (pulse_select_quiet && cal_select !== '0)
        fail($sformatf("cal_select 0x%h after reset, before a calibration start", cal_select));

      // Clocks from the first edge with rst_n high to the handshakes of the first accesses
      if (!rst_n) begin
        pulse_clock = -1;
        pulse_read_clock = -1;
        pulse_write_clock = -1;
        pulse_address_seen = 0;
        pulse_data_seen = 0;
        pulse_dma_quiet = 1;
        pulse_irq_quiet = 1;
        pulse_select_quiet = 1;
      end else begin
        pulse_clock++;
        if (s_axil_arvalid && s_axil_arready && pulse_read_clock < 0) pulse_read_clock = pulse_clock;
        if (s_axil_awvalid && s_axil_awready) pulse_address_seen = 1;
        if (s_axil_wvalid && s_axil_wready) pulse_data_seen = 1;
        if (pulse_address_seen && pulse_data_seen && pulse_write_clock < 0) pulse_write_clock = pulse_clock;
      end
    end
    pulse_low_before = !rst_n;
  end

  // Traffic on the channels of random traffic only, so the wander edges keep their levels
  task automatic pulse_traffic_on();
    for (int channel = 0; channel < CHANNELS; channel++)
      if (pulse_traffic[channel]) traffic[channel] = TRAFFIC_RANDOM;
  endtask

  task automatic pulse_traffic_off();
    for (int channel = 0; channel < CHANNELS; channel++)
      if (pulse_traffic[channel]) traffic[channel] = TRAFFIC_OFF;
    wait_clocks(8);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (pulse_traffic[channel] && u_line.current_level(channel))
        u_line.add_edge(channel, u_line.edge_time(edge_now() + 2), 0);
    wait_clocks(8);
  endtask

  function automatic int pulse_pick_channel();
    int channel;
    do channel = $urandom % CHANNELS; while (!pulse_traffic[channel]);
    return channel;
  endfunction

  // Settings of every unit, the same in each generation so that a leftover lands where the new results do.
  // rst_n clears the contexts' configuration, so its words are kept here and written again.
  logic [31:0] pulse_context_words [8][10];

  function automatic logic [31:0] pulse_source();
    return 32'(pulse_pick_channel()) | (32'($urandom % 2) << 8);
  endfunction

  function automatic void pulse_draw_settings();
    for (int index = 0; index < 8; index++) begin
      longint window = 4096 * (8 + $urandom % 24) + $urandom % 4096;
      longint offset = longint'($urandom % 2000) - 1000;
      pulse_context_words[index][0] = (index < 7) ? 32'(index) : 32'h1;
      pulse_context_words[index][1] = pulse_source();
      pulse_context_words[index][2] = pulse_source();
      pulse_context_words[index][3] = pulse_source();
      pulse_context_words[index][4] = 32'h0;
      pulse_context_words[index][5] = 32'(1 + $urandom % 3);
      pulse_context_words[index][6] = window[31:0];
      pulse_context_words[index][7] = {16'h0, window[47:32]};
      pulse_context_words[index][8] = offset[31:0];
      pulse_context_words[index][9] = {16'h0, offset[47:32]};
    end
    foreach (pulse_masks[counter]) begin
      logic [15:0] mask = 16'h0;
      int          members = 1 + $urandom % 3;
      for (int member = 0; member < members; member++) mask[pulse_pick_channel()] = 1'b1;
      pulse_masks[counter] = {14'h0, 2'(1 + $urandom % 3), mask};
    end
  endfunction

  task automatic pulse_write_contexts();
    for (int index = 0; index < 8; index++)
      for (int word = 0; word < 10; word++)
        write_register(msr_register(index, 8'(4 + 4 * word)), pulse_context_words[index][word]);
  endtask

  task automatic pulse_open_units(bit clear_coincidences);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h1);
    if (clear_coincidences) write_register(20'h02808, 32'h1);
    write_register(20'h02804, 32'd20000);
    for (int counter = 0; counter < 16; counter++) write_register(20'h02880 + 20'(4 * counter), pulse_masks[counter]);
    write_register(20'h02800, 32'h1);
  endtask

  task automatic pulse_open_banks();
    foreach (pulse_banks[slot]) begin
      int          bank = pulse_banks[slot];
      int          start = (4 * bank + 1 + slot) % CHANNELS;
      logic [15:0] stops = '0;
      while (!pulse_traffic[start]) start = (start + 1) % CHANNELS;
      for (int channel = start + 1; channel < start + 4; channel++)
        if (pulse_traffic[channel % CHANNELS]) stops[channel % CHANNELS] = 1'b1;
      bank_open(bank, start, 0, stops, 1, 1, PULSE_SHIFT, 32'(slot * 2048));
    end
  endtask

  task automatic pulse_wait_banks_clear();
    logic [31:0] status;
    foreach (pulse_banks[slot]) begin
      int polls = 0;
      do begin
        read_register(hst_register(pulse_banks[slot], 8'h10), status);
        if (status[2]) wait_clocks(128);
        polls++;
      end while (status[2] && polls < 200);
      if (status[2]) fail($sformatf("bank %0d still clearing %0d reads after reset", pulse_banks[slot], polls));
    end
  endtask

  task automatic pulse_cal_start(int limit);
    write_register(CAL_CONFIG, cal_config_word(pulse_cal_channel, 1, 1, 0, 14, 8));
    write_register(CAL_SETTLE, 32'd16);
    write_register(CAL_TIME_LIMIT, 32'(limit));
    pulse_select_quiet = 0;
    write_register(CAL_CTRL, 32'h1);
  endtask

  task automatic pulse_cal_read();
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(CAL_STATUS, status);
      if (status[0]) wait_clocks(64);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("calibration unit still busy after its time limit");
    note("CAL_READ");
    cal_log_status("pulse");
  endtask

  // Reads of the reset values: the checker compares them with the register tables
  task automatic pulse_read_block(logic [19:0] addresses [$], input logic [1:0] expected = `HL_RESP_OKAY);
    logic [31:0] data;
    foreach (addresses[index]) read_register(addresses[index], data, expected);
  endtask

  task automatic pulse_read_globals();
    logic [19:0] addresses [$];
    logic [19:0] full [2];
    addresses = '{`HL_REG_BUILD_ID, `HL_REG_SCRATCH, `HL_REG_STATUS, `HL_REG_IRQ_STATUS, `HL_REG_IRQ_ENABLE,
                  `HL_REG_COARSE_LO, `HL_REG_COARSE_HI, `HL_REG_LOAD_LO, `HL_REG_LOAD_HI, `HL_REG_EPOCH,
                  `HL_REG_CAL_SELECT, `HL_REG_ERROR, `HL_REG_DMA_CTRL, `HL_REG_DMA_STATUS, `HL_REG_RING_BASE_LO,
                  `HL_REG_RING_BASE_HI, `HL_REG_RING_SIZE, `HL_REG_RING_HEAD, `HL_REG_RING_TAIL,
                  `HL_REG_IRQ_THRESHOLD, `HL_REG_IRQ_TIMER, `HL_REG_FLUSH_TIMEOUT, `HL_REG_DMA_ERROR_LO,
                  `HL_REG_DMA_ERROR_HI, `HL_REG_STREAM_CTRL, `HL_REG_TABLE_SELECT};
    for (int channel = 0; channel < CHANNELS; channel++) begin
      addresses.push_back(channel_register(channel, `HL_CH_STATUS));
      addresses.push_back(channel_register(channel, `HL_CH_ACCEPTED_LO));
    end
    full[0] = channel_register(pulse_cal_channel, 6'h00);
    full[1] = channel_register(pulse_pick_channel(), 6'h00);
    foreach (full[slot])
      for (int offset = 0; offset < 'h40; offset += 4) addresses.push_back(full[slot] + 20'(offset));
    pulse_read_block(addresses);
  endtask

  task automatic pulse_read_calibration();
    logic [19:0] addresses [$];
    for (int address = 'h00804; address <= 'h0083C; address += 4) addresses.push_back(20'(address));
    addresses.push_back(CAL_PROPOSED + 20'(4 * pulse_cal_channel));
    pulse_read_block(addresses);
  endtask

  task automatic pulse_read_wander();
    logic [19:0] addresses [$];
    for (int offset = 'h00; offset <= 'h74; offset += 4) addresses.push_back(wnd_register(8'(offset)));
    pulse_read_block(addresses);
  endtask

  task automatic pulse_read_units();
    logic [19:0] addresses [$];
    logic [31:0] data;
    int          full = $urandom % 8;
    for (int index = 0; index < 8; index++) begin
      addresses.push_back(msr_register(index, CTX_STATUS));
      addresses.push_back(msr_register(index, 8'h34));
    end
    for (int offset = 'h04; offset <= 'h88; offset += 4)
      if (offset != 'h2C) addresses.push_back(msr_register(full, 8'(offset)));
    foreach (pulse_banks[slot])
      for (int offset = 'h00; offset <= 'h54; offset += 4)
        if (offset != 'h0C && offset != 'h14) addresses.push_back(hst_register(pulse_banks[slot], 8'(offset)));
    for (int address = 'h02800; address <= 'h02824; address += 4)
      if (address != 'h02808) addresses.push_back(20'(address));
    for (int counter = 0; counter < 16; counter++) begin
      addresses.push_back(20'h02880 + 20'(4 * counter));
      addresses.push_back(20'h02900 + 20'(8 * counter));
      addresses.push_back(20'h02904 + 20'(8 * counter));
    end
    pulse_read_block(addresses);

    // Bins of a clearing bank answer SLVERR with data 0
    foreach (pulse_banks[slot])
      for (int step = 0; step < 4; step++) begin
        read_register(bin_register(pulse_banks[slot], $urandom % 32), data, `HL_RESP_SLVERR);
        if (data != 0) fail($sformatf("bin of clearing bank %0d read 0x%08h", pulse_banks[slot], data));
      end
  endtask

  // A read and a write of every unit and block for the first clock, drawn per pulse
  function automatic logic [19:0] pulse_first_read_address();
    int channel = pulse_pick_channel();
    case ($urandom % 16)
      0: return channel_register(channel, `HL_CH_ACCEPTED_LO);
      1: return channel_register(channel, `HL_CH_ACCEPTED_HI);
      2: return channel_register(channel, `HL_CH_STATUS);
      3: return `HL_REG_RING_HEAD;
      4: return `HL_REG_IRQ_STATUS;
      5: return `HL_REG_SCRATCH;
      6: return `HL_REG_COARSE_HI;
      7: return `HL_REG_DMA_STATUS;
      8: return msr_register($urandom % 8, 8'h34);
      9: return msr_register($urandom % 8, CTX_STATUS);
      10: return 20'h02900 + 20'(8 * ($urandom % 16));
      11: return hst_register(pulse_banks[$urandom % 2], 8'h28);
      12: return wnd_register(8'h20);
      13: return wnd_register(WND_STATUS);
      14: return CAL_LINE_COUNT0 + 20'(4 * ($urandom % 4));
      default: return `HL_REG_LOAD_LO;
    endcase
  endfunction

  // Each write target is a setting that the run after the pulse uses, written with the value it uses
  task automatic pulse_first_write(output logic [19:0] address, output logic [31:0] data);
    int channel = pulse_pick_channel();
    int index = $urandom % 8;
    case ($urandom % 8)
      0: begin
        address = `HL_REG_SCRATCH;
        data = $urandom;
      end
      1: begin
        address = CAL_CONFIG;
        data = cal_config_word(pulse_cal_channel, 1, 1, 0, 14, 8);
      end
      2: begin
        address = wnd_register(WND_TAU0);
        data = 32'h100;
      end
      3: begin
        address = wnd_register(WND_PERIOD);
        data = 32'(3000 * 4096 + 77);
      end
      4: begin
        address = 20'h02804;
        data = 32'd20000;
      end
      5: begin
        address = msr_register(index, CTX_WINDOW_LO);
        data = pulse_context_words[index][(CTX_WINDOW_LO - 4) / 4];
      end
      6: begin
        address = channel_register(channel, `HL_CH_OFFSET);
        data = 32'(pulse_offsets[channel]) & 32'hFFFF;
      end
      default: begin
        address = `HL_REG_IRQ_ENABLE;
        data = 32'h1FF;
      end
    endcase
  endtask

  task automatic pulse_accesses(int access, logic [19:0] read_address, logic [19:0] write_address,
                                logic [31:0] write_data);
    case (access)
      PULSE_READ: u_host.read_raw(read_address, pulse_read_data, pulse_read_response);
      PULSE_WRITE: u_host.write_raw(write_address, write_data, 4'hF, pulse_write_response);
      default: begin
        fork
          u_host.read_beside(read_address, pulse_read_data, pulse_read_response);
          u_host.write_raw(write_address, write_data, 4'hF, pulse_write_response);
        join
      end
    endcase
  endtask

  // Pull rst_n low for length clocks. The first accesses are presented in the first clock after it,
  // or with both valids raised early clocks before it ends.
  task automatic pulse_rst_n(int number, int length, int access);
    logic [19:0] read_address = pulse_first_read_address();
    logic [19:0] write_address;
    logic [31:0] write_data;
    int          early = (access == PULSE_BOTH) ? 1 + $urandom % (length - 1) : 0;
    longint      origin;
    string       what;
    pulse_first_write(write_address, write_data);
    if (write_address == `HL_REG_SCRATCH && write_data == pulse_scratch) write_data = ~write_data;
    if (access == PULSE_BOTH && read_address == write_address) read_address = `HL_REG_RING_HEAD;
    u_host.random_delays = 0;
    @(negedge clk);
    rst_n = 0;
    note("RESET");
    note($sformatf("PULSE %0d %0d %0d", number, length, access));
    note("RESET_READS");
    fork
      begin
        repeat (length - early) @(negedge clk);
        pulse_accesses(access, read_address, write_address, write_data);
      end
      begin
        repeat (length) @(negedge clk);
        rst_n = 1;
        origin = edge_now() + 1;
        $fdisplay(log_file, "X %0d ORIGIN", origin);
      end
    join
    count_offset = -origin;
    if (access != PULSE_READ && write_address == `HL_REG_IRQ_ENABLE) pulse_irq_quiet = 0;
    what = $sformatf("reset-pulse: pulse %0d of %0d clock%s at edge %0d:", number, length, length == 1 ? "" : "s",
                     origin - length);
    if (access != PULSE_WRITE)
      $display("%s read of 0x%05h %s, taken in clock %0d after it, 0x%08h (%0d)", what, read_address,
               early > 0 ? $sformatf("raised %0d clocks before rst_n rose", early) : "in the first clock",
               pulse_read_clock, pulse_read_data, pulse_read_response);
    if (access != PULSE_READ)
      $display("%s write of 0x%05h = 0x%08h %s, taken in clock %0d after it (%0d)", what, write_address, write_data,
               early > 0 ? $sformatf("raised %0d clocks before rst_n rose", early) : "in the first clock",
               pulse_write_clock, pulse_write_response);
    note($sformatf("FIRST %0d %0d %0d", access, pulse_read_clock, pulse_write_clock));
    if (access != PULSE_WRITE && pulse_read_clock < 0) fail("the first read was not taken");
    if (access != PULSE_READ && pulse_write_clock < 0) fail("the first write was not taken");
  endtask

  // Mid-traffic: every unit running, then the pulse a little after a wander tick, while the engine
  // works on the window that tick closed. The wander edges stop with that window, so none is left
  // on the lines for the next run.
  task automatic pulse_mid_traffic(int number, int length, int access);
    longint      first = edge_now();
    longint      target;
    int          window;
    logic [31:0] data;
    logic [63:0] load = {$urandom, $urandom};
    $display("reset-pulse: every unit in mid-traffic from edge %0d", first);
    pulse_traffic_on();
    pulse_open_units(0);
    pulse_open_banks();
    pulse_cal_start(0);
    write_register(`HL_REG_SCRATCH, pulse_scratch);
    write_register(`HL_REG_LOAD_LO, load[31:0]);
    write_register(`HL_REG_LOAD_HI, load[63:32]);
    write_register(`HL_REG_TABLE_SELECT, 32'h0000_5A25);
    write_register(`HL_REG_IRQ_THRESHOLD, 32'd32);
    write_register(`HL_REG_IRQ_TIMER, 32'd300);
    write_register(`HL_REG_CAL_SELECT, 32'h1 << pulse_cal_channel);

    // The first tick at least 300 clocks away whose window before it has its edges
    window = wnd_next;
    while (wnd_tick(window) < edge_now() + 300) window++;
    wnd_windows = window;
    target = wnd_tick(window) + 40 + $urandom % 600;
    while (edge_now() < target - 200) @(negedge clk);
    consumer_pause();
    read_register(`HL_REG_COARSE_LO, data);
    read_register(hst_register(pulse_banks[0], 8'h18), data);
    while (edge_now() < target) @(negedge clk);
    read_register(wnd_register(WND_STATUS), data);
    $display("reset-pulse: WND_STATUS 0x%08h %0d clocks after tick %0d, %0d bursts outstanding at edge %0d", data,
             edge_now() - wnd_tick(window), window, u_memory.outstanding, edge_now());
    if (data[0] != 1'b1) fail($sformatf("the wander run is not running before pulse %0d", number));
    if (u_memory.outstanding == 0) fail($sformatf("no burst outstanding before pulse %0d", number));
    wnd_drive_on = 0;
    segment($sformatf("before_%0d", number), first, edge_now(), "prefix", ring_epoch, ring_epoch);
    pulse_rst_n(number, length, access);
    pulse_traffic_all_off();
  endtask

  // Stop the driven edges: after a pulse the channels restart from quiet lines
  task automatic pulse_traffic_all_off();
    for (int channel = 0; channel < CHANNELS; channel++) traffic[channel] = TRAFFIC_OFF;
  endtask

  // Snapshot of the wander results, read for n = 1 and 2 and for a selection above 9
  task automatic pulse_wander_snapshot();
    logic [31:0] status;
    logic [31:0] data;
    int          polls = 0;
    int          selects [3] = '{0, 1, 10};
    write_register(wnd_register(WND_SNAPSHOT), 32'h1);
    do begin
      wait_clocks(64);
      read_register(wnd_register(WND_STATUS), status);
      polls++;
    end while (status[1] && polls < 200);
    if (status[1]) fail("wander snapshot still busy after 200 polls");
    for (int offset = 'h20; offset <= 'h4C; offset += 4) read_register(wnd_register(8'(offset)), data);
    foreach (selects[index]) begin
      write_register(wnd_register(WND_SELECT), 32'(selects[index]));
      for (int offset = 'h50; offset <= 'h74; offset += 4) read_register(wnd_register(8'(offset)), data);
    end
    write_register(wnd_register(WND_SELECT), 32'h0);
  endtask

  // Counters into the log as log_counters does. The wander channels keep their edges, so each is read
  // only when none of its edges falls in the clocks around the read.
  function automatic bit pulse_edge_near(int channel, int clocks);
    real now = u_line.sample_time(u_line.sample);
    foreach (u_line.input_edges[channel][index])
      if (u_line.input_edges[channel][index].time_ps >= now - PERIOD &&
          u_line.input_edges[channel][index].time_ps < now + clocks * PERIOD)
        return 1;
    return 0;
  endfunction

  task automatic pulse_log_counters(string segment);
    logic [47:0] value;
    logic [31:0] data;
    string       names [5] = '{"ACCEPTED", "FILTERED", "LOST", "MISS", "MISSING"};
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (channel == wnd_tested || channel == wnd_reference) begin
        while (pulse_edge_near(channel, 120)) wait_clocks(16);
        wait_clocks(30);
      end
      for (int counter = 0; counter < 5; counter++) begin
        u_host.read_wide(channel_register(channel, 6'(`HL_CH_ACCEPTED_LO + 8 * counter)), value);
        $fdisplay(log_file, "C %0d %s %0d %s %0d", edge_now(), segment, channel, names[counter], value);
      end
    end
    read_register(`HL_REG_EPOCH, data);
    $fdisplay(log_file, "G %0d EPOCH %0d", edge_now(), data);
    read_register(`HL_REG_ERROR, data);
    $fdisplay(log_file, "G %0d ERROR %0d", edge_now(), data);
  endtask

  // One generation from rst_n: reset values, then fresh traffic on every unit checked against the model
  task automatic pulse_fresh(int generation, int windows);
    longint      first;
    longint      drain_start;
    longint      start;
    longint      ready_edge;
    logic [31:0] data;
    logic [63:0] load;

    // Reset values, with the calibration run started while its histograms clear
    u_host.random_delays = 0;
    pulse_read_calibration();
    pulse_cal_start(PULSE_CAL_LIMIT);
    pulse_read_globals();
    pulse_read_wander();
    note("RESET_READS_END");

    // Tables, ring, offsets and channels
    wait_tables_ready();
    ready_edge = edge_now();
    if (generation > 0) ring_epoch++;
    pulse_irq_quiet = 0;
    pulse_dma_quiet = 0;
    configure_ring(ring_base, PULSE_RING_LOG2);
    if (generation == 0) begin
      // A count with a high word, so the counter snapshots hold one before the first pulse
      load = (64'd1 << 40) + 64'($urandom % 100000);
      write_register(`HL_REG_LOAD_LO, load[31:0]);
      write_register(`HL_REG_LOAD_HI, load[63:32]);
      write_register(`HL_REG_LOAD, 32'h1);
      expect_register(`HL_REG_ERROR, 32'h2, 32'h0, "ERROR.LOAD after a load while idle");
      count_offset = longint'(load) - load_edge - 4;
    end
    set_offsets(pulse_offsets);
    for (int channel = 0; channel < CHANNELS; channel++)
      write_register(channel_register(channel, `HL_CH_CTRL), channel == pulse_cal_channel ? 32'h0C : 32'h0F);
    write_register(`HL_REG_APPLY, 32'h1);
    first = edge_now();
    clear_irq();
    consumed = 0;
    consumer_resume();

    // Wander run from the minimum tau0, its windows driven until the next pulse
    write_register(wnd_register(WND_TAU0), 32'h100);
    write_register(wnd_register(WND_PERIOD), 32'(3000 * 4096 + 77));
    foreach (wnd_kind[window]) wnd_kind[window] = WND_VALID;
    wnd_run(WND_WINDOWS_MAX, start);

    // Results and settings of the other units before they start
    note("RESET_READS");
    pulse_read_units();
    note("RESET_READS_END");
    $display("reset-pulse: generation %0d: tables ready at edge %0d, reset values read by edge %0d", generation,
             ready_edge, edge_now());
    u_host.random_delays = 1;

    // Fresh traffic into contexts, coincidence counters and, once their clear ends, the banks
    pulse_write_contexts();
    pulse_open_units(0);
    interval_min = 3.0;
    interval_max = 16.0;
    pulse_traffic_on();
    pulse_wait_banks_clear();
    pulse_open_banks();
    wait_clocks(1000 + $urandom % 400);
    pulse_traffic_off();
    wait_clocks(64);

    // Results against the model
    u_host.random_delays = 0;
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
    foreach (pulse_banks[slot]) bank_close(pulse_banks[slot]);
    foreach (pulse_banks[slot]) bank_wait_idle(pulse_banks[slot]);
    foreach (pulse_banks[slot]) bank_read(pulse_banks[slot], 0, PULSE_BINS - 1);
    coincidence_close_read();
    pulse_cal_read();

    // Wander snapshot once the run's windows have closed
    wnd_wait_until(wnd_tick(windows) + 300);
    pulse_wander_snapshot();

    // Stream and channel counters
    drain_start = edge_now();
    drain(800);
    pulse_log_counters($sformatf("fresh_%0d", generation));
    segment($sformatf("fresh_%0d", generation), first, drain_start, "exact", ring_epoch, ring_epoch);
    u_host.random_delays = 1;
  endtask

  task automatic test_reset_pulse();
    int lengths [PULSE_COUNT];
    int accesses [PULSE_COUNT];
    if (HAS_HST == 0 || HAS_WND == 0) fail("the reset-pulse test runs on the build with every unit");

    // Channels: one on the calibration source, two for the wander run, random traffic on the rest
    wnd_tested = 3 + $urandom % 4;
    wnd_reference = 9 + $urandom % 4;
    pulse_cal_channel = 13 + $urandom % 3;
    for (int channel = 0; channel < CHANNELS; channel++)
      pulse_traffic[channel] = channel != wnd_tested && channel != wnd_reference && channel != pulse_cal_channel;
    pulse_banks[0] = 0;
    pulse_banks[1] = 1 + $urandom % 3;
    foreach (pulse_offsets[channel]) pulse_offsets[channel] = int'($urandom % 6001) - 3000;
    pulse_scratch = $urandom | 32'h1;

    // One pulse of each length in an order drawn per run. The long one raises both valids during
    // it, and the one- and two-clock pulses take the read and the write in turns with the seed.
    lengths[0] = 1;
    lengths[1] = 2;
    lengths[2] = 3 + $urandom % 10;
    accesses[0] = (seed % 2) ? PULSE_READ : PULSE_WRITE;
    accesses[1] = (seed % 2) ? PULSE_WRITE : PULSE_READ;
    accesses[2] = PULSE_BOTH;
    for (int step = PULSE_COUNT - 1; step > 0; step--) begin
      int other = $urandom % (step + 1);
      int length = lengths[step];
      int access = accesses[step];
      lengths[step] = lengths[other];
      accesses[step] = accesses[other];
      lengths[other] = length;
      accesses[other] = access;
    end
    $display("reset-pulse: pulses of %0d, %0d and %0d clocks, calibration on channel %0d, wander on %0d and %0d, %s",
             lengths[0], lengths[1], lengths[2], pulse_cal_channel, wnd_tested, wnd_reference,
             $sformatf("banks %0d and %0d", pulse_banks[0], pulse_banks[1]));

    poll_min = 16;
    poll_max = 64;
    u_line.set_cal_rate(0.6, 1.6);
    u_memory.awready_percent = 70;
    u_memory.wready_percent = 80;
    pulse_armed = 1;
    pulse_draw_settings();
    reset_block();
    note("RESET_READS");
    pulse_fresh(0, 1);
    for (int number = 1; number <= PULSE_COUNT; number++) begin
      pulse_mid_traffic(number, lengths[number - 1], accesses[number - 1]);
      pulse_fresh(number, number == PULSE_COUNT ? 3 : 1);
    end
    consumer_pause();
    $display("reset-pulse: %0d clocks checked after edges with rst_n low, %0d clocks before the units were enabled",
             pulse_low_clocks, pulse_quiet_clocks);
  endtask

  task automatic run_reset_pulse_test(string name, output bit found);
    found = 1;
    case (name)
      "reset-pulse": test_reset_pulse();
      default: found = 0;
    endcase
  endtask
