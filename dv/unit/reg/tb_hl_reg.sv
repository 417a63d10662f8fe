// Register block unit test

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_reg #(
  parameter int CHANNELS = 16,
  parameter int HAS_HST = 1,
  parameter int HAS_WND = 1,
  parameter int HST_BANKS = 4
);

  `include "hl_reg_harness.svh"

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C
  } access_t;

  typedef struct {
    string       name;
    logic [19:0] address;
    access_t     access;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_t;

  register_t registers[$];
  logic [31:0] model[logic [19:0]];

  // Least wait of an accepted load's write response
  localparam longint LOAD_RESPONSE_CLOCKS = 8;

  // Record the first clock that offers each write response
  longint response_offer_cycle = 0;
  logic bvalid_before = 0;

  always @(negedge clk) begin
    if (s_axil_bvalid && !bvalid_before) response_offer_cycle = cycle;
    bvalid_before = s_axil_bvalid;
  end

  function automatic longint response_clocks();
    return response_offer_cycle - write_accept_cycle;
  endfunction

  function automatic logic [31:0] channel_mask();
    return (CHANNELS == 32) ? 32'hFFFF_FFFF : (32'd1 << CHANNELS) - 1;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Register map as the interface specification lists it
  function automatic void build_map();
    registers = {};
    registers.push_back('{"SCRATCH", 20'h00004, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"IRQ_ENABLE", 20'h00018, ACCESS_RW, 32'h0, 32'h0000_7FFF});
    registers.push_back('{"LOAD_LO", 20'h00028, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"LOAD_HI", 20'h0002C, ACCESS_RW, 32'h0, 32'h0000_3FFF});
    registers.push_back('{"CAL_SELECT", 20'h00038, ACCESS_RW, 32'h0, channel_mask()});
    registers.push_back('{"RING_BASE_LO", 20'h00048, ACCESS_RW, 32'h0, 32'hFFFF_E000});
    registers.push_back('{"RING_BASE_HI", 20'h0004C, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"RING_SIZE", 20'h00050, ACCESS_RW, 32'd13, 32'h0000_001F});
    registers.push_back('{"RING_TAIL", 20'h00058, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"IRQ_THRESHOLD", 20'h0005C, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"IRQ_TIMER", 20'h00060, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"FLUSH_TIMEOUT", 20'h00064, ACCESS_RW, 32'h0, 32'hFFFF_FFFF});
    registers.push_back('{"TABLE_SELECT", 20'h00080, ACCESS_RW, 32'h0, 32'h0000_FF3F});
    registers.push_back('{"BUILD_ID", 20'h00000, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"STATUS", 20'h00010, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"COARSE_HI", 20'h00024, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"EPOCH", 20'h00034, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"DMA_STATUS", 20'h00044, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"RING_HEAD", 20'h00054, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"DMA_ERROR_LO", 20'h00068, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"DMA_ERROR_HI", 20'h0006C, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"TABLE_STATUS", 20'h00090, ACCESS_RO, 32'h0, 32'h0});
    registers.push_back('{"IRQ_STATUS", 20'h00014, ACCESS_W1C, 32'h0, 32'h0000_7FFF});
    registers.push_back('{"ERROR", 20'h0003C, ACCESS_W1C, 32'h0, 32'h0000_0003});
    for (int channel = 0; channel < CHANNELS; channel++) begin
      registers.push_back('{$sformatf("CH%0d_CTRL", channel), channel_address(channel, 6'h00), ACCESS_RW,
                            32'h0C, 32'h0000_0F3F});
      registers.push_back('{$sformatf("CH%0d_OFFSET", channel), channel_address(channel, 6'h04), ACCESS_RW,
                            32'h0, 32'h0000_FFFF});
      registers.push_back('{$sformatf("CH%0d_DEAD_TIME", channel), channel_address(channel, 6'h08), ACCESS_RW,
                            32'h0, 32'h0000_FFFF});
      registers.push_back('{$sformatf("CH%0d_DIVIDER", channel), channel_address(channel, 6'h0C), ACCESS_RW,
                            32'h0, 32'h0000_FFFF});
      registers.push_back('{$sformatf("CH%0d_QUEUE_LEVEL", channel), channel_address(channel, 6'h14), ACCESS_RO,
                            32'h0, 32'h0});
    end
  endfunction

  // Value of a read-only register from the inputs the testbench drives
  function automatic logic [31:0] read_only_value(logic [19:0] address);
    case (address)
      20'h00000: return {8'h48, 8'h11, 5'(CHANNELS), 1'(HAS_HST), 1'(HAS_WND), 3'(HST_BANKS), 6'd0};
      20'h00010: return {28'd0, &channel_idle, 1'b0, 1'b0, ~&table_ready};
      20'h00034: return epoch;
      20'h00044: return {27'd0, dma_outstanding_none, dma_error_response, dma_stopped, dma_running};
      20'h00054: return ring_head;
      20'h00068: return dma_error_address[31:0];
      20'h0006C: return dma_error_address[63:32];
      20'h00090: return 32'(table_busy);
      default: begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (address == channel_address(channel, 6'h14)) return 32'(queue_level[channel*LEVEL_WIDTH+:LEVEL_WIDTH]);
        end
        return 32'h0;
      end
    endcase
  endfunction

  // Drive the read-only sources with distinct values
  task automatic randomize_inputs();
    epoch <= $urandom;
    ring_head <= $urandom;
    dma_running <= 1'($urandom);
    dma_stopped <= 1'($urandom);
    dma_error_response <= 2'($urandom);
    dma_outstanding_none <= 1'($urandom);
    dma_error_address <= {$urandom, $urandom};
    table_busy <= CHANNELS'($urandom);
    active_version <= CHANNELS'($urandom);
    queue_empty <= CHANNELS'($urandom);
    loss_pending <= CHANNELS'($urandom);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      queue_level[channel*LEVEL_WIDTH+:LEVEL_WIDTH] <= LEVEL_WIDTH'($urandom);
    end
    @(posedge clk);
  endtask

  // Tests

  task automatic test_first_access();
    logic [31:0] data;
    logic [1:0] response;
    $display("test: access in the first clock after reset");
    @(posedge clk);
    rst_n <= 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    // Present a write and a read in cycle 0
    s_axil_awvalid <= 1;
    s_axil_awaddr <= `HL_REG_SCRATCH;
    s_axil_wvalid <= 1;
    s_axil_wdata <= 32'hA5A5_0001;
    s_axil_wstrb <= 4'hF;
    s_axil_bready <= 1;
    s_axil_arvalid <= 1;
    s_axil_araddr <= `HL_REG_RING_SIZE;
    s_axil_rready <= 1;
    @(posedge clk);
    check(s_axil_awready && s_axil_wready && s_axil_arready, "ready not high in the first clock after reset");
    fork
      begin
        while (!s_axil_awready) @(posedge clk);
        s_axil_awvalid <= 0;
      end
      begin
        while (!s_axil_wready) @(posedge clk);
        s_axil_wvalid <= 0;
      end
      begin
        while (!s_axil_arready) @(posedge clk);
        s_axil_arvalid <= 0;
      end
    join
    fork
      begin
        do @(posedge clk); while (!s_axil_bvalid);
        check(s_axil_bresp == `HL_RESP_OKAY, "first write not OKAY");
        s_axil_bready <= 0;
      end
      begin
        do @(posedge clk); while (!s_axil_rvalid);
        check(s_axil_rdata == 32'd13 && s_axil_rresp == `HL_RESP_OKAY, "first read did not return RING_SIZE reset");
        s_axil_rready <= 0;
      end
    join
    read_expect(`HL_REG_SCRATCH, 32'hA5A5_0001, "SCRATCH written in the first clock");
    write(`HL_REG_SCRATCH, 32'h0);
  endtask

  task automatic test_reset_values();
    $display("test: reset values of %0d registers", registers.size());
    wait_tables_ready();
    foreach (registers[index]) begin
      logic [31:0] expected;
      expected = (registers[index].access == ACCESS_RO) ? read_only_value(registers[index].address)
                                                         : registers[index].reset;
      if (registers[index].name == "COARSE_HI") continue;
      read_expect(registers[index].address, expected, {registers[index].name, " at reset"});
      if (registers[index].access != ACCESS_RO) model[registers[index].address] = registers[index].reset;
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      check(pending_ctrl[channel*16+:16] == 16'h0C && pending_offset[channel*16+:16] == 0 &&
            pending_dead_time[channel*16+:16] == 0 && pending_divider[channel*16+:16] == 0,
            $sformatf("channel %0d pending set not at reset values", channel));
    end
  endtask

  task automatic test_read_only();
    $display("test: read-only registers follow their sources and ignore writes");
    repeat (3) begin
      randomize_inputs();
      foreach (registers[index]) begin
        if (registers[index].access != ACCESS_RO || registers[index].name == "COARSE_HI") continue;
        write(registers[index].address, $urandom);
        read_expect(registers[index].address, read_only_value(registers[index].address), registers[index].name);
      end
    end
  endtask

  task automatic test_read_write();
    $display("test: read-write registers, whole words and byte strobes");
    repeat (4) begin
      foreach (registers[index]) begin
        logic [31:0] data;
        logic [3:0] strobe;
        logic [31:0] expected;
        if (registers[index].access != ACCESS_RW) continue;
        data = $urandom;
        strobe = 4'($urandom);
        expected = (model[registers[index].address] & ~strobe_mask(strobe)) |
                   (data & strobe_mask(strobe) & registers[index].mask);
        write(registers[index].address, data, strobe);
        model[registers[index].address] = expected;
      end
      foreach (registers[index]) begin
        if (registers[index].access != ACCESS_RW) continue;
        read_expect(registers[index].address, model[registers[index].address], registers[index].name);
      end
    end
  endtask

  task automatic test_orders();
    $display("test: address and data in either order");
    for (int order = ORDER_ADDRESS_FIRST; order <= ORDER_TOGETHER; order++) begin
      repeat (8) begin
        logic [31:0] data = $urandom;
        write(`HL_REG_SCRATCH, data, 4'hF, `HL_RESP_OKAY, order_t'(order));
        read_expect(`HL_REG_SCRATCH, data, $sformatf("SCRATCH after order %0d", order));
      end
    end
    model[`HL_REG_SCRATCH] = 0;
    write(`HL_REG_SCRATCH, 0);
  endtask

  task automatic test_outputs();
    $display("test: settings reach their outputs");
    check(cal_select == CHANNELS'(model[`HL_REG_CAL_SELECT]), "cal_select differs from CAL_SELECT");
    check(ring_base == {model[`HL_REG_RING_BASE_HI], model[`HL_REG_RING_BASE_LO][31:13], 13'd0},
          "ring_base differs from RING_BASE");
    check(ring_size == model[`HL_REG_RING_SIZE][4:0], "ring_size differs");
    check(ring_tail == model[`HL_REG_RING_TAIL], "ring_tail differs");
    check(irq_threshold == model[`HL_REG_IRQ_THRESHOLD], "irq_threshold differs");
    check(irq_timer == model[`HL_REG_IRQ_TIMER], "irq_timer differs");
    check(flush_timeout == model[`HL_REG_FLUSH_TIMEOUT], "flush_timeout differs");
    check(load_value == {model[`HL_REG_LOAD_HI][13:0], model[`HL_REG_LOAD_LO]}, "load_value differs");

    // Enable and flush
    write(`HL_REG_DMA_CTRL, 32'h1);
    check(dma_enable, "DMA enable not set");
    read_expect(`HL_REG_DMA_CTRL, 32'h1, "DMA_CTRL");
    dma_flush_pulses = 0;
    write(`HL_REG_DMA_CTRL, 32'h3);
    repeat (2) @(posedge clk);
    check(dma_flush_pulses == 1 && dma_enable, "flush did not pulse once");
    read_expect(`HL_REG_DMA_CTRL, 32'h1, "DMA_CTRL after flush");
    write(`HL_REG_DMA_CTRL, 32'h2, 4'h0);
    repeat (2) @(posedge clk);
    check(dma_flush_pulses == 1 && dma_enable, "a write without strobes changed DMA_CTRL");
    write(`HL_REG_DMA_CTRL, 32'h0);
    check(!dma_enable, "DMA enable not cleared");
  endtask

  task automatic test_unmapped();
    logic [19:0] addresses[$];
    logic [31:0] data;
    $display("test: SLVERR on unmapped, analysis and absent channel addresses");
    addresses = '{20'h0001C, 20'h00078, 20'h00074, 20'h0007C, 20'h00094, 20'h000FC, 20'h00A00, 20'h00900,
                  20'h01800, 20'h03100, 20'h04000, 20'h80000, 20'hFFFFC};
    for (int channel = CHANNELS; channel < 16; channel++) begin
      addresses.push_back(channel_address(channel, 6'h00));
      addresses.push_back(channel_address(channel, 6'h18));
    end
    addresses.push_back(channel_address(16, 6'h00));
    addresses.push_back(channel_address(16, 6'h04));
    addresses.push_back(20'h007FC);
    foreach (addresses[index]) begin
      write(addresses[index], 32'hFFFF_FFFF, 4'hF, `HL_RESP_SLVERR);
      read(addresses[index], data, `HL_RESP_SLVERR);
    end
    // Nothing changed
    foreach (registers[index]) begin
      if (registers[index].access == ACCESS_RW) begin
        read_expect(registers[index].address, model[registers[index].address], registers[index].name);
      end
    end
    check(apply_tokens_seen == 0 && flush_pulses == 0, "an unmapped write had an effect");
    check(unit_requests_seen == 0, "an unmapped access reached a unit");
  endtask

  // Unit register port
  task automatic unit_expect(int unit, bit write_access, logic [19:0] address, logic [31:0] data,
                             logic [3:0] strobe, string what);
    unit_access_t access;
    if (unit_log.size() != 1) begin
      check(0, $sformatf("%s: %0d unit requests, expected 1", what, unit_log.size()));
      unit_log.delete();
      return;
    end
    access = unit_log.pop_front();
    check(access.unit == unit && access.write == write_access && access.address == {address[19:2], 2'b00} &&
          (!write_access || (access.data == data && access.strobe == strobe)),
          $sformatf("%s: unit %0d %s 0x%05h 0x%08h/%h, expected unit %0d %s 0x%05h 0x%08h/%h", what, access.unit,
                    access.write ? "write" : "read", access.address, access.data, access.strobe, unit,
                    write_access ? "write" : "read", address, data, strobe));
  endtask

  task automatic test_units();
    logic [19:0] bases[`HL_UNITS][$];
    bit built[`HL_UNITS];
    logic [31:0] data;
    $display("test: unit ranges reach their unit, absent units answer SLVERR");
    bases[`HL_UNIT_CDT] = '{`HL_REG_CDT_BASE};
    bases[`HL_UNIT_MSR] = '{`HL_REG_MSR_BASE};
    bases[`HL_UNIT_HST] = '{`HL_REG_HST_BASE, `HL_REG_BIN_BASE};
    bases[`HL_UNIT_WND] = '{`HL_REG_WND_BASE};
    built = '{1, 1, HAS_HST != 0, HAS_WND != 0};
    unit_log.delete();
    for (int round = 0; round < 40; round++) begin
      int unit;
      logic [19:0] base;
      int span;
      logic [19:0] address;
      logic [31:0] value;
      logic [3:0] strobe;
      logic [1:0] response;
      unit = $urandom % `HL_UNITS;
      base = bases[unit][$urandom % bases[unit].size()];
      span = (base == `HL_REG_BIN_BASE) ? `HL_REG_BIN_SPAN :
             (unit == `HL_UNIT_CDT) ? `HL_REG_CDT_SPAN : (unit == `HL_UNIT_MSR) ? `HL_REG_MSR_SPAN :
             (unit == `HL_UNIT_HST) ? `HL_REG_HST_SPAN : `HL_REG_WND_SPAN;
      address = base | (20'($urandom) & ((20'd1 << span) - 1) & ~20'h3);
      value = $urandom;
      strobe = 4'($urandom) | 4'h1;
      if (round % 8 == 0) address[7:0] = 8'hFC;
      response = (!built[unit] || unit_refuses(address)) ? `HL_RESP_SLVERR : `HL_RESP_OKAY;
      write(address, value, strobe, response);
      if (built[unit]) unit_expect(unit, 1, address, value, strobe, "unit write");
      else check(unit_log.size() == 0, "a write reached an absent unit");
      read(address, data, response);
      if (built[unit]) begin
        unit_expect(unit, 0, address, 0, 0, "unit read");
        if (response == `HL_RESP_OKAY) begin
          check(data == unit_store[unit][{address[19:2], 2'b00}],
                $sformatf("unit read 0x%05h returned 0x%08h, expected 0x%08h", address, data,
                          unit_store[unit][{address[19:2], 2'b00}]));
        end
      end else begin
        check(unit_log.size() == 0, "a read reached an absent unit");
      end
    end

    // A write and a read to the units at once, each answered once
    unit_log.delete();
    fork
      write(`HL_REG_MSR_BASE | 20'h10, 32'h1234_5678);
      read(`HL_REG_CDT_BASE | 20'h10, data);
    join
    check(unit_log.size() == 2, $sformatf("%0d unit requests for a write and a read at once", unit_log.size()));
    unit_log.delete();

    // Interrupt causes of the units
    write(`HL_REG_IRQ_STATUS, 32'h7FFF);
    @(posedge clk);
    cal_done_event <= 1;
    cal_timeout_event <= 1;
    cal_error_event <= 1;
    measure_event <= 1;
    histogram_event <= 1;
    wander_event <= 1;
    @(posedge clk);
    cal_done_event <= 0;
    cal_timeout_event <= 0;
    cal_error_event <= 0;
    measure_event <= 0;
    histogram_event <= 0;
    wander_event <= 0;
    read_expect(`HL_REG_IRQ_STATUS, 32'h7E00, "IRQ_STATUS after the unit causes");
    write(`HL_REG_IRQ_STATUS, 32'h7E00);

    // Proposed offsets land in the shadow offsets of the masked channels
    @(posedge clk);
    offset_load <= 1;
    offset_load_mask <= CHANNELS'(1);
    for (int channel = 0; channel < CHANNELS; channel++) proposed_offset[channel*16+:16] <= 16'hA000 + 16'(channel);
    @(posedge clk);
    offset_load <= 0;
    read_expect(channel_address(0, `HL_CH_OFFSET), 32'hA000, "CH_OFFSET of channel 0 after an offset load");
    model[channel_address(0, `HL_CH_OFFSET)] = 32'hA000;
    if (CHANNELS > 1) begin
      read_expect(channel_address(1, `HL_CH_OFFSET), model[channel_address(1, `HL_CH_OFFSET)],
                  "CH_OFFSET of an unmasked channel after an offset load");
    end

    // Calibration and analysis resets wait for their units
    cal_resets_seen = 0;
    analysis_resets_seen = 0;
    write(`HL_REG_SOFT_RESET, 32'h8);
    check(cal_resets_seen == 1 && analysis_resets_seen == 0, "calibration soft reset pulses");
    check(write_response_cycle > unit_reset_done_cycle, "SOFT_RESET answered before the calibration unit was done");
    write(`HL_REG_SOFT_RESET, 32'h10);
    check(cal_resets_seen == 1 && analysis_resets_seen == 1, "analysis soft reset pulses");
    check(write_response_cycle > unit_reset_done_cycle, "SOFT_RESET answered before the analysis units were done");
    read_expect(`HL_REG_IRQ_STATUS, 32'h100, "RESET_DONE after the unit resets");
    write(`HL_REG_IRQ_STATUS, 32'h100);

    // An access in the first cycle after the reset ends
    fork
      write(`HL_REG_SOFT_RESET, 32'h10);
      begin
        wait (analysis_soft_reset);
        @(posedge clk);
        wait (!(|unit_reset_busy));
        read(`HL_REG_MSR_BASE | 20'h10, data);
      end
    join
    check(data == 32'h1234_5678, "unit read after the analysis reset");
    unit_log.delete();
    write(`HL_REG_IRQ_STATUS, 32'h100);
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    $display("test: interrupt status, enable and same-clock set and clear");
    write(`HL_REG_IRQ_ENABLE, 32'h0);
    write(`HL_REG_IRQ_STATUS, 32'h7FFF);

    // Set each cause from its source
    @(posedge clk);
    dma_threshold_event <= 1;
    dma_timer_event <= 1;
    dma_error_event <= 1;
    loss_event <= CHANNELS'(1) << (CHANNELS - 1);
    miss_event <= 1;
    rollover_event <= 1;
    @(posedge clk);
    dma_threshold_event <= 0;
    dma_timer_event <= 0;
    dma_error_event <= 0;
    loss_event <= 0;
    miss_event <= 0;
    rollover_event <= 0;
    read_expect(`HL_REG_IRQ_STATUS, 32'h0CF, "IRQ_STATUS after events");
    repeat (3) @(posedge clk);
    check(!irq, "irq high with every cause disabled");

    // Enable one cause
    write(`HL_REG_IRQ_ENABLE, 32'h080);
    repeat (3) @(posedge clk);
    check(irq, "irq low with ROLLOVER pending and enabled");
    write(`HL_REG_IRQ_STATUS, 32'h080);
    repeat (3) @(posedge clk);
    check(!irq, "irq still high after the clear");
    read_expect(`HL_REG_IRQ_STATUS, 32'h04F, "IRQ_STATUS after clearing ROLLOVER");

    // Clear with partial strobes
    write(`HL_REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h2);
    read_expect(`HL_REG_IRQ_STATUS, 32'h04F, "IRQ_STATUS after a clear of byte 1");
    write(`HL_REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h1);
    read_expect(`HL_REG_IRQ_STATUS, 32'h000, "IRQ_STATUS after a clear of byte 0");

    // Raise LOSS in the clock the clear takes effect
    loss_event <= 0;
    fork
      write(`HL_REG_IRQ_STATUS, 32'h008);
      begin
        wait (u_dut.u_write.write_state_reg == 3'd1);
        loss_event <= 1;
        @(posedge clk);
        loss_event <= 0;
      end
    join
    read_expect(`HL_REG_IRQ_STATUS, 32'h008, "LOSS set in the clock of its clear");
    write(`HL_REG_IRQ_STATUS, 32'h008);
    read_expect(`HL_REG_IRQ_STATUS, 32'h000, "LOSS after a second clear");

    // Offset errors
    @(posedge clk);
    offset_error <= 1;
    @(posedge clk);
    offset_error <= 0;
    read_expect(`HL_REG_ERROR, 32'h1, "ERROR.OFFSET");
    read_expect(`HL_REG_IRQ_STATUS, 32'h010, "APPLY_ERROR");
    fork
      write(`HL_REG_ERROR, 32'h1);
      begin
        wait (u_dut.u_write.write_state_reg == 3'd1);
        offset_error <= CHANNELS'(1) << (CHANNELS / 2);
        @(posedge clk);
        offset_error <= 0;
      end
    join
    read_expect(`HL_REG_ERROR, 32'h1, "ERROR.OFFSET set in the clock of its clear");
    write(`HL_REG_ERROR, 32'h3);
    read_expect(`HL_REG_ERROR, 32'h0, "ERROR after clear");
    write(`HL_REG_IRQ_STATUS, 32'h7FFF);
    read_expect(`HL_REG_IRQ_STATUS, 32'h000, "IRQ_STATUS after clear");
    write(`HL_REG_IRQ_ENABLE, 32'h0);
    model[`HL_REG_IRQ_ENABLE] = 32'h0;
  endtask

  task automatic test_snapshots();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] value;
    longint start;
    $display("test: wide counter snapshots");

    // Coarse count close to a word boundary
    coarse_preset(46'h0012_FFFF_FFF0);
    for (int attempt = 0; attempt < 8; attempt++) begin
      logic [45:0] lower;
      logic [45:0] upper;
      lower = coarse_count;
      read(`HL_REG_COARSE_LO, low);
      upper = coarse_count;
      read(`HL_REG_COARSE_HI, high);
      value = {high, low};
      check(value >= 64'(lower) && value <= 64'(upper),
            $sformatf("COARSE read 0x%012h outside 0x%012h to 0x%012h", value, lower, upper));
    end

    // Channel counters, the high word from the snapshot
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        logic [47:0] expected = counters[channel][counter];
        read(channel_address(channel, 6'(8'h18 + 8 * counter)), low);
        counters[channel][counter] = counters[channel][counter] + 48'h1_0000_0000;
        read(channel_address(channel, 6'(8'h1C + 8 * counter)), high);
        check({high[15:0], low} == expected && high[31:16] == 0,
              $sformatf("channel %0d counter %0d read 0x%04h_%08h, expected 0x%012h", channel, counter,
                        high, low, expected));
      end
    end

    // Any high register returns the shared snapshot
    read(channel_address(0, 6'h20), low);
    start = 64'(counters[0][1]);
    read(channel_address(CHANNELS - 1, 6'h3C), high);
    check(high == 32'(start[47:32]), "a different channel's HI did not return the snapshot");
    read(`HL_REG_COARSE_HI, high);
    check(high == 32'(start[47:32]), "COARSE_HI did not return the channel snapshot");

    // A counter that moves while it is read
    start = cycle;
    fork
      begin
        while (cycle < start + 200) begin
          @(posedge clk);
          counters[1][3] = counters[1][3] + 48'h0_7FFF_FFFF;
        end
      end
      begin
        repeat (12) begin
          logic [47:0] lower;
          logic [47:0] upper;
          lower = counters[1][3];
          read(channel_address(1, 6'h30), low);
          upper = counters[1][3];
          read(channel_address(1, 6'h34), high);
          check({high[15:0], low} >= lower && {high[15:0], low} <= upper,
                $sformatf("moving counter read 0x%04h_%08h outside 0x%012h to 0x%012h", high[15:0], low,
                          lower, upper));
        end
      end
    join
  endtask

  task automatic test_apply();
    logic [15:0] shadow[CHANNELS][4];
    $display("test: apply copies the shadows and holds its response for every token");
    foreach (token_delay[channel]) token_delay[channel] = 3 + $urandom % 40;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int register = 0; register < 4; register++) begin
        logic [31:0] data = $urandom;
        logic [31:0] mask = (register == 0) ? 32'h0F3F : 32'hFFFF;
        write(channel_address(channel, 6'(4 * register)), data);
        shadow[channel][register] = 16'(data & mask);
        model[channel_address(channel, 6'(4 * register))] = data & mask;
      end
    end
    for (int channel = 0; channel < CHANNELS; channel++) begin
      check(pending_ctrl[channel*16+:16] == 16'h0C && pending_offset[channel*16+:16] == 0,
            $sformatf("channel %0d pending set changed before the apply", channel));
      read_expect(channel_address(channel, 6'h00), 32'(shadow[channel][0]), "CH_CTRL shadow");
    end

    apply_tokens_seen = 0;
    write(`HL_REG_APPLY, 32'h1);
    check(apply_tokens_seen == 1, $sformatf("%0d apply tokens, expected 1", apply_tokens_seen));
    check(write_response_cycle > last_token_cycle,
          $sformatf("APPLY answered in cycle %0d, last token in cycle %0d", write_response_cycle, last_token_cycle));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      check(pending_ctrl[channel*16+:16] == shadow[channel][0] && pending_offset[channel*16+:16] == shadow[channel][1]
            && pending_dead_time[channel*16+:16] == shadow[channel][2]
            && pending_divider[channel*16+:16] == shadow[channel][3],
            $sformatf("channel %0d pending set differs from its shadows", channel));
    end

    // A shadow write after the apply waits for the next one
    write(channel_address(0, 6'h04), 32'h1234);
    model[channel_address(0, 6'h04)] = 32'h1234;
    check(pending_offset[15:0] == shadow[0][1], "a shadow write after the apply reached the pending set");

    // Writes of 0 or without byte 0 send no token
    write(`HL_REG_APPLY, 32'h0);
    write(`HL_REG_APPLY, 32'h1, 4'hE);
    repeat (50) @(posedge clk);
    check(apply_tokens_seen == 1, "APPLY without bit 0 sent a token");
    read_expect(`HL_REG_APPLY, 32'h0, "APPLY reads zero");

    write(`HL_REG_APPLY, 32'h1);
    check(pending_offset[15:0] == 16'h1234, "second apply did not take the new shadow");
  endtask

  task automatic test_load();
    $display("test: coarse counter load accepted and refused");
    write(`HL_REG_LOAD_LO, 32'hDEAD_BEEF);
    write(`HL_REG_LOAD_HI, 32'hFFFF_2345);
    model[`HL_REG_LOAD_LO] = 32'hDEAD_BEEF;
    model[`HL_REG_LOAD_HI] = 32'h0000_2345;

    load_pulses = 0;
    write(`HL_REG_LOAD, 32'h1);
    repeat (2) @(posedge clk);
    check(load_pulses == 1, $sformatf("%0d load pulses, expected 1", load_pulses));
    check(load_cycle == write_accept_cycle + 2,
          $sformatf("load_valid sampled in cycle %0d, write accepted in cycle %0d", load_cycle, write_accept_cycle));
    check(loaded_value == 46'h2345_DEAD_BEEF, "load value differs");
    read_expect(`HL_REG_ERROR, 32'h0, "ERROR after an accepted load");

    // Each condition refuses the load: a busy channel, a record in the merge
    // or the stream writer, an analysis unit with a run or an event
    for (int condition = 0; condition < 4; condition++) begin
      channel_idle <= (condition == 0) ? ~(CHANNELS'(1) << (CHANNELS - 1)) : '1;
      merge_empty <= (condition != 1);
      dma_empty <= (condition != 2);
      analysis_idle <= (condition != 3);
      write(`HL_REG_LOAD, 32'h1);
      repeat (2) @(posedge clk);
      check(load_pulses == 1, $sformatf("load accepted with condition %0d", condition));
      read_expect(`HL_REG_ERROR, 32'h2, "ERROR.LOAD");
      read_expect(`HL_REG_IRQ_STATUS, 32'h020, "LOAD_ERROR");
      write(`HL_REG_ERROR, 32'h2);
      write(`HL_REG_IRQ_STATUS, 32'h020);
    end
    channel_idle <= '1;
    merge_empty <= 1;
    dma_empty <= 1;
    analysis_idle <= 1;
    write(`HL_REG_LOAD, 32'h0);
    repeat (2) @(posedge clk);
    check(load_pulses == 1, "a write of 0 to LOAD loaded the counter");
  endtask

  task automatic test_load_response();
    longint plain_clocks;
    int pulses;
    $display("test: load response waits for the loaded count, a refused load answers at once");
    write(`HL_REG_SCRATCH, model[`HL_REG_SCRATCH]);
    plain_clocks = response_clocks();

    // Accepted loads, with address and data in each order
    for (int order = ORDER_ADDRESS_FIRST; order <= ORDER_TOGETHER; order++) begin
      pulses = load_pulses;
      write(`HL_REG_LOAD, 32'h1, 4'hF, `HL_RESP_OKAY, order_t'(order));
      check(load_pulses == pulses + 1, $sformatf("load with order %0d was not accepted", order));
      check(response_clocks() >= LOAD_RESPONSE_CLOCKS,
            $sformatf("accepted load answered %0d clocks after it was accepted, expected at least %0d",
                      response_clocks(), LOAD_RESPONSE_CLOCKS));
    end
    read_expect(`HL_REG_ERROR, 32'h0, "ERROR after accepted loads");

    // Refused loads answer like any other write
    for (int condition = 0; condition < 4; condition++) begin
      pulses = load_pulses;
      channel_idle <= (condition == 0) ? ~CHANNELS'(1) : '1;
      merge_empty <= (condition != 1);
      dma_empty <= (condition != 2);
      analysis_idle <= (condition != 3);
      write(`HL_REG_LOAD, 32'h1);
      check(load_pulses == pulses, $sformatf("load accepted with condition %0d", condition));
      check(response_clocks() < LOAD_RESPONSE_CLOCKS && response_clocks() == plain_clocks,
            $sformatf("refused load answered %0d clocks after it was accepted, a plain write %0d",
                      response_clocks(), plain_clocks));
      write(`HL_REG_ERROR, 32'h2);
      write(`HL_REG_IRQ_STATUS, 32'h020);
    end
    channel_idle <= '1;
    merge_empty <= 1;
    dma_empty <= 1;
    analysis_idle <= 1;
  endtask

  task automatic test_tables();
    int written;
    int channel;
    logic [7:0] code;
    logic [7:0] windows[6] = '{8'd0, 8'd1, 8'd100, 8'd192, 8'd193, 8'd255};
    $display("test: table port with backpressure");
    wait_tables_ready();
    table_ready_percent = 30;
    table_writes.delete();
    channel = CHANNELS - 1;
    code = 8'd189;
    write(`HL_REG_TABLE_SELECT, {16'd0, code, 2'd0, 2'd3, 4'(channel)});
    for (int entry = 0; entry < 5; entry++) begin
      logic [31:0] value = $urandom;
      write(`HL_REG_TABLE_DATA, value);
      check(table_writes.size() == entry + 1, "TABLE_DATA answered before the entry was taken");
      if (table_writes.size() == entry + 1) begin
        table_write_t taken = table_writes[entry];
        check(taken.table_valid == CHANNELS'(1) << channel && taken.window_valid == 0,
              $sformatf("table write valid 0x%0h", taken.table_valid));
        check(taken.line == 2'd3 && taken.code == code && taken.value == value[12:0],
              $sformatf("table write line %0d code %0d value 0x%0h, expected %0d 0x%0h", taken.line, taken.code,
                        taken.value, code, value[12:0]));
        check(write_response_cycle > taken.taken_cycle, "TABLE_DATA answered before it was taken");
      end
      code = (code == 8'd191) ? 8'd0 : code + 1'b1;
      read_expect(`HL_REG_TABLE_SELECT, {16'd0, code, 2'd0, 2'd3, 4'(channel)}, "TABLE_SELECT after TABLE_DATA");
    end

    // Windows, with out-of-range W written as 192
    written = table_writes.size();
    write(`HL_REG_TABLE_SELECT, {16'd0, 8'd10, 2'd0, 2'd1, 4'd0});
    foreach (windows[index]) begin
      logic [7:0] window = windows[index];
      logic [4:0] guard = 5'($urandom);
      write(`HL_REG_WINDOW_DATA, {19'($urandom), guard, window});
      if (table_writes.size() == written + 1) begin
        table_write_t taken = table_writes[written];
        logic [7:0] expected = (window == 0 || window > 192) ? 8'd192 : window;
        check(taken.window_valid == 1 && taken.table_valid == 0 && taken.line == 1 &&
              taken.window == expected && taken.guard == guard,
              $sformatf("window write W %0d G %0d line %0d, expected W %0d G %0d", taken.window, taken.guard,
                        taken.line, expected, guard));
      end else begin
        check(0, "WINDOW_DATA answered before it was taken");
      end
      written = table_writes.size();
    end
    read_expect(`HL_REG_TABLE_SELECT, {16'd0, 8'd10, 2'd0, 2'd1, 4'd0}, "TABLE_SELECT after WINDOW_DATA");

    // Refused targets
    write(`HL_REG_TABLE_SELECT, {16'd0, 8'd192, 2'd0, 2'd0, 4'd0});
    write(`HL_REG_TABLE_DATA, 32'h5, 4'hF, `HL_RESP_SLVERR);
    read_expect(`HL_REG_TABLE_SELECT, {16'd0, 8'd192, 2'd0, 2'd0, 4'd0}, "TABLE_SELECT after a refused write");
    if (CHANNELS < 16) begin
      write(`HL_REG_TABLE_SELECT, {16'd0, 8'd0, 2'd0, 2'd0, 4'(CHANNELS)});
      write(`HL_REG_TABLE_DATA, 32'h5, 4'hF, `HL_RESP_SLVERR);
      write(`HL_REG_WINDOW_DATA, 32'h5, 4'hF, `HL_RESP_SLVERR);
    end
    check(table_writes.size() == written, "a refused table write reached a channel");
    write(`HL_REG_TABLE_SELECT, 32'h0);
    model[`HL_REG_TABLE_SELECT] = 0;
    table_ready_percent = 100;

    // Swap pulses
    swap_pulses = 0;
    write(`HL_REG_TABLE_SWAP, 32'hFFFF_FFFF & channel_mask());
    repeat (2) @(posedge clk);
    check(swap_pulses == 1 && swapped == CHANNELS'(channel_mask()), "TABLE_SWAP of every channel");
    write(`HL_REG_TABLE_SWAP, 32'h1);
    repeat (2) @(posedge clk);
    check(swap_pulses == 2 && swapped == 1, "TABLE_SWAP of channel 0");
    write(`HL_REG_TABLE_SWAP, 32'hFF, 4'h0);
    repeat (2) @(posedge clk);
    check(swap_pulses == 2, "TABLE_SWAP without strobes swapped");
  endtask

  task automatic test_soft_reset();
    logic [31:0] data;
    $display("test: soft resets hold their response until done");
    write(`HL_REG_IRQ_STATUS, 32'h7FFF);

    // Channels
    flush_pulses = 0;
    write(`HL_REG_SOFT_RESET, 32'h1);
    check(flush_pulses == 1, $sformatf("%0d flush pulses, expected 1", flush_pulses));
    read_expect(`HL_REG_IRQ_STATUS, 32'h100, "RESET_DONE after a channel reset");
    write(`HL_REG_IRQ_STATUS, 32'h100);

    // Stream writer, which also clears the tail
    write(`HL_REG_RING_TAIL, 32'h55);
    dma_reset_clocks = 37;
    fork
      write(`HL_REG_SOFT_RESET, 32'h2);
      begin
        wait (dma_countdown > 0);
        read_expect(`HL_REG_STATUS, {28'd0, &channel_idle, 3'b100}, "STATUS during the DMA reset");
      end
    join
    check(dma_resets_seen == 1, $sformatf("dma_soft_reset pulsed %0d times, expected once", dma_resets_seen));
    check(write_response_cycle > dma_done_cycle, "SOFT_RESET answered before soft_reset_done");
    read_expect(`HL_REG_RING_TAIL, 32'h0, "RING_TAIL after a DMA reset");
    model[`HL_REG_RING_TAIL] = 0;
    read_expect(`HL_REG_IRQ_STATUS, 32'h100, "RESET_DONE after a DMA reset");
    write(`HL_REG_IRQ_STATUS, 32'h100);

    // Tables, answered once the calibration unit is idle as well
    table_sequence_clocks = 63;
    cal_resets_seen = 0;
    fork
      write(`HL_REG_SOFT_RESET, 32'h4);
      begin
        wait (table_countdown > 0);
        read_expect(`HL_REG_STATUS, {28'd0, &channel_idle, 3'b001}, "STATUS during the table reset");
      end
    join
    check(table_resets_seen == 1, "table_reset not pulsed once");
    check(cal_resets_seen == 0, "a calibration soft reset with a table reset");
    check(&table_ready, "SOFT_RESET answered before every table was ready");
    check(write_response_cycle > unit_reset_done_cycle, "SOFT_RESET answered before the calibration unit was done");
    read_expect(`HL_REG_IRQ_STATUS, 32'h100, "RESET_DONE after a table reset");
    write(`HL_REG_IRQ_STATUS, 32'h100);

    // A table reset that stops a running calibration unit waits for its reset
    cal_unit_running = 1;
    unit_reset_clocks = 300;
    unit_reset_done_cycle = 0;
    write(`HL_REG_SOFT_RESET, 32'h4);
    check(unit_reset_done_cycle != 0 && write_response_cycle > unit_reset_done_cycle,
          "table SOFT_RESET answered before the stopped calibration unit was done");
    check(cal_resets_seen == 0, "a calibration soft reset with a table reset");
    read_expect(`HL_REG_IRQ_STATUS, 32'h100, "RESET_DONE after a table reset that stopped calibration");
    write(`HL_REG_IRQ_STATUS, 32'h100);
    cal_unit_running = 0;
    unit_reset_clocks = 30;

    // Calibration and analysis finish at once, then all bits together
    write(`HL_REG_SOFT_RESET, 32'h18);
    read_expect(`HL_REG_IRQ_STATUS, 32'h100, "RESET_DONE after calibration and analysis resets");
    write(`HL_REG_IRQ_STATUS, 32'h100);
    write(`HL_REG_SOFT_RESET, 32'h1F);
    check(flush_pulses == 2 && dma_resets_seen == 2 && table_resets_seen == 3, "combined soft reset");
    check(&table_ready && write_response_cycle > dma_done_cycle, "combined soft reset answered early");
    write(`HL_REG_IRQ_STATUS, 32'h100);
    write(`HL_REG_SOFT_RESET, 32'h0);
    write(`HL_REG_SOFT_RESET, 32'h1F, 4'h0);
    read_expect(`HL_REG_IRQ_STATUS, 32'h000, "no RESET_DONE from an empty soft reset");
    check(flush_pulses == 2, "an empty soft reset flushed");

    // The register block keeps its own registers
    foreach (registers[index]) begin
      if (registers[index].access == ACCESS_RW) begin
        read_expect(registers[index].address, model[registers[index].address], registers[index].name);
      end
    end
  endtask

  task automatic test_reset_in_traffic();
    $display("test: rst_n in the middle of a write and a read");
    fork
      begin
        logic [1:0] response;
        write_raw(`HL_REG_SCRATCH, 32'h1111_2222, 4'hF, response, ORDER_DATA_FIRST);
      end
      begin
        logic [31:0] data;
        logic [1:0] response;
        read_raw(channel_address(0, 6'h18), data, response);
      end
    join_none
    wait (s_axil_wvalid && s_axil_wready);
    @(posedge clk);
    rst_n <= 0;
    repeat (2) @(posedge clk);
    disable fork;
    s_axil_awvalid <= 0;
    s_axil_wvalid <= 0;
    s_axil_arvalid <= 0;
    s_axil_bready <= 0;
    s_axil_rready <= 0;
    repeat (2) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    foreach (registers[index]) begin
      if (registers[index].access != ACCESS_RO) model[registers[index].address] = registers[index].reset;
    end
    read_expect(`HL_REG_SCRATCH, 32'h0, "SCRATCH after reset in traffic");
    write(`HL_REG_SCRATCH, 32'h3333_4444);
    read_expect(`HL_REG_SCRATCH, 32'h3333_4444, "SCRATCH after reset in traffic");
    model[`HL_REG_SCRATCH] = 32'h3333_4444;
  endtask

  task automatic test_random(int operations);
    $display("test: %0d random accesses against the model", operations);
    repeat (operations) begin
      int index = $urandom % registers.size();
      register_t entry = registers[index];
      if (entry.access == ACCESS_RW && ($urandom % 2) == 1) begin
        logic [31:0] data = $urandom;
        logic [3:0] strobe = 4'($urandom);
        write(entry.address, data, strobe);
        model[entry.address] = (model[entry.address] & ~strobe_mask(strobe)) |
                               (data & strobe_mask(strobe) & entry.mask);
      end else if (entry.access == ACCESS_RW) begin
        read_expect(entry.address, model[entry.address], entry.name);
      end else if (entry.access == ACCESS_RO && entry.name != "COARSE_HI") begin
        read_expect(entry.address, read_only_value(entry.address), entry.name);
      end
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_hl_reg: CHANNELS=%0d HAS_HST=%0d HAS_WND=%0d HST_BANKS=%0d", CHANNELS, HAS_HST, HAS_WND,
             HST_BANKS);
    build_map();
    rst_n <= 0;
    repeat (4) @(posedge clk);
    test_first_access();
    test_reset_values();
    test_read_only();
    test_read_write();
    test_orders();
    test_outputs();
    test_unmapped();
    test_units();
    test_interrupts();
    test_snapshots();
    test_apply();
    test_load();
    test_load_response();
    test_tables();
    test_soft_reset();
    test_reset_in_traffic();
    wait_tables_ready();
    test_random(400);
    repeat (10) @(posedge clk);
    errors += u_dut.u_hl_reg_checker.failures;
    $display("tb_hl_reg: %0d checks, %0d errors, %0d assertion failures", checks, errors,
             u_dut.u_hl_reg_checker.failures);
    if (errors == 0) begin
      $display("PASS tb_hl_reg");
    end else begin
      $display("FAIL tb_hl_reg");
      $fatal(1, "tb_hl_reg failed");
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    #2ms;
    $display("FAIL tb_hl_reg: timeout");
    $fatal(1, "timeout");
  end

endmodule
