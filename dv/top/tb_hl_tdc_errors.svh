  // Error, reset and stop tests

  localparam int ERRORS_CAL_BUSY = 0;
  localparam int ERRORS_CAL_OFFSET = 2;
  localparam int ERRORS_CAL_TIMEOUT = 3;
  localparam int ERRORS_CAL_CLEARING = 4;
  // CAL_STATUS after a calibration or table soft reset that came while BUSY was set
  localparam logic [31:0] ERRORS_CAL_STOPPED_STATUS = 32'h0000_0040;

  // Handshakes seen at both buses, numbered like the delay line
  longint errors_write_response_edge = -1;
  longint errors_read_response_edge = -1;
  longint errors_memory_error_edge = -1;
  logic [1:0] errors_memory_error_code = 2'b00;
  longint errors_burst_rises = 0;
  longint errors_rises_after_error = 0;
  logic   errors_awvalid_before = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      errors_awvalid_before = 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) errors_write_response_edge = edge_now();
      if (s_axil_rvalid && s_axil_rready) errors_read_response_edge = edge_now();
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp != `HL_RESP_OKAY) begin
        errors_memory_error_edge = edge_now();
        errors_memory_error_code = m_axi_bresp;
      end
      if (m_axi_awvalid && !errors_awvalid_before) begin
        errors_burst_rises++;
        if (errors_memory_error_edge >= 0 && edge_now() > errors_memory_error_edge + 1) errors_rises_after_error++;
      end
      errors_awvalid_before = m_axi_awvalid;
    end
  end

  // A read on the read channel while the request server waits on a write
  task automatic errors_read_beside(logic [19:0] address, output logic [31:0] data, output logic [1:0] response,
                                    output longint answered);
    u_host.read_beside(address, data, response);
    answered = errors_read_response_edge;
  endtask

  // Write a soft reset and read one register while it runs; the read must wait for the reset
  task automatic errors_reset_with_read(int bit_index, logic [19:0] address, int delay, output logic [31:0] data,
                                        output logic [1:0] response, output longint read_answered,
                                        output longint reset_answered, output longint reset_taken);
    longint written = -1;
    u_host.random_delays = 0;
    note($sformatf("SOFT %0d", bit_index));
    fork
      begin
        write_register(`HL_REG_SOFT_RESET, 32'h1 << bit_index);
        reset_answered = errors_write_response_edge;
      end
      begin
        while (!(s_axil_wvalid && s_axil_wready)) @(posedge clk);
        written = edge_now();
        wait_clocks(delay);
        errors_read_beside(address, data, response, read_answered);
      end
    join
    note("SOFT_END");
    reset_taken = written;
  endtask

  // Every address the specification leaves unmapped or gives to an absent block, one per kind
  function automatic void errors_unmapped(ref logic [19:0] addresses [$]);
    addresses = '{20'h0001C, 20'h00074, 20'h00078, 20'h0007C, 20'h00094, 20'h000A0, 20'h000FC,
                  20'h00900, 20'h00FFC, 20'h01800, 20'h01FFC, 20'h03100, 20'h03FFC, 20'h3FFFC, 20'h80000,
                  20'hC1234, 20'hFFFFC,
                  20'h00880, 20'h008FC,
                  20'h0102C, 20'h0108C, 20'h010FC, 20'h0172C, 20'h017FC,
                  20'h02014, 20'h02058, 20'h020FC, 20'h02314, 20'h02400, 20'h025A0, 20'h027FC,
                  20'h02828, 20'h0287C, 20'h028C0, 20'h028FC, 20'h02980, 20'h02FFC,
                  20'h03078, 20'h030FC};
    if (CHANNELS < 16)
      for (int channel = CHANNELS; channel < 16; channel++) addresses.push_back(channel_register(channel, 6'h00));
    addresses.push_back(channel_register(16, 6'h00));
    addresses.push_back(channel_register(23, 6'h3C));
  endfunction

  // Register map errors, byte strobes, read-only writes and unit port conflicts
  task automatic test_errors_reg();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] data;
    logic [31:0] earlier;
    logic [31:0] other;
    logic [1:0]  response;
    longint      read_answered;
    longint      reset_answered;
    longint      reset_taken;
    logic [19:0] addresses [$];
    logic [19:0] read_only [$];
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    bring_up(14, '1, offsets);
    first = edge_now();
    interval_min = 10.0;
    interval_max = 40.0;
    traffic_all(TRAFFIC_RANDOM);
    for (int bank = 0; bank < ANALYSIS_BANKS; bank++) bank_wait_idle(bank);

    // Unmapped addresses answer SLVERR and their writes change nothing
    $display("errors-reg: unmapped and absent addresses at edge %0d", edge_now());
    write_register(`HL_REG_SCRATCH, 32'hA5A5_0001);
    write_register(`HL_REG_IRQ_ENABLE, 32'h0);
    clear_irq();
    errors_unmapped(addresses);
    foreach (addresses[index]) begin
      write_register(addresses[index], 32'hFFFF_FFFF, `HL_RESP_SLVERR);
      read_register(addresses[index], data, `HL_RESP_SLVERR);
    end
    expect_register(`HL_REG_SCRATCH, '1, 32'hA5A5_0001, "SCRATCH after writes to unmapped addresses");
    expect_register(`HL_REG_IRQ_STATUS, 32'h0000_0130, 32'h0, "IRQ_STATUS after writes to unmapped addresses");
    expect_register(`HL_REG_STATUS, 32'h7, 32'h0, "STATUS after writes to unmapped addresses");
    expect_register(`HL_REG_WND_BASE + 20'h00, '1, 32'h0, "WND_CTRL after writes to unmapped addresses");
    expect_register(`HL_REG_HST_BASE + 20'h00, '1, 32'h0, "HB_CTRL after writes to unmapped addresses");

    // Random reads over the whole space, each answer checked against the map by the checker
    note("SWEEP");
    for (int step = 0; step < 300; step++) begin
      logic [19:0] address = 20'($urandom) & 20'hFFFFC;
      case (step % 6)
        0: address = 20'h00000 | (address & 20'h000FC);
        1: address = 20'h00100 | (address & 20'h007FC);
        2: address = 20'h00800 | (address & 20'h007FC);
        3: address = 20'h01000 | (address & 20'h01FFC);
        4: address = 20'h02000 | (address & 20'h01FFC);
        default: ;
      endcase
      u_host.read_raw(address, data, response);
      if (address >= 20'h40000 && address < 20'h80000 && response == `HL_RESP_OKAY && data != 0)
        fail($sformatf("bin 0x%05h of an unused bank reads 0x%08h", address, data));
    end
    note("SWEEP_END");

    // Every word of the register block, a channel, each unit block and the first bins, read once; every
    // read-write global and channel register written back with its own value
    $display("errors-reg: every register word at edge %0d", edge_now());
    for (int address = 'h000; address < 'h100; address += 4) begin
      u_host.read_raw(20'(address), data, response);
      if (response == `HL_RESP_OKAY && address inside {'h004, 'h018, 'h028, 'h02C, 'h038, 'h040, 'h048, 'h04C, 'h050,
                                                       'h05C, 'h060, 'h064, 'h080})
        write_register(20'(address), address == 'h040 ? (data & 32'h1) : data);
    end
    for (int address = 0; address < 'h40; address += 4) begin
      u_host.read_raw(channel_register(CHANNELS - 1, 6'(address)), data, response);
      if (address < 'h10) write_register(channel_register(CHANNELS - 1, 6'(address)), data);
    end
    for (int address = 'h00800; address < 'h00900; address += 4) u_host.read_raw(20'(address), data, response);
    for (int address = 0; address < 'h100; address += 4) begin
      u_host.read_raw(msr_register(6, 8'(address)), data, response);
      u_host.read_raw(hst_register(3, 8'(address)), data, response);
      u_host.read_raw(`HL_REG_WND_BASE + 20'(address), data, response);
    end
    for (int address = 'h02800; address < 'h02A00; address += 4) u_host.read_raw(20'(address), data, response);
    for (int bank = 0; bank < ANALYSIS_BANKS; bank++)
      for (int index = 0; index < 4; index++) u_host.read_raw(bin_register(bank, index), data, response);

    // Writes to read-only registers are ignored with OKAY
    $display("errors-reg: read-only registers at edge %0d", edge_now());
    read_only = '{`HL_REG_BUILD_ID, `HL_REG_EPOCH, `HL_REG_DMA_ERROR_LO, `HL_REG_DMA_ERROR_HI, `HL_REG_TABLE_STATUS,
                  CAL_STATUS, CAL_LINE_COUNT0, CAL_RUN_COUNT, CAL_OFFSET_MASK, CAL_PROPOSED + 20'h3C,
                  msr_register(3, CTX_STATUS), msr_register(3, 8'h34), msr_register(5, 8'h44), msr_register(7, 8'h88),
                  hst_register(1, 8'h10), hst_register(1, 8'h28), hst_register(2, 8'h50), 20'h0280C, 20'h02820,
                  20'h02978, `HL_REG_WND_BASE + 20'h10, `HL_REG_WND_BASE + 20'h20, `HL_REG_WND_BASE + 20'h50,
                  `HL_REG_WND_BASE + 20'h74};
    foreach (read_only[index]) begin
      read_register(read_only[index], earlier);
      write_register(read_only[index], ~earlier);
      read_register(read_only[index], data);
      if (data != earlier)
        fail($sformatf("read-only 0x%05h reads 0x%08h after a write, 0x%08h before", read_only[index], data, earlier));
    end
    for (int channel = 0; channel < CHANNELS; channel += 5) begin
      write_register(channel_register(channel, `HL_CH_STATUS), 32'hFFFF_FFFF);
      write_register(channel_register(channel, `HL_CH_ACCEPTED_LO), 32'h0);
      write_register(channel_register(channel, `HL_CH_MISS_LO), 32'hFFFF_FFFF);
      write_register(channel_register(channel, `HL_CH_MISS_HI), 32'hFFFF_FFFF);
    end
    expect_register(channel_register(5, `HL_CH_MISS_LO), '1, 32'h0, "CH_MISS_LO after writes to it");
    expect_register(channel_register(5, `HL_CH_MISS_HI), '1, 32'h0, "CH_MISS_HI after writes to it");

    // Byte strobes, in the register block and in every unit
    $display("errors-reg: byte strobes at edge %0d", edge_now());
    write_register(`HL_REG_SCRATCH, 32'h1122_3344);
    u_host.write(`HL_REG_SCRATCH, 32'hAABB_CCDD, `HL_RESP_OKAY, 4'h5);
    expect_register(`HL_REG_SCRATCH, '1, 32'h11BB_33DD, "SCRATCH after strobes 0101");
    u_host.write(`HL_REG_SCRATCH, 32'h0000_0000, `HL_RESP_OKAY, 4'h0);
    expect_register(`HL_REG_SCRATCH, '1, 32'h11BB_33DD, "SCRATCH after a write without strobes");
    write_register(CAL_TIME_LIMIT, 32'h0102_0304);
    u_host.write(CAL_TIME_LIMIT, 32'hF0E0_D0C0, `HL_RESP_OKAY, 4'h6);
    expect_register(CAL_TIME_LIMIT, '1, 32'h01E0_D004, "CAL_TIME_LIMIT after strobes 0110");
    write_register(CAL_TIME_LIMIT, 32'h0);
    write_register(msr_register(5, CTX_WINDOW_LO), 32'h0102_0304);
    u_host.write(msr_register(5, CTX_WINDOW_LO), 32'hF0E0_D0C0, `HL_RESP_OKAY, 4'h9);
    expect_register(msr_register(5, CTX_WINDOW_LO), '1, 32'hF002_03C0, "CTX_WINDOW_LO after strobes 1001");
    write_register(hst_register(3, 8'h08), 32'h0102_0304);
    u_host.write(hst_register(3, 8'h08), 32'hF0E0_D0C0, `HL_RESP_OKAY, 4'hA);
    expect_register(hst_register(3, 8'h08), '1, 32'hF002_D004, "HB_OFFSET after strobes 1010");
    write_register(hst_register(3, 8'h08), 32'h0);
    write_register(`HL_REG_WND_BASE + 20'h08, 32'h0102_0304);
    u_host.write(`HL_REG_WND_BASE + 20'h08, 32'hF0E0_D0C0, `HL_RESP_OKAY, 4'h3);
    expect_register(`HL_REG_WND_BASE + 20'h08, '1, 32'h0102_D0C0, "WND_PERIOD after strobes 0011");
    u_host.write(`HL_REG_WND_BASE + 20'h00, 32'hFFFF_FFFF, `HL_RESP_OKAY, 4'hE);
    expect_register(`HL_REG_WND_BASE + 20'h00, 32'h0001_F1F1, 32'h0001_F100, "WND_CTRL after strobes 1110");
    write_register(`HL_REG_WND_BASE + 20'h00, 32'h0);
    write_register(`HL_REG_WND_BASE + 20'h04, 32'h0001_2345);
    u_host.write(`HL_REG_WND_BASE + 20'h04, 32'h0600_0000, `HL_RESP_OKAY, 4'h8);
    expect_register(`HL_REG_WND_BASE + 20'h04, 32'h07FF_FFFF, 32'h0601_2345, "WND_TAU0 after strobes 1000");
    u_host.write(`HL_REG_WND_BASE + 20'h04, 32'h0000_0000, `HL_RESP_OKAY, 4'h7);
    expect_register(`HL_REG_WND_BASE + 20'h04, 32'h07FF_FFFF, 32'h0600_2000, "WND_TAU0 after a COUNT of 0");
    u_host.write(`HL_REG_WND_BASE + 20'h1C, 32'hFFFF_FF0B, `HL_RESP_OKAY, 4'h1);
    expect_register(`HL_REG_WND_BASE + 20'h1C, 32'h0000_000F, 32'h0000_000B, "WND_SELECT after strobes 0001");
    expect_register(`HL_REG_WND_BASE + 20'h50, '1, 32'h0, "WND_N with WND_SELECT at 11");
    write_register(`HL_REG_WND_BASE + 20'h1C, 32'h0);

    // Bins: writes and reads of a running bank answer SLVERR with data 0
    write_register(bin_register(0, 5), 32'h1234, `HL_RESP_SLVERR);
    write_register(bin_register(3, 16383), 32'h1234, `HL_RESP_SLVERR);
    read_register(bin_register(0, 5), data);
    if (data != 0) fail($sformatf("bin 5 of bank 0 reads 0x%08h after a write", data));
    bank_open(0, 0, 0, 16'h0002, 1, 1, 4, 0);
    read_register(bin_register(0, 5), data, `HL_RESP_SLVERR);
    if (data != 0) fail($sformatf("bin read of a running bank returned 0x%08h", data));
    bank_close(0);
    bank_wait_idle(0);

    // A write and a read meet on the unit port, on different and on the same registers
    $display("errors-reg: unit accesses at once at edge %0d", edge_now());
    for (int channel = 4; channel < CHANNELS; channel++) traffic[channel] = TRAFFIC_OFF;
    consumer_pause();
    u_host.random_delays = 0;
    write_register(CAL_SETTLE, 32'd40);
    for (int step = 0; step < 12; step++) begin
      logic [19:0] write_address;
      logic [19:0] read_address;
      logic [31:0] value = 32'($urandom) & 32'h00FF_FFFF;
      logic [31:0] old_value;
      logic [31:0] read_value;
      logic [31:0] read_expected;
      bit          same = (step % 3 == 2);
      case (step % 4)
        0: write_address = msr_register(step % 8, CTX_PERIODS);
        1: write_address = `HL_REG_WND_BASE + 20'h08;
        2: write_address = hst_register(2, 8'h08);
        default: write_address = CAL_TIME_LIMIT;
      endcase
      read_address = same ? write_address : CAL_SETTLE;
      read_register(write_address, old_value);
      read_expected = same ? old_value : 32'd40;
      fork
        write_register(write_address, value);
        begin
          wait_clocks(step % 4);
          errors_read_beside(read_address, read_value, response, read_answered);
        end
      join
      if (response != `HL_RESP_OKAY) fail($sformatf("read 0x%05h beside a unit write answered %0d", read_address,
                                                    response));
      if (read_value != read_expected && !(same && read_value == value))
        fail($sformatf("read 0x%05h beside a write of 0x%05h returned 0x%08h, expected 0x%08h", read_address,
                       write_address, read_value, read_expected));
      expect_register(write_address, '1, value, "unit register after a write beside a read");
    end
    write_register(CAL_TIME_LIMIT, 32'h0);

    // A read beside a refused write and a refused read beside a write
    fork
      write_register(20'h0102C, 32'h1, `HL_RESP_SLVERR);
      begin
        errors_read_beside(msr_register(1, CTX_PERIODS), other, response, read_answered);
        if (response != `HL_RESP_OKAY) fail("read beside a refused unit write answered an error");
      end
    join
    fork
      write_register(msr_register(2, CTX_PERIODS), 32'h77);
      begin
        errors_read_beside(20'h0108C, data, response, read_answered);
        if (response != `HL_RESP_SLVERR) fail("unmapped unit read beside a write answered OKAY");
      end
    join
    expect_register(msr_register(2, CTX_PERIODS), '1, 32'h77, "CTX_PERIODS after a write beside a refused read");

    // Unit reads while the calibration and analysis soft resets run are answered after them
    $display("errors-reg: reads during the unit soft resets at edge %0d", edge_now());
    write_register(CAL_CONFIG, cal_config_word(6, 1, 0, 0, 16, 5));
    errors_reset_with_read(`HL_RESET_CALIBRATION, CAL_CONFIG, 2, data, response, read_answered, reset_answered,
                           reset_taken);
    $display("errors-reg: calibration reset from edge %0d to %0d, read answered at %0d", reset_taken, reset_answered,
             read_answered);
    if (response != `HL_RESP_OKAY || data != cal_config_word(6, 1, 0, 0, 16, 5))
      fail($sformatf("CAL_CONFIG read during the calibration reset: 0x%08h (%0d)", data, response));
    if (read_answered + 2 < reset_answered)
      fail($sformatf("calibration read answered at edge %0d, before the reset ended at %0d", read_answered,
                     reset_answered));
    expect_register(CAL_STATUS, '1, 32'h0, "CAL_STATUS in the first clock after the calibration reset");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the calibration reset");

    write_register(`HL_REG_WND_BASE + 20'h08, 32'h0BAD_F00D);
    // The wander and measurement units end their own resets within 4 and 32 clocks, the banks after BINS / 2,
    // so reads of each unit go in during one analysis reset
    write_register(msr_register(4, CTX_PERIODS), 32'h0000_1234);
    u_host.random_delays = 0;
    note($sformatf("SOFT %0d", `HL_RESET_ANALYSIS));
    fork
      begin
        write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_ANALYSIS);
        reset_answered = errors_write_response_edge;
      end
      begin
        logic [31:0] values [3];
        logic [1:0]  responses [3];
        longint      answers [3];
        while (!(s_axil_wvalid && s_axil_wready)) @(posedge clk);
        reset_taken = edge_now();
        errors_read_beside(`HL_REG_WND_BASE + 20'h08, values[0], responses[0], answers[0]);
        errors_read_beside(msr_register(4, CTX_PERIODS), values[1], responses[1], answers[1]);
        wait_clocks(40);
        errors_read_beside(hst_register(1, 8'h10), values[2], responses[2], answers[2]);
        $display("errors-reg: analysis reset from edge %0d, reads answered at %0d, %0d and %0d", reset_taken,
                 answers[0], answers[1], answers[2]);
        if (responses[0] != `HL_RESP_OKAY || values[0] != 32'h0BAD_F00D)
          fail($sformatf("WND_PERIOD read during the analysis reset: 0x%08h (%0d)", values[0], responses[0]));
        if (responses[1] != `HL_RESP_OKAY || values[1] != 32'h0000_1234)
          fail($sformatf("CTX_PERIODS read during the analysis reset: 0x%08h (%0d)", values[1], responses[1]));
        if (responses[2] != `HL_RESP_OKAY || values[2][2:0] != 0)
          fail($sformatf("HB_STATUS read during the analysis reset: 0x%08h (%0d)", values[2], responses[2]));
        read_answered = answers[2];
      end
    join
    note("SOFT_END");
    $display("errors-reg: analysis reset answered at edge %0d", reset_answered);
    if (reset_answered < reset_taken + FULL_BINS / 2)
      fail($sformatf("analysis reset answered at edge %0d, %0d clocks after its write", reset_answered,
                     reset_answered - reset_taken));
    if (read_answered + 2 < reset_answered)
      fail($sformatf("histogram read answered at edge %0d, before the reset ended at %0d", read_answered,
                     reset_answered));
    read_register(hst_register(0, 8'h10), data);
    if (data[2:0] != 0) fail($sformatf("HB_STATUS 0x%08h in the first clock after the analysis reset", data));
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the analysis reset");

    // A register-block read beside a unit reset is not held by it
    errors_reset_with_read(`HL_RESET_CALIBRATION, `HL_REG_SCRATCH, 1, data, response, read_answered, reset_answered,
                           reset_taken);
    if (data != 32'h11BB_33DD) fail($sformatf("SCRATCH read beside a calibration reset: 0x%08h", data));
    u_host.random_delays = 1;
    clear_irq();
    consumer_resume();
    traffic_all(TRAFFIC_RANDOM);

    wait_clocks(500);
    traffic_stop();
    drain();
    log_counters("errors_reg");
    segment("errors_reg", first, edge_now(), "exact", 0, 0);
  endtask

  // Stream writer error stops in mid-traffic and DMA soft resets, one with an error answered during it
  task automatic test_errors_dma();
    int          offsets [CHANNELS];
    longint      first;
    longint      failed_burst;
    longint      rises;
    longint      bursts_before;
    longint      read_answered;
    longint      reset_answered;
    longint      reset_taken;
    logic [31:0] status;
    logic [31:0] head;
    logic [31:0] later;
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0]  response;
    longint      records = 0;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 4001) - 2000;
    u_memory.awready_percent = 70;
    u_memory.wready_percent = 80;
    bring_up(15, '1, offsets);
    records = longint'(1) << (ring_log2 - 3);
    interval_min = 1.0;
    interval_max = 4.0;

    // SLVERR on a burst in mid-traffic
    first = edge_now();
    failed_burst = u_memory.bursts + 24;
    u_memory.error_response = `HL_RESP_SLVERR;
    u_memory.error_burst = failed_burst;
    traffic_all(TRAFFIC_RANDOM);
    while (errors_memory_error_edge < 0) @(negedge clk);

    // Four channels keep their rate to fill their queues, the others slow down to keep the drain short
    for (int channel = 4; channel < CHANNELS; channel++) traffic[channel] = TRAFFIC_OFF;
    $display("errors-dma: SLVERR on burst %0d at edge %0d", failed_burst, errors_memory_error_edge);
    note("DMA_ERROR");
    wait_clocks(1500);
    read_register(`HL_REG_DMA_STATUS, status);
    $display("errors-dma: DMA_STATUS 0x%08h, %0d bursts issued after the error", status, errors_rises_after_error);
    if (!status[1] || status[3:2] != `HL_RESP_SLVERR || !status[4])
      fail($sformatf("DMA_STATUS 0x%08h after SLVERR, expected stopped, response 2, no burst outstanding", status));
    if (errors_rises_after_error != 0) fail($sformatf("%0d bursts issued after the error response",
                                                      errors_rises_after_error));
    read_register(`HL_REG_DMA_ERROR_LO, low);
    read_register(`HL_REG_DMA_ERROR_HI, high);
    if ({high, low} !== u_memory.failed_address)
      fail($sformatf("DMA_ERROR 0x%h, failed burst at 0x%h", {high, low}, u_memory.failed_address));
    expect_irq(`HL_IRQ_DMA_ERROR, 1, "DMA_ERROR after SLVERR");
    read_register(`HL_REG_RING_HEAD, head);
    if (ring_base + 64'(8 * (longint'(head) % records)) != u_memory.failed_address)
      fail($sformatf("RING_HEAD %0d stops away from the failed burst at 0x%h", head, u_memory.failed_address));

    // A flush and a tail write while stopped send nothing
    bursts_before = u_memory.bursts;
    write_register(`HL_REG_DMA_CTRL, 32'h3);
    wait_clocks(2500);
    read_register(`HL_REG_RING_HEAD, later);
    if (later != head) fail($sformatf("RING_HEAD moved from %0d to %0d while stopped", head, later));
    if (u_memory.bursts != bursts_before) fail($sformatf("%0d bursts after a flush while stopped",
                                                         u_memory.bursts - bursts_before));
    expect_irq(`HL_IRQ_LOSS, 1, "LOSS while the stream writer is stopped");

    // DMA soft reset with the queues full and traffic running
    consumer_pause();
    $display("errors-dma: DMA soft reset in mid-traffic at edge %0d", edge_now());
    errors_reset_with_read(`HL_RESET_DMA, `HL_REG_STATUS, 2, status, response, read_answered, reset_answered,
                           reset_taken);
    read_register(`HL_REG_RING_HEAD, head);
    if (head != 0) fail($sformatf("RING_HEAD %0d in the first clock after a DMA reset", head));
    expect_register(`HL_REG_DMA_STATUS, 32'hE, 32'h0, "DMA_STATUS error in the first clocks after a DMA reset");
    expect_register(`HL_REG_RING_TAIL, '1, 32'h0, "RING_TAIL after a DMA reset");
    u_host.random_delays = 1;
    u_memory.error_burst = -1;
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the DMA reset");
    ring_epoch++;
    consumed = 0;
    write_register(`HL_REG_DMA_CTRL, 32'h1);
    consumer_resume();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1500);
    traffic_stop();
    drain();
    segment("dma_slverr", first, edge_now(), "gap", ring_epoch - 1, ring_epoch);

    // DECERR on a burst that is still outstanding when a DMA soft reset begins
    first = edge_now();
    interval_min = 2.0;
    interval_max = 8.0;
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1500);
    errors_memory_error_edge = -1;
    failed_burst = u_memory.bursts + 2;
    u_memory.error_response = `HL_RESP_DECERR;
    u_memory.error_burst = failed_burst;
    while (u_memory.bursts <= failed_burst) @(negedge clk);
    consumer_pause();
    rises = errors_burst_rises;
    $display("errors-dma: DMA soft reset with DECERR outstanding on burst %0d at edge %0d", failed_burst, edge_now());
    errors_reset_with_read(`HL_RESET_DMA, `HL_REG_STATUS, 2, status, response, read_answered, reset_answered,
                           reset_taken);
    $display("errors-dma: reset from edge %0d to %0d, DECERR at %0d, STATUS 0x%08h during it", reset_taken,
             reset_answered, errors_memory_error_edge, status);
    if (!status[2]) fail($sformatf("STATUS 0x%08h during a DMA reset with bursts outstanding", status));
    if (errors_memory_error_edge < reset_taken || errors_memory_error_edge > reset_answered)
      fail($sformatf("the DECERR at edge %0d came outside the reset, %0d to %0d", errors_memory_error_edge,
                     reset_taken, reset_answered));
    read_register(`HL_REG_DMA_STATUS, status);
    if (status[3:1] != 0) fail($sformatf("DMA_STATUS 0x%08h in the first clock after a DMA reset", status));
    expect_register(`HL_REG_RING_HEAD, '1, 32'h0, "RING_HEAD after a DMA reset");
    u_host.random_delays = 1;
    u_memory.error_burst = -1;
    expect_irq(`HL_IRQ_DMA_ERROR, 1, "DMA_ERROR raised by a response during the DMA reset");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the DMA reset");
    ring_epoch++;
    consumed = 0;
    write_register(`HL_REG_DMA_CTRL, 32'h1);
    consumer_resume();
    wait_clocks(2000);
    expect_register(`HL_REG_DMA_STATUS, 32'h2, 32'h0, "DMA_STATUS after the restart");
    traffic_stop();
    drain();
    segment("dma_decerr", first, edge_now(), "gap", ring_epoch - 1, ring_epoch);

    // The restarted stream is exact
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(1500);
    traffic_stop();
    drain();
    log_counters("errors_dma");
    segment("dma_after", first, edge_now(), "exact", ring_epoch, ring_epoch);
  endtask

  // Calibration: time limits, an abort, a disabled channel in background mode and soft resets
  task automatic errors_cal_masks(logic [31:0] timeout_mask, logic [31:0] done_mask, logic [31:0] runs, string what);
    expect_register(CAL_TIMEOUT_MASK, 32'hFFFF, timeout_mask, {"CAL_TIMEOUT_MASK ", what});
    expect_register(CAL_DONE_MASK, 32'hFFFF, done_mask, {"CAL_DONE_MASK ", what});
    expect_register(CAL_RUN_COUNT, '1, runs, {"CAL_RUN_COUNT ", what});
  endtask

  task automatic errors_cal_no_interrupt(string what);
    logic [31:0] causes;
    read_register(`HL_REG_IRQ_STATUS, causes);
    if ((causes & CAL_IRQS) != 0) fail($sformatf("%s: calibration interrupt causes 0x%03h", what, causes & CAL_IRQS));
  endtask

  // Change a channel's control while its input is quiet, so the model knows the sample it takes effect
  task automatic errors_quiet_apply(int channel, logic [31:0] control);
    traffic_t kind = traffic[channel];
    traffic[channel] = TRAFFIC_OFF;
    wait_clocks(60);
    write_register(channel_register(channel, `HL_CH_CTRL), control);
    write_register(`HL_REG_APPLY, 32'h1);
    wait_clocks(60);
    traffic[channel] = kind;
  endtask

  task automatic errors_quiet_stream(logic [CHANNELS-1:0] enable, bit stream);
    traffic_t kinds [CHANNELS];
    foreach (kinds[channel]) kinds[channel] = traffic[channel];
    traffic_all(TRAFFIC_OFF);
    wait_clocks(60);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (enable[channel]) write_register(channel_register(channel, `HL_CH_CTRL), stream ? 32'h0F : 32'h0D);
    write_register(`HL_REG_APPLY, 32'h1);
    wait_clocks(60);
    foreach (kinds[channel]) traffic[channel] = kinds[channel];
  endtask

  // Poll until the unit writes the tables of a finished run
  task automatic errors_cal_wait_writing(longint limit);
    logic [31:0] status;
    longint      start = edge_now();
    do begin
      wait_clocks(100);
      read_register(CAL_STATUS, status);
    end while (!status[1] && status[ERRORS_CAL_BUSY] && edge_now() - start < limit);
    if (!status[1]) fail($sformatf("CAL_STATUS 0x%08h: no write phase within %0d clocks", status, limit));
  endtask

  // Source runs on disabled channel 7: a soft reset and an abort in the write phase
  task automatic errors_cal_source(inout logic [31:0] runs);
    logic [31:0] data;
    logic [31:0] causes;
    logic [1:0]  response;
    longint      read_answered;
    longint      reset_answered;
    longint      reset_taken;
    $display("errors-cal: source run on disabled channel 7, soft reset in its write phase at edge %0d", edge_now());
    cal_configure(7, 0, 1, 0, 14);
    write_register(CAL_CTRL, 32'h1);
    errors_cal_wait_writing(200000);
    consumer_pause();
    errors_reset_with_read(`HL_RESET_CALIBRATION, CAL_STATUS, 1, data, response, read_answered, reset_answered,
                           reset_taken);
    if (data != ERRORS_CAL_STOPPED_STATUS)
      fail($sformatf("CAL_STATUS read during a reset in the write phase: 0x%08h", data));
    expect_register(CAL_STATUS, '1, ERRORS_CAL_STOPPED_STATUS,
                    "CAL_STATUS in the first clock after a reset in the write phase");
    u_host.random_delays = 1;
    consumer_resume();
    if (cal_select != 0) fail($sformatf("cal_select 0x%h after a reset in the write phase", cal_select));
    wait_clocks(1000);
    errors_cal_no_interrupt("calibration reset in the write phase");
    errors_cal_masks(32'h001A, 32'h0, runs, "after a reset in the write phase");
    expect_register(channel_register(7, `HL_CH_STATUS), 32'h2, 32'h0, "CH_STATUS.VERSION after a cut write phase");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the calibration reset");

    // The guard of 31 takes the window of the short taps to the end of the line
    $display("errors-cal: source run on channel 7, abort, host swap and table write in its write phase at edge %0d",
             edge_now());
    cal_configure(7, 0, 1, 0, 14, 31);
    write_register(`HL_REG_TABLE_SELECT, 32'h9 | (32'h2 << 4) | (32'd190 << 8));
    write_register(CAL_CTRL, 32'h1);
    errors_cal_wait_writing(200000);
    consumer_pause();
    u_host.random_delays = 0;
    write_register(CAL_CTRL, 32'h2);
    write_register(`HL_REG_TABLE_SWAP, 32'h1 << 7);
    fork
      write_register(`HL_REG_TABLE_DATA, 32'd4095);
      begin
        wait_clocks(2);
        errors_read_beside(CAL_STATUS, data, response, read_answered);
      end
    join
    $display("errors-cal: CAL_STATUS 0x%08h at edge %0d while a host table write waited, answered at %0d", data,
             read_answered, errors_write_response_edge);
    if (data[1] && errors_write_response_edge <= read_answered)
      fail("a host table write was answered while the calibration unit wrote its tables");
    u_host.random_delays = 1;
    consumer_resume();
    cal_wait(causes);
    if (causes != (32'h1 << `HL_IRQ_CAL_DONE)) fail($sformatf("abort in the write phase: causes 0x%03h", causes));
    cal_wait_idle();
    runs++;
    errors_cal_masks(32'h001A, 32'h0080, runs, "after an abort in the write phase");
    expect_register(CAL_STATUS, 32'h000F_0F0F, 32'h0007_0F00, "CAL_STATUS after an abort in the write phase");
    expect_register(channel_register(7, `HL_CH_STATUS), 32'h2, 32'h0,
                    "CH_STATUS.VERSION after the calibration swap and a host swap in its write phase");
    expect_register(`HL_REG_TABLE_SELECT, 32'hFF3F, 32'h9 | (32'h2 << 4) | (32'd191 << 8),
                    "TABLE_SELECT after a host table write");
  endtask

  // Background mode from a disabled last channel wraps to channel 0
  task automatic errors_cal_wrap();
    $display("errors-cal: background mode from disabled channel 15 at edge %0d", edge_now());
    errors_quiet_apply(15, 32'h0C);
    cal_configure(15, 0, 0, 1, 20);
    write_register(CAL_CTRL, 32'h1);
    wait_clocks(400);
    expect_register(CAL_STATUS, 32'h000F_0003, 32'h0000_0001, "CAL_STATUS of background mode from channel 15");
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_CALIBRATION);
    expect_register(CAL_STATUS, '1, ERRORS_CAL_STOPPED_STATUS, "CAL_STATUS after the calibration reset");
    errors_cal_no_interrupt("background mode from channel 15");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the calibration reset");
    errors_quiet_apply(15, 32'h0F);
  endtask

  // Offset runs with the stream off: a time-out, a soft reset and an abort
  task automatic errors_cal_offset();
    logic [31:0] data;
    logic [1:0]  response;
    longint      read_answered;
    longint      reset_answered;
    longint      reset_taken;
    logic [31:0] participants = 32'hFF7E;
    int          saturated = 0;
    errors_quiet_stream(16'hFF7F, 0);
    write_register(CAL_TIMEOUT_MASK, 32'hFFFF);

    $display("errors-cal: offset run to its time limit at edge %0d", edge_now());
    cal_configure(0, 0, 0, 0, 14, 8, 16, 3000);
    write_register(CAL_OFFSET_CONFIG, 32'h0001_1400);
    write_register(CAL_CTRL, 32'h4);
    read_register(CAL_STATUS, data);
    if (!data[ERRORS_CAL_BUSY] || !data[ERRORS_CAL_OFFSET]) fail($sformatf("CAL_STATUS 0x%08h in an offset run", data));
    cal_expect(32'h1 << `HL_IRQ_CAL_TIMEOUT, "offset run");
    cal_wait_idle();
    read_register(CAL_STATUS, data);
    if (data[ERRORS_CAL_OFFSET] || !data[ERRORS_CAL_TIMEOUT])
      fail($sformatf("CAL_STATUS 0x%08h after an offset run timed out", data));
    expect_register(CAL_TIMEOUT_MASK, 32'hFFFF, participants, "CAL_TIMEOUT_MASK after an offset run timed out");
    expect_register(CAL_OFFSET_MASK, 32'hFFFF, 32'h0, "CAL_OFFSET_MASK after an offset run timed out");
    expect_register(channel_register(5, `HL_CH_OFFSET), '1, 32'h0, "CH_OFFSET after a timed-out offset run");
    if (cal_select != 0) fail($sformatf("cal_select 0x%h after an offset run", cal_select));

    $display("errors-cal: calibration soft reset in an offset run at edge %0d", edge_now());
    write_register(CAL_TIMEOUT_MASK, 32'hFFFF);
    cal_configure(0, 0, 0, 0, 14, 8, 16, 0);
    write_register(CAL_CTRL, 32'h4);
    wait_clocks(1000);
    if (cal_select !== '1) fail($sformatf("cal_select 0x%h in an offset run, expected every channel", cal_select));
    consumer_pause();
    errors_reset_with_read(`HL_RESET_CALIBRATION, CAL_OFFSET_MASK, 0, data, response, read_answered, reset_answered,
                           reset_taken);
    if (cal_select != 0) fail($sformatf("cal_select 0x%h after a reset in an offset run", cal_select));
    expect_register(CAL_STATUS, '1, ERRORS_CAL_STOPPED_STATUS,
                    "CAL_STATUS in the first clock after a reset in an offset run");
    u_host.random_delays = 1;
    consumer_resume();
    expect_register(CAL_OFFSET_CONFIG, '1, 32'h0001_1400, "CAL_OFFSET_CONFIG after the calibration reset");
    expect_register(CAL_TIMEOUT_MASK, 32'hFFFF, 32'h0, "CAL_TIMEOUT_MASK after a reset in an offset run");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the calibration reset");

    $display("errors-cal: abort of an offset run at edge %0d", edge_now());
    write_register(CAL_CTRL, 32'h4);
    wait_clocks(1000);
    write_register(CAL_CTRL, 32'h2);
    cal_wait_idle();
    if (cal_select != 0) fail($sformatf("cal_select 0x%h after an aborted offset run", cal_select));
    expect_register(CAL_TIMEOUT_MASK, 32'hFFFF, 32'h0, "CAL_TIMEOUT_MASK after an aborted offset run");
    expect_register(CAL_OFFSET_MASK, 32'hFFFF, 32'h0, "CAL_OFFSET_MASK after an aborted offset run");
    wait_clocks(200);
    clear_irq();

    // With M = 0 every channel completes with its first pair. The reference sits at the lowest offset, so a
    // proposal is -32768 minus a raw difference of at most 2047 LSB, saturated at -32768.
    $display("errors-cal: offset run with M = 0 and the reference at offset -32768 at edge %0d", edge_now());
    // Keep source edges of one polarity four periods apart, as an offset run needs
    u_line.set_cal_rate(3.0, 6.0);
    errors_quiet_apply(0, 32'h0C);
    wait_idle(0);
    write_register(channel_register(0, `HL_CH_OFFSET), 32'h0000_8000);
    write_register(`HL_REG_APPLY, 32'h1);
    errors_quiet_apply(0, 32'h0D);
    write_register(CAL_OFFSET_CONFIG, 32'h0);
    write_register(CAL_CTRL, 32'h4);
    cal_expect(32'h1 << `HL_IRQ_CAL_DONE, "offset run with M = 0");
    cal_wait_idle();
    expect_register(CAL_OFFSET_MASK, 32'hFFFF, participants, "CAL_OFFSET_MASK after an offset run with M = 0");
    expect_register(CAL_STATUS, 32'h0000_000D, 32'h0, "CAL_STATUS after an offset run with M = 0");
    for (int channel = 1; channel < CHANNELS; channel++) begin
      read_register(CAL_PROPOSED + 20'(4 * channel), data);
      if (participants[channel] && signed'(data[15:0]) > -32768 + 2047)
        fail($sformatf("CAL_PROPOSED of channel %0d is %0d with the reference at -32768", channel,
                       signed'(data[15:0])));
      if (participants[channel] && data[15:0] == 16'h8000) saturated++;
    end
    $display("errors-cal: %0d proposals saturated at -32768", saturated);
    u_line.set_cal_rate(0.3, 0.8);
    expect_register(channel_register(5, `HL_CH_OFFSET), '1, 32'h0, "CH_OFFSET after an offset run without load");

    // Back to the stream, once the source has left every channel
    wait_clocks(64);
    errors_quiet_stream(16'hFF7F, 1);
  endtask

  task automatic test_errors_cal();
    int          offsets [CHANNELS];
    longint      first;
    longint      started;
    logic [31:0] data;
    logic [31:0] runs;
    logic [31:0] counts [4];
    logic [1:0]  response;
    longint      read_answered;
    longint      reset_answered;
    longint      reset_taken;
    foreach (offsets[channel]) offsets[channel] = 0;
    u_line.set_cal_rate(0.3, 0.8);
    u_line.set_scale(0.78);
    bring_up(16, 16'hFF7F, offsets);
    write_register(`HL_REG_IRQ_ENABLE, CAL_IRQS);
    interval_min = 6.0;
    interval_max = 40.0;
    first = edge_now();
    traffic_all(TRAFFIC_RANDOM);
    traffic[1] = TRAFFIC_OFF;
    traffic[3] = TRAFFIC_OFF;
    traffic[7] = TRAFFIC_OFF;
    write_register(CAL_TIMEOUT_MASK, 32'hFFFF);
    write_register(CAL_DONE_MASK, 32'hFFFF);
    read_register(CAL_RUN_COUNT, runs);

    // A single run on an idle channel ends at its time limit; starts while it runs are ignored
    $display("errors-cal: single run on idle channel 3 with a limit of 3000 at edge %0d", edge_now());
    cal_configure(3, 0, 0, 0, 14, 8, 16, 3000);
    write_register(CAL_CTRL, 32'h1);
    started = edge_now();
    cal_configure(5, 1, 0, 0, 14, 8, 16, 0);
    write_register(CAL_CTRL, 32'h1);
    write_register(CAL_CTRL, 32'h4);
    read_register(CAL_STATUS, data);
    if (!data[ERRORS_CAL_BUSY] || data[ERRORS_CAL_OFFSET] || data[19:16] != 3)
      fail($sformatf("CAL_STATUS 0x%08h after starts during a run on channel 3", data));
    cal_expect(32'h1 << `HL_IRQ_CAL_TIMEOUT, "idle channel 3");
    if (edge_now() - started < 2990) fail($sformatf("time-out after %0d clocks, limit 3000", edge_now() - started));
    read_register(CAL_STATUS, data);
    if (!data[ERRORS_CAL_TIMEOUT] || data[11:8] != 0 || data[19:16] != 3)
      fail($sformatf("CAL_STATUS 0x%08h after the time-out on channel 3", data));
    cal_wait_idle();
    wait_clocks(200);
    expect_register(CAL_STATUS, 32'h000F_0F1F, 32'h0003_0008, "CAL_STATUS once the time-out has cleared");
    for (int line = 0; line < 4; line++)
      expect_register(CAL_LINE_COUNT0 + 20'(4 * line), '1, 32'h0, $sformatf("CAL_LINE_COUNT%0d of idle channel 3", line));
    errors_cal_masks(32'h0008, 32'h0, runs, "after the time-out of channel 3");
    expect_register(channel_register(3, `HL_CH_STATUS), 32'h2, 32'h0, "CH_STATUS.VERSION of channel 3");

    // A single run on a live channel with too few hits before its limit
    $display("errors-cal: single run on live channel 4 with a limit of 2500 at edge %0d", edge_now());
    cal_configure(4, 0, 0, 0, 14, 8, 16, 2500);
    write_register(CAL_CTRL, 32'h1);
    read_register(CAL_STATUS, data);
    if (data[ERRORS_CAL_TIMEOUT]) fail($sformatf("CAL_STATUS 0x%08h: TIMEOUT still set after a start", data));
    cal_expect(32'h1 << `HL_IRQ_CAL_TIMEOUT, "live channel 4");
    for (int line = 0; line < 4; line++) begin
      read_register(CAL_LINE_COUNT0 + 20'(4 * line), counts[line]);
      if (counts[line] == 0 || counts[line] >= 32'd16384)
        fail($sformatf("CAL_LINE_COUNT%0d %0d after a time-out on a live channel", line, counts[line]));
    end
    $display("errors-cal: line counts %0d %0d %0d %0d at the time-out", counts[0], counts[1], counts[2], counts[3]);
    cal_wait_idle();
    for (int line = 0; line < 4; line++)
      expect_register(CAL_LINE_COUNT0 + 20'(4 * line), '1, counts[line], "CAL_LINE_COUNT once the run has ended");
    errors_cal_masks(32'h0018, 32'h0, runs, "after the time-out of channel 4");

    // An abort while counting, after an abort without byte 0 that does nothing
    $display("errors-cal: abort while counting at edge %0d", edge_now());
    cal_configure(4, 1, 0, 0, 20, 8, 16, 0);
    write_register(CAL_CTRL, 32'h1);
    wait_clocks(1500);
    u_host.write(CAL_CTRL, 32'h0000_0202, `HL_RESP_OKAY, 4'hE);
    wait_clocks(200);
    read_register(CAL_STATUS, data);
    if (!data[ERRORS_CAL_BUSY] || data[ERRORS_CAL_TIMEOUT])
      fail($sformatf("CAL_STATUS 0x%08h after an abort without byte strobe 0", data));
    read_register(CAL_LINE_COUNT0, data);
    if (data == 0) fail("no hit counted on live channel 4 in 1700 clocks");
    write_register(CAL_CTRL, 32'h2);
    cal_wait_idle();
    wait_clocks(300);
    errors_cal_no_interrupt("abort while counting");
    expect_register(CAL_STATUS, 32'h000F_001F, 32'h0004_0000, "CAL_STATUS after the abort");
    errors_cal_masks(32'h0018, 32'h0, runs, "after the abort");

    // Background mode: the channel under calibration is disabled, and the unit moves on
    $display("errors-cal: background mode, channel 4 disabled in mid-run at edge %0d", edge_now());
    cal_configure(4, 0, 0, 1, 20, 8, 16, 0);
    write_register(CAL_CTRL, 32'h1);
    wait_clocks(1500);
    expect_register(CAL_STATUS, 32'h000F_0001, 32'h0004_0001, "CAL_STATUS of background mode on channel 4");
    errors_quiet_apply(4, 32'h0C);
    wait_clocks(1500);
    expect_register(CAL_STATUS, 32'h000F_0009, 32'h0005_0001, "CAL_STATUS after channel 4 was disabled");
    errors_cal_no_interrupt("a disabled channel in background mode");
    errors_cal_masks(32'h0018, 32'h0, runs, "after a disabled channel in background mode");

    // Calibration soft reset while background mode counts, with a read waiting on it
    $display("errors-cal: calibration soft reset in mid-run at edge %0d", edge_now());
    consumer_pause();
    errors_reset_with_read(`HL_RESET_CALIBRATION, CAL_LINE_COUNT0 + 20'h4, 1, data, response, read_answered,
                           reset_answered, reset_taken);
    if (response != `HL_RESP_OKAY || data != 0)
      fail($sformatf("CAL_LINE_COUNT1 read during the calibration reset: 0x%08h (%0d)", data, response));
    if (read_answered + 2 < reset_answered)
      fail($sformatf("read answered at edge %0d, before the reset ended at %0d", read_answered, reset_answered));
    expect_register(CAL_STATUS, '1, ERRORS_CAL_STOPPED_STATUS, "CAL_STATUS in the first clock after the calibration reset");
    u_host.random_delays = 1;
    for (int line = 0; line < 4; line++)
      expect_register(CAL_LINE_COUNT0 + 20'(4 * line), '1, 32'h0, "CAL_LINE_COUNT after the calibration reset");
    expect_register(CAL_CONFIG, '1, cal_config_word(4, 0, 0, 1, 20, 8), "CAL_CONFIG after the calibration reset");
    expect_register(CAL_SETTLE, '1, 32'd16, "CAL_SETTLE after the calibration reset");
    errors_cal_masks(32'h0018, 32'h0, runs, "after the calibration reset");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the calibration reset");
    errors_cal_no_interrupt("calibration reset in mid-run");
    if (cal_select != 0) fail($sformatf("cal_select 0x%h after the calibration reset", cal_select));
    consumer_resume();
    errors_quiet_apply(4, 32'h0F);

    // Calibration soft reset while the histograms clear after a time-out
    $display("errors-cal: calibration soft reset while clearing at edge %0d", edge_now());
    cal_configure(1, 1, 0, 0, 14, 8, 16, 400);
    write_register(CAL_CTRL, 32'h5);
    read_register(CAL_STATUS, data);
    if (data[ERRORS_CAL_OFFSET] || data[19:16] != 1)
      fail($sformatf("CAL_STATUS 0x%08h after START and OFFSET_START together", data));
    consumer_pause();
    u_host.random_delays = 0;
    cal_expect(32'h1 << `HL_IRQ_CAL_TIMEOUT, "idle channel 1");
    read_register(CAL_STATUS, data);
    $display("errors-cal: CAL_STATUS 0x%08h after the time-out", data);
    if (!data[ERRORS_CAL_CLEARING] || !data[ERRORS_CAL_BUSY])
      fail($sformatf("CAL_STATUS 0x%08h right after a time-out, expected BUSY and CLEARING", data));

    // BUSY covers the clear, so the reset stops a busy unit
    errors_reset_with_read(`HL_RESET_CALIBRATION, CAL_STATUS, 1, data, response, read_answered, reset_answered,
                           reset_taken);
    if (data != ERRORS_CAL_STOPPED_STATUS)
      fail($sformatf("CAL_STATUS read during the calibration reset: 0x%08h", data));
    expect_register(CAL_STATUS, '1, ERRORS_CAL_STOPPED_STATUS,
                    "CAL_STATUS in the first clock after a reset while clearing");
    u_host.random_delays = 1;
    errors_cal_masks(32'h001A, 32'h0, runs, "after a reset while clearing");
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the calibration reset");
    consumer_resume();

    // The unit starts again after the resets
    cal_configure(3, 0, 0, 0, 14, 8, 16, 600);
    write_register(CAL_CTRL, 32'h1);
    cal_expect(32'h1 << `HL_IRQ_CAL_TIMEOUT, "idle channel 3 after the resets");
    cal_wait_idle();
    errors_cal_masks(32'h001A, 32'h0, runs, "after the last time-out");
    for (int channel = 0; channel < CHANNELS; channel++)
      expect_register(channel_register(channel, `HL_CH_STATUS), 32'h2, 32'h0, "CH_STATUS.VERSION after the runs");
    errors_cal_wrap();
    errors_cal_source(runs);
    errors_cal_offset();

    wait_clocks(500);
    traffic_stop();
    drain();
    log_counters("errors_cal");
    segment("errors_cal", first, edge_now(), "exact", 0, 0);
  endtask

  // Measurement runs stopped by the host, coincidence buffers overflowing, and the analysis reset
  task automatic errors_host_stops(int offsets [CHANNELS]);
    int modes [8] = '{0, 1, 2, 3, 4, 5, 6, 0};
    for (int round = 0; round < 4; round++) begin
      $display("errors-analysis: host stop round %0d at edge %0d", round, edge_now());
      for (int index = 0; index < 8; index++) begin
        int start = (2 * index + round) % CHANNELS;
        int stop = (2 * index + 1 + round) % CHANNELS;
        int ready = (2 * index + 3 * round + 5) % CHANNELS;
        int limit = (index == 7) ? 2 + round : 0;
        // The window of context 6 is above 2^20 LSB, so it joins the event order only when near the horizon
        longint window = (index == 6) ? 4096 * (260 + 90 * round) + 77 : 4096 * (30 + 17 * index);
        context_setup(index, modes[index], start | (((index + round) % 2) << 8), stop | ((round % 2) << 8),
                      ready | ((index % 2) << 8), limit, 3 + index + round, window, 0);
      end

      // START and START with STOP both start an idle context
      // A STOP before the start time, a START while running, and STOPs spread over the traffic
      u_host.random_delays = 0;
      for (int index = 0; index < 8; index++) begin
        write_register(msr_register(index, CTX_CONTROL), (index % 2) ? 32'h3 : 32'h1);
        if (round == 1 && index == 3) write_register(msr_register(3, CTX_CONTROL), 32'h2);
      end
      u_host.random_delays = 1;
      interval_min = 1.6;
      interval_max = 7.0;
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(200);
      write_register(msr_register(5, CTX_CONTROL), 32'h1);
      for (int index = 0; index < 8; index++) begin
        if (round == 1 && index == 3) continue;
        wait_clocks(60 + $urandom % 200);
        write_register(msr_register(index, CTX_CONTROL), (index % 3 == 0) ? 32'h3 : 32'h2);
      end
      traffic_stop();
      wait_clocks(64);

      // A STOP of a context that has ended does nothing
      write_register(msr_register(7, CTX_CONTROL), 32'h2);
      for (int index = 0; index < 8; index++) context_wait_done(index);
      for (int index = 0; index < 8; index++) context_read(index);
    end
  endtask

  task automatic errors_coincidence_loss();
    logic [31:0] masks [16];
    $display("errors-analysis: coincidence buffers beyond their rate at edge %0d", edge_now());
    foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h1 << counter);
    coincidence_open(masks, 16'd2000);

    // Window, mask and clear are ignored while the counters run
    write_register(20'h02804, 32'd7);
    write_register(20'h02880 + 20'h0C, 32'h0001_FFFF);
    write_register(20'h02808, 32'h1);

    // Bank 2 takes the same traffic: every stop channel at the capture limit, far beyond its rate
    bank_clear(4'h4);
    bank_open(2, 0, 0, 16'hFFFE, 1, 1, 10, 0);
    write_register(hst_register(2, 8'h00), 32'h0000_0F3F);
    write_register(hst_register(2, 8'h04), 32'h0000_0002);
    wait_clocks(20);
    note("CO_LOSSY");

    // Narrow pulses on every channel: two edges in one sample every three clocks
    for (int step = 0; step < 300; step++) begin
      real base = u_line.edge_time(edge_now() + 8) + random_real(0.0, 0.2 * PERIOD);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (u_line.current_level(channel)) u_line.add_edge(channel, base - 1.4 * PERIOD, 0);
        u_line.add_edge(channel, base + 0.1 * PERIOD, 1);
        u_line.add_edge(channel, base + 0.45 * PERIOD, 0);
        edges_driven[channel] += 2;
      end
      wait_clocks(3);
    end
    wait_clocks(200);
    coincidence_close_read();
    bank_close(2);
    bank_wait_idle(2);
    note("HST_LOSSY 2");
    bank_read(2, 0, 63);
  endtask

  task automatic test_errors_analysis();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] data;
    logic [1:0]  response;
    longint      read_answered;
    longint      reset_answered;
    longint      reset_taken;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 40001) - 20000;
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);
    analysis_channels('1, 16'h0101);
    first = edge_now();
    errors_host_stops(offsets);
    errors_coincidence_loss();

    // Analysis soft reset in mid-run with a context read waiting on it, then a clean run
    $display("errors-analysis: analysis soft reset with a read waiting at edge %0d", edge_now());
    context_setup(2, 3, 4, 0, 0, 0, 1, 0, 0);
    write_register(msr_register(2, CTX_CONTROL), 32'h1);
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(300);
    consumer_pause();
    errors_reset_with_read(`HL_RESET_ANALYSIS, msr_register(2, CTX_STATUS), 4, data, response, read_answered,
                           reset_answered, reset_taken);
    if (response != `HL_RESP_OKAY || data != 0)
      fail($sformatf("CTX_STATUS read during the analysis reset: 0x%08h (%0d)", data, response));
    u_host.random_delays = 1;
    consumer_resume();
    context_read(2);
    write_register(msr_register(2, CTX_CONTROL), 32'h1);
    wait_clocks(400);
    write_register(msr_register(2, CTX_CONTROL), 32'h2);
    context_wait_done(2);
    context_read(2);
    traffic_stop();
    drain();
    log_counters("errors_analysis");
    segment("errors_analysis", first, edge_now(), "exact", 0, 0);
  endtask

  // A wander run whose missing windows come first, in a row, empty, and last before a snapshot
  task automatic test_errors_wander();
    int          offsets [CHANNELS];
    longint      first;
    longint      start;
    logic [31:0] data;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 40001) - 20000;
    poll_min = 32;
    poll_max = 96;
    wnd_tested = 2 + $urandom % 3;
    wnd_reference = 8 + $urandom % 3;
    bring_up(16, '1, offsets);
    first = edge_now();
    write_register(wnd_register(WND_PERIOD), 32'(2500 * 4096 + 311));

    // Runs on every tau0 preset, each stopped before its first tick
    for (int preset = 1; preset < 8; preset++) begin
      logic [31:0] control = 32'(wnd_tested) << 4 | 32'h100 | 32'(wnd_reference) << 12;
      write_register(wnd_register(WND_TAU0), (32'(preset) << 24) | 32'h0000_2345);
      write_register(wnd_register(WND_CTRL), control | 32'h1);
      read_register(wnd_register(WND_START_LO), data);
      read_register(wnd_register(WND_START_HI), data);
      read_register(wnd_register(WND_TAU0), data);
      write_register(wnd_register(WND_CTRL), control);
    end
    write_register(wnd_register(WND_TAU0), 32'h0);

    // First window without a reference, three missing windows in a row, and missing windows just before
    // a snapshot and before the stop
    foreach (wnd_kind[window]) wnd_kind[window] = WND_VALID;
    wnd_kind[0] = WND_NO_REFERENCE;
    wnd_kind[2] = WND_NO_TESTED;
    wnd_kind[3] = WND_EMPTY;
    wnd_kind[4] = WND_NO_REFERENCE;
    wnd_kind[6] = WND_EMPTY;
    wnd_kind[8] = WND_NO_TESTED;
    wnd_run(9, start);

    // Edges of both roles after the start but before the first tick belong to no window
    wnd_toggle(wnd_reference, u_line.edge_time(start - 30));
    wnd_toggle(wnd_tested, u_line.edge_time(start - 28));
    wnd_toggle(wnd_reference, u_line.edge_time(start - 25));
    wnd_toggle(wnd_tested, u_line.edge_time(start - 22));
    wnd_wait_until(wnd_tick(1) + 400);
    $display("errors-wander: snapshot after a missing first window at edge %0d", edge_now());
    wnd_snapshot();
    wnd_wait_until(wnd_tick(5) + 400);
    wnd_snapshot();
    read_register(wnd_register(WND_STATUS), data);
    wnd_wait_until(wnd_tick(7) + 400);
    wnd_snapshot();
    wnd_wait_until(wnd_tick(9) + 400);
    write_register(wnd_register(WND_CTRL), 32'(wnd_tested) << 4 | 32'h100 | 32'(wnd_reference) << 12);
    wnd_drive_on = 0;
    wnd_snapshot();

    // Both roles on the reference channel's rising edges: each edge is the reference and the tested edge
    wnd_wait_until(wnd_tick(9) + 200);
    begin
      int          tested = wnd_tested;
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] control = 32'(wnd_reference) << 4 | 32'(wnd_reference) << 12;
      foreach (wnd_kind[window]) wnd_kind[window] = WND_VALID;
      wnd_kind[1] = WND_EMPTY;
      wnd_tested = (wnd_reference + 3) % CHANNELS;
      write_register(wnd_register(WND_CTRL), control | 32'h1);
      read_register(wnd_register(WND_START_LO), low);
      read_register(wnd_register(WND_START_HI), high);
      start = longint'({high[13:0], low});
      $display("errors-wander: both roles on channel %0d from START %0d", wnd_reference, start);
      wnd_start = start;
      wnd_next = 0;
      wnd_windows = 3;
      wnd_drive_on = 1;
      wnd_wait_until(wnd_tick(3) + 400);
      wnd_snapshot();
      write_register(wnd_register(WND_CTRL), control);
      wnd_drive_on = 0;
      wnd_tested = tested;
    end
    wait_clocks(500);
    traffic_stop();
    drain();
    log_counters("errors_wander");
    segment("errors_wander", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_errors_test(string name, output bit found);
    found = 1;
    case (name)
      "errors-reg": test_errors_reg();
      "errors-dma": test_errors_dma();
      "errors-cal": test_errors_cal();
      "errors-analysis": test_errors_analysis();
      "errors-wander": test_errors_wander();
      default: found = 0;
    endcase
  endtask
