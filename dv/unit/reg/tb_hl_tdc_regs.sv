// Software register header against the register block

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_tdc_regs #(
  parameter int CHANNELS = 16,
  parameter int HAS_HST = 1,
  parameter int HAS_WND = 1,
  parameter int HST_BANKS = 4
);

  `include "hl_reg_harness.svh"

  import "DPI-C" function int hl_regs_count(int channel_block);
  import "DPI-C" function string hl_regs_name(int channel_block, int index);
  import "DPI-C" function int hl_regs_offset(int channel_block, int index);
  import "DPI-C" function int hl_regs_access(int channel_block, int index);
  import "DPI-C" function int hl_regs_reset(int channel_block, int index);
  import "DPI-C" function int hl_regs_mask(int channel_block, int index);
  import "DPI-C" function int hl_regs_channel_address(int channel, int offset);
  import "DPI-C" function longint hl_regs_constant(string name);
  import "DPI-C" function longint hl_regs_coded_entry(int kind, longint record, int index);

  localparam int ACCESS_RW = 0;
  localparam int ACCESS_RO = 1;
  localparam int ACCESS_RO_LIVE = 2;
  localparam int ACCESS_WO = 3;
  localparam int ACCESS_W1C = 4;

  // Field names looked up in the header
  string dma_status_names[3] = '{"DMA_STATUS_RUNNING", "DMA_STATUS_STOPPED", "DMA_STATUS_IDLE"};
  string channel_status_names[5] = '{"CH_STATUS_IDLE", "CH_STATUS_VERSION", "CH_STATUS_READY", "CH_STATUS_EMPTY",
                                     "CH_STATUS_LOSS"};
  string counter_names[5] = '{"CH_ACCEPTED", "CH_FILTERED", "CH_LOST", "CH_MISS", "CH_MISSING"};
  int counter_offsets[5] = '{`HL_CH_ACCEPTED_LO, `HL_CH_FILTERED_LO, `HL_CH_LOST_LO, `HL_CH_MISS_LO, `HL_CH_MISSING_LO};
  int counter_indices[5] = '{`HL_COUNTER_ACCEPTED, `HL_COUNTER_FILTERED, `HL_COUNTER_LOST, `HL_COUNTER_MISS,
                             `HL_COUNTER_MISSING};

  // Constant from the header by name
  function automatic logic [31:0] header(string name);
    longint value = hl_regs_constant(name);
    checks++;
    if (value < 0) begin
      errors++;
      $error("header constant %s is missing", name);
      return '0;
    end
    return value[31:0];
  endfunction

  function automatic logic [31:0] channel_mask();
    return (CHANNELS == 32) ? 32'hFFFF_FFFF : (32'd1 << CHANNELS) - 1;
  endfunction

  function automatic logic [19:0] register_address(int channel_block, int index, int channel);
    if (channel_block) return 20'(hl_regs_channel_address(channel, hl_regs_offset(1, index)));
    return 20'(hl_regs_offset(0, index));
  endfunction

  // Bits the build implements beyond the header's mask
  function automatic logic [31:0] build_mask(string name, logic [31:0] mask);
    if (name == "CAL_SELECT") return mask & channel_mask();
    return mask;
  endfunction

  // Pulse one interrupt source for a clock
  task automatic pulse(string source);
    @(posedge clk);
    case (source)
      "threshold": dma_threshold_event <= 1;
      "timer": dma_timer_event <= 1;
      "dma_error": dma_error_event <= 1;
      "loss": loss_event <= 1;
      "offset": offset_error <= 1;
      "miss": miss_event <= 1;
      "rollover": rollover_event <= 1;
      default: check(0, {"unknown source ", source});
    endcase
    @(posedge clk);
    dma_threshold_event <= 0;
    dma_timer_event <= 0;
    dma_error_event <= 0;
    loss_event <= 0;
    offset_error <= 0;
    miss_event <= 0;
    rollover_event <= 0;
    @(posedge clk);
  endtask

  task automatic clear_interrupts();
    write(20'(`HL_REG_IRQ_STATUS), header("IRQ_CAUSE_ALL"));
    write(20'(`HL_REG_ERROR), 32'hFFFF_FFFF);
  endtask

  // Every register at its offset with its reset value and access
  task automatic test_access();
    for (int channel_block = 0; channel_block < 2; channel_block++) begin
      int count = hl_regs_count(channel_block);
      $display("test: %0d %s registers from the header", count, channel_block ? "channel" : "global");
      for (int channel = 0; channel < (channel_block ? CHANNELS : 1); channel++) begin
        for (int index = 0; index < count; index++) begin
          string name = hl_regs_name(channel_block, index);
          logic [19:0] address = register_address(channel_block, index, channel);
          int access = hl_regs_access(channel_block, index);
          logic [31:0] reset = hl_regs_reset(channel_block, index);
          logic [31:0] mask = build_mask(name, hl_regs_mask(channel_block, index));
          logic [31:0] first;
          logic [31:0] second;
          logic [31:0] data;
          case (access)
            ACCESS_RW: begin
              read_expect(address, reset, {name, " reset value"});
              write(address, 32'hFFFF_FFFF);
              read_expect(address, mask, {name, " after writing ones"});
              data = $urandom;
              write(address, data);
              read_expect(address, data & mask, {name, " after a random write"});
              write(address, reset);
              read_expect(address, reset, {name, " restored"});
            end
            ACCESS_RO: begin
              read(address, first);
              write(address, ~first);
              read(address, second);
              check(first == second, $sformatf("%s changed by a write: 0x%08h to 0x%08h", name, first, second));
            end
            ACCESS_RO_LIVE: begin
              write(address, $urandom);
              read(address, data);
            end
            ACCESS_WO: begin
              write(address, 32'h0);
              read_expect(address, 32'h0, {name, " reads zero"});
            end
            ACCESS_W1C: begin
              read_expect(address, 32'h0, {name, " reset value"});
              write(address, 32'hFFFF_FFFF);
              read_expect(address, 32'h0, {name, " after writing ones"});
            end
            default: check(0, $sformatf("%s has unknown access %0d", name, access));
          endcase
        end
      end
    end
  endtask

  // Addresses the header does not name answer SLVERR
  task automatic test_decode();
    bit named[int];
    logic [31:0] data;
    $display("test: every global word not in the header answers SLVERR");
    for (int index = 0; index < hl_regs_count(0); index++) named[hl_regs_offset(0, index)] = 1;
    for (int address = 0; address < header("CH_BASE"); address += 4) begin
      logic [1:0] expected = named.exists(address) ? `HL_RESP_OKAY : `HL_RESP_SLVERR;
      read(20'(address), data, expected);
      if (!named.exists(address)) write(20'(address), 32'hFFFF_FFFF, 4'hF, `HL_RESP_SLVERR);
    end
    $display("test: channel blocks above the build and the analysis range answer SLVERR");
    for (int channel = CHANNELS; channel <= 16; channel++) begin
      for (int index = 0; index < hl_regs_count(1); index++) begin
        logic [19:0] address = register_address(1, index, channel);
        read(address, data, `HL_RESP_SLVERR);
        write(address, 32'hFFFF_FFFF, 4'hF, `HL_RESP_SLVERR);
      end
    end
    $display("test: unit bases reach their units, the gaps between them answer SLVERR");
    read(20'(header("CAL_BASE")), data, `HL_RESP_OKAY);
    read(20'(header("MSR_BASE") + 7 * header("MSR_STRIDE")), data, `HL_RESP_OKAY);
    read(20'(header("HST_BASE")), data, HAS_HST != 0 ? `HL_RESP_OKAY : `HL_RESP_SLVERR);
    read(20'(header("BIN_BASE") + 3 * header("BIN_BANK_STRIDE")), data,
         HAS_HST != 0 ? `HL_RESP_OKAY : `HL_RESP_SLVERR);
    read(20'(header("WND_BASE")), data, HAS_WND != 0 ? `HL_RESP_OKAY : `HL_RESP_SLVERR);
    read(20'(header("CAL_BASE") + 32'h100), data, `HL_RESP_SLVERR);
    write(20'(header("CAL_BASE") + 32'h100), 32'h1, 4'hF, `HL_RESP_SLVERR);
    read(20'(header("WND_BASE") + 32'h100), data, `HL_RESP_SLVERR);
  endtask

  task automatic test_build_id();
    logic [31:0] build;
    $display("test: BUILD_ID fields");
    read(20'(`HL_REG_BUILD_ID), build);
    check((build & header("BUILD_MAGIC_MASK")) >> header("BUILD_MAGIC_SHIFT") == header("BUILD_MAGIC"), "BUILD_ID magic");
    check((build & header("BUILD_VERSION_MASK")) >> header("BUILD_VERSION_SHIFT") == header("BUILD_VERSION"),
          "BUILD_ID version");
    check((build & header("BUILD_MAJOR_MASK")) >> header("BUILD_MAJOR_SHIFT") == header("BUILD_VERSION_MAJOR") &&
          (build & header("BUILD_MINOR_MASK")) >> header("BUILD_MINOR_SHIFT") == header("BUILD_VERSION_MINOR"),
          "BUILD_ID release 1.1");
    check(header("BUILD_VERSION_MAJOR") == 1 && header("BUILD_VERSION_MINOR") == 1, "header release 1.1");
    check((build & header("BUILD_CHANNELS_MASK")) >> header("BUILD_CHANNELS_SHIFT") == CHANNELS, "BUILD_ID channels");
    check(((build & header("BUILD_HAS_HST")) != 0) == (HAS_HST != 0), "BUILD_ID HAS_HST");
    check(((build & header("BUILD_HAS_WND")) != 0) == (HAS_WND != 0), "BUILD_ID HAS_WND");
    check((build & header("BUILD_HST_BANKS_MASK")) >> header("BUILD_HST_BANKS_SHIFT") == HST_BANKS,
          "BUILD_ID histogram banks");
  endtask

  // Interrupt and error bits against the sources that set them
  task automatic expect_interrupt(string name, string error_name = "");
    read_expect(20'(`HL_REG_IRQ_STATUS), header(name), name);
    if (error_name != "") read_expect(20'(`HL_REG_ERROR), header(error_name), error_name);
    clear_interrupts();
  endtask

  task automatic test_interrupts();
    $display("test: interrupt and error bits");
    clear_interrupts();
    pulse("threshold");
    expect_interrupt("IRQ_CAUSE_THRESHOLD");
    pulse("timer");
    expect_interrupt("IRQ_CAUSE_TIMER");
    pulse("dma_error");
    expect_interrupt("IRQ_CAUSE_DMA_ERROR");
    pulse("loss");
    expect_interrupt("IRQ_CAUSE_LOSS");
    pulse("offset");
    expect_interrupt("IRQ_CAUSE_APPLY_ERROR", "ERROR_OFFSET");
    merge_empty <= 0;
    write(20'(`HL_REG_LOAD), header("LOAD_COUNTER"));
    merge_empty <= 1;
    expect_interrupt("IRQ_CAUSE_LOAD_ERROR", "ERROR_LOAD");
    pulse("miss");
    expect_interrupt("IRQ_CAUSE_WINDOW_MISS");
    pulse("rollover");
    expect_interrupt("IRQ_CAUSE_ROLLOVER");
    write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_ANALYSIS"));
    expect_interrupt("IRQ_CAUSE_RESET_DONE");

    write(20'(`HL_REG_IRQ_ENABLE), header("IRQ_CAUSE_LOSS"));
    pulse("loss");
    repeat (2) @(posedge clk);
    check(irq, "irq low with IRQ_LOSS enabled and set");
    clear_interrupts();
    repeat (2) @(posedge clk);
    check(!irq, "irq high after clearing IRQ_LOSS");
    write(20'(`HL_REG_IRQ_ENABLE), 32'h0);
  endtask

  task automatic test_commands();
    int previous;
    $display("test: command bits");
    previous = apply_tokens_seen;
    write(20'(`HL_REG_APPLY), header("APPLY_TOKEN"));
    check(apply_tokens_seen == previous + 1, "APPLY_TOKEN sent no token");

    previous = load_pulses;
    write(20'(`HL_REG_LOAD), header("LOAD_COUNTER"));
    repeat (2) @(posedge clk);
    check(load_pulses == previous + 1, "LOAD_COUNTER did not load");

    previous = flush_pulses;
    write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_CHANNELS"));
    check(flush_pulses == previous + 1, "SOFT_RESET_CHANNELS did not flush");
    previous = dma_resets_seen;
    write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_DMA"));
    check(dma_resets_seen == previous + 1, "SOFT_RESET_DMA did not reset the stream writer");
    previous = table_resets_seen;
    write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_TABLES"));
    check(table_resets_seen == previous + 1, "SOFT_RESET_TABLES did not reset the tables");
    write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_CALIBRATION"));
    read_expect(20'(`HL_REG_IRQ_STATUS), header("IRQ_CAUSE_RESET_DONE"), "SOFT_RESET_CALIBRATION");
    clear_interrupts();

    write(20'(`HL_REG_DMA_CTRL), header("DMA_CTRL_ENABLE"));
    check(dma_enable, "DMA_CTRL_ENABLE did not enable");
    previous = dma_flush_pulses;
    write(20'(`HL_REG_DMA_CTRL), header("DMA_CTRL_ENABLE") | header("DMA_CTRL_FLUSH"));
    repeat (2) @(posedge clk);
    check(dma_flush_pulses == previous + 1, "DMA_CTRL_FLUSH did not flush");
    write(20'(`HL_REG_DMA_CTRL), 32'h0);

    previous = swap_pulses;
    write(20'(`HL_REG_TABLE_SWAP), 32'h1 << (CHANNELS - 1));
    repeat (2) @(posedge clk);
    check(swap_pulses == previous + 1 && swapped == CHANNELS'(1) << (CHANNELS - 1), "TABLE_SWAP bit of the last channel");
  endtask

  task automatic test_status();
    $display("test: status fields");
    channel_idle <= '1;
    @(posedge clk);
    read_expect(20'(`HL_REG_STATUS), header("STATUS_ALL_IDLE"), "STATUS_ALL_IDLE");
    channel_idle <= '0;
    fork
      write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_DMA"));
      begin
        wait (dma_countdown > 0);
        read_expect(20'(`HL_REG_STATUS), header("STATUS_DMA_RESET"), "STATUS_DMA_RESET");
      end
    join
    fork
      write(20'(`HL_REG_SOFT_RESET), header("SOFT_RESET_TABLES"));
      begin
        wait (table_countdown > 0);
        read_expect(20'(`HL_REG_STATUS), header("STATUS_TABLE_BUSY"), "STATUS_TABLE_BUSY");
      end
    join
    channel_idle <= '1;
    clear_interrupts();

    // Stream writer status
    foreach (dma_status_names[index]) begin
      {dma_outstanding_none, dma_error_response, dma_stopped, dma_running} <= '0;
      case (index)
        0: dma_running <= 1;
        1: dma_stopped <= 1;
        2: dma_outstanding_none <= 1;
        default: ;
      endcase
      @(posedge clk);
      read_expect(20'(`HL_REG_DMA_STATUS), header(dma_status_names[index]), dma_status_names[index]);
    end
    dma_outstanding_none <= 0;
    dma_error_response <= `HL_RESP_DECERR;
    @(posedge clk);
    read_expect(20'(`HL_REG_DMA_STATUS), 32'(`HL_RESP_DECERR) << header("DMA_STATUS_RESPONSE_SHIFT") &
                header("DMA_STATUS_RESPONSE_MASK"), "DMA_STATUS_RESPONSE");
    dma_outstanding_none <= 1;

    // Channel status, one source at a time
    for (int field = 0; field < 5; field++) begin
      int channel = $urandom % CHANNELS;
      channel_idle <= '0;
      active_version <= '0;
      queue_empty <= '0;
      loss_pending <= '0;
      case (field)
        0: channel_idle[channel] <= 1;
        1: active_version[channel] <= 1;
        3: queue_empty[channel] <= 1;
        4: loss_pending[channel] <= 1;
        default: ;
      endcase
      @(posedge clk);
      read_expect(20'(hl_regs_channel_address(channel, `HL_CH_STATUS)),
                  header(channel_status_names[field]) | header("CH_STATUS_READY"), channel_status_names[field]);
    end
    channel_idle <= '1;
    queue_empty <= '1;
    queue_level <= '1;
    @(posedge clk);
    read_expect(20'(hl_regs_channel_address(CHANNELS - 1, `HL_CH_QUEUE_LEVEL)), header("CH_QUEUE_LEVEL_MASK"),
                "CH_QUEUE_LEVEL_MASK");
    queue_level <= '0;
  endtask

  task automatic test_table_fields();
    int channel = CHANNELS - 1;
    logic [31:0] select;
    $display("test: table port fields");
    wait_tables_ready();
    table_writes.delete();
    select = (channel << header("TABLE_SELECT_CHANNEL_SHIFT")) & header("TABLE_SELECT_CHANNEL_MASK") |
             (2 << header("TABLE_SELECT_LINE_SHIFT")) & header("TABLE_SELECT_LINE_MASK") |
             ((header("TABLE_CODES") - 1) << header("TABLE_SELECT_CODE_SHIFT")) & header("TABLE_SELECT_CODE_MASK");
    write(20'(`HL_REG_TABLE_SELECT), select);
    write(20'(`HL_REG_TABLE_DATA), header("TABLE_DATA_MASK"));
    write(20'(`HL_REG_WINDOW_DATA), (header("WINDOW_MAX") - 1) << header("WINDOW_DATA_W_SHIFT") |
                                      header("WINDOW_DATA_G_MASK"));
    check(table_writes.size() == 2, "table and window writes not seen");
    if (table_writes.size() == 2) begin
      check(table_writes[0].table_valid == CHANNELS'(1) << channel, "TABLE_SELECT channel field");
      check(table_writes[0].line == 2, "TABLE_SELECT line field");
      check(table_writes[0].code == header("TABLE_CODES") - 1, "TABLE_SELECT code field");
      check(table_writes[0].value == header("TABLE_DATA_MASK"), "TABLE_DATA mask");
      check(table_writes[1].window == header("WINDOW_MAX") - 1, "WINDOW_DATA W field");
      check(table_writes[1].guard == header("WINDOW_DATA_G_MASK") >> header("WINDOW_DATA_G_SHIFT"),
            "WINDOW_DATA G field");
    end
    read_expect(20'(`HL_REG_TABLE_SELECT), select & ~header("TABLE_SELECT_CODE_MASK"), "code wraps to 0");
    write(20'(`HL_REG_TABLE_SELECT), 32'h0);
  endtask

  task automatic test_channel_fields();
    int channel = CHANNELS / 2;
    logic [15:0] control;
    logic [31:0] low;
    logic [31:0] high;
    $display("test: channel control fields and counters");
    write(20'(hl_regs_channel_address(channel, `HL_CH_CTRL)),
          header("CH_CTRL_ENABLE") | header("CH_CTRL_STREAM") | header("CH_CTRL_GATE_ENABLE") |
          (32'd9 << header("CH_CTRL_GATE_SHIFT")) & header("CH_CTRL_GATE_MASK"));
    write(20'(`HL_REG_APPLY), header("APPLY_TOKEN"));
    control = pending_ctrl[channel*16+:16];
    check(control[`HL_CTRL_ENABLE] && control[`HL_CTRL_STREAM] && !control[`HL_CTRL_RISING] &&
          !control[`HL_CTRL_FALLING] && control[`HL_CTRL_GATE_ENABLE] && !control[`HL_CTRL_GATE_LEVEL] &&
          control[`HL_CTRL_GATE_MSB:`HL_CTRL_GATE_LSB] == 9, $sformatf("CH_CTRL fields gave 0x%04h", control));
    write(20'(hl_regs_channel_address(channel, `HL_CH_CTRL)),
          header("CH_CTRL_RISING") | header("CH_CTRL_FALLING") | header("CH_CTRL_GATE_LEVEL"));
    write(20'(`HL_REG_APPLY), header("APPLY_TOKEN"));
    control = pending_ctrl[channel*16+:16];
    check(!control[`HL_CTRL_ENABLE] && control[`HL_CTRL_RISING] && control[`HL_CTRL_FALLING] &&
          control[`HL_CTRL_GATE_LEVEL], $sformatf("CH_CTRL fields gave 0x%04h", control));

    foreach (counter_names[counter]) begin
      read(20'(hl_regs_channel_address(channel, counter_offsets[counter])), low);
      read(20'(hl_regs_channel_address(channel, counter_offsets[counter] + 4)), high);
      check({high & header("CH_COUNTER_HI_MASK"), low} == 64'(counters[channel][counter_indices[counter]]),
            $sformatf("%s of channel %0d", counter_names[counter], channel));
    end
    coarse_preset(46'h3FFF_FFFF_0000);
    read(20'(`HL_REG_COARSE_LO), low);
    read(20'(`HL_REG_COARSE_HI), high);
    check(high == header("COARSE_HI_MASK"), $sformatf("COARSE_HI mask, read 0x%08h", high));
  endtask

  // Coded stream records against the numbers of the specification
  task automatic test_coded_records();
    logic [63:0] triple = 64'hB07F_FF14_0008_C3E8;
    logic [63:0] pair = 64'hC800_0019_2200_4000;
    logic [63:0] single = 64'hD000_0000_0900_0014;
    $display("test: coded record kinds and entry fields");
    check(header("STREAM_CTRL") == 32'h70 && header("STREAM_CTRL_RESET") == 0 &&
          header("STREAM_CTRL_COMPRESS") == 32'h1 && header("STREAM_CTRL_MASK") == 32'h1, "STREAM_CTRL");
    check(header("REC_KIND_SHIFT") == 60 && header("REC_KIND_ROLLOVER") == 1 && header("REC_KIND_OVERFLOW") == 2 &&
          header("REC_KIND_TRIPLE") == 3 && header("REC_KIND_PAIR") == 4 && header("REC_KIND_SINGLE") == 5,
          "record kinds");
    check(header("REC_TRIPLE_ENTRIES") == 3 && header("REC_TRIPLE_ENTRY_BITS") == 20 &&
          header("REC_TRIPLE_ENTRY_MASK") == 32'hF_FFFF && header("REC_TRIPLE_DELTA_MASK") == 32'h3FFF &&
          header("REC_TRIPLE_CHANNEL_SHIFT") == 14 && header("REC_TRIPLE_CHANNEL_MASK") == 32'h7_C000 &&
          header("REC_TRIPLE_FALLING") == 32'h8_0000, "triple entry fields");
    check(header("REC_PAIR_ENTRIES") == 2 && header("REC_SINGLE_ENTRIES") == 1 && header("REC_PAIR_ENTRY_BITS") == 30 &&
          header("REC_PAIR_ENTRY_MASK") == 32'h3FFF_FFFF && header("REC_PAIR_DELTA_MASK") == 32'hFF_FFFF &&
          header("REC_PAIR_CHANNEL_SHIFT") == 24 && header("REC_PAIR_CHANNEL_MASK") == 32'h1F00_0000 &&
          header("REC_PAIR_FALLING") == 32'h2000_0000, "pair entry fields");
    check(header("CODED_SHORT_LIMIT") == 32'h4000 && header("CODED_LONG_LIMIT") == 32'h100_0000 &&
          header("ANCHOR_BLOCK_RECORDS") == 32, "coding limits");

    // Entries of the specification's example, earliest in the lowest bits
    check(hl_regs_coded_entry(3, triple, 0) == 64'h8_C3E8 && hl_regs_coded_entry(3, triple, 1) == 64'h1_4000 &&
          hl_regs_coded_entry(3, triple, 2) == 64'h0_7FFF, "triple entries");
    check(hl_regs_coded_entry(4, pair, 0) == 64'h2200_4000 && hl_regs_coded_entry(4, pair, 1) == 64'h2000_0064,
          "pair entries");
    check(hl_regs_coded_entry(5, single, 0) == 64'h0900_0014 && hl_regs_coded_entry(5, single, 1) == 0,
          "single entry");
  endtask

  initial begin
    $display("tb_hl_tdc_regs: CHANNELS=%0d", CHANNELS);
    rst_n <= 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    wait_tables_ready();

    // Offsets of the header agree with the header's own channel macro
    foreach (counter_names[counter]) begin
      check(hl_regs_channel_address(1, counter_offsets[counter]) ==
            header("CH_BASE") + header("CH_STRIDE") + counter_offsets[counter], "HL_TDC_CH macro");
    end

    test_access();
    test_decode();
    test_build_id();
    test_interrupts();
    test_commands();
    test_status();
    test_table_fields();
    test_channel_fields();
    test_coded_records();
    repeat (10) @(posedge clk);
    errors += u_dut.u_hl_reg_checker.failures;
    $display("tb_hl_tdc_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS tb_hl_tdc_regs");
    end else begin
      $display("FAIL tb_hl_tdc_regs");
      $fatal(1, "tb_hl_tdc_regs failed");
    end
    $finish;
  end

  initial begin
    #4ms;
    $display("FAIL tb_hl_tdc_regs: timeout");
    $fatal(1, "timeout");
  end

endmodule
