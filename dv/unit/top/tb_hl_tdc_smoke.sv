// Top-level smoke test

`timescale 1ns/1ps

`include "hl_defs.vh"

module tb_hl_tdc_smoke #(
  parameter int CHANNELS = 16,
  parameter int HAS_HST = 1,
  parameter int HAS_WND = 1
);

  localparam int LINES = `HL_LINES;
  localparam int TAPS = `HL_TAPS;
  localparam real PERIOD_PS = 1.0e6 / 480.0;
  localparam real TAP_PS = 16.0;
  localparam real TAP_PERIODS = TAP_PS / PERIOD_PS;
  localparam logic [63:0] RING_BASE = 64'h0000_0001_0000_0000;
  localparam int RING_LOG2 = 13;
  localparam longint TIME_TOLERANCE = 64;
  localparam int OFFSET = 1000;
  localparam logic [45:0] LOAD_VALUE = 46'h1234_5678_9ABC;

  logic clk = 0;
  logic rst_n = 0;
  int errors = 0;
  int checks = 0;

  `include "tb_hl_tdc_dut.svh"

  always #1.0416667 clk = ~clk;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // Delay lines

  // Input edges per channel, times in clock periods after edge 0
  typedef struct {
    int  channel;
    bit  falling;
    real time_periods;
  } input_edge_t;

  input_edge_t input_edges[$];
  longint edge_number = -1;

  // Input level of a channel at a time, low before its first edge
  function automatic bit input_level(int channel, real time_periods);
    bit level = 0;
    foreach (input_edges[index]) begin
      if (input_edges[index].channel == channel && input_edges[index].time_periods <= time_periods) begin
        level = !input_edges[index].falling;
      end
    end
    return level;
  endfunction

  // Tap j of sample n holds the input j + 1 tap delays before edge n
  function automatic logic [TAPS-1:0] line_sample(int channel, longint sample);
    logic [TAPS-1:0] line;
    for (int tap = 0; tap < TAPS; tap++) begin
      line[tap] = input_level(channel, real'(sample) - (tap + 1) * TAP_PERIODS);
    end
    return line;
  endfunction

  bit active_channel[CHANNELS];

  // Present sample n between edges n and n + 1
  always @(posedge clk) begin
    if (!rst_n) begin
      edge_number <= -1;
      tap_data <= '0;
    end else begin
      edge_number <= edge_number + 1;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (active_channel[channel]) begin
          automatic logic [TAPS-1:0] line = line_sample(channel, edge_number + 1);
          for (int index = 0; index < LINES; index++) begin
            tap_data[(channel*LINES+index)*TAPS+:TAPS] <= line;
          end
        end
      end
    end
  end

  // Host register access

  // Edge number at which the last write was accepted
  longint write_accept_edge;

  task automatic write(input logic [19:0] address, input logic [31:0] data);
    longint address_edge;
    longint data_edge;
    @(posedge clk);
    s_axil_awvalid <= 1;
    s_axil_awaddr <= address;
    s_axil_wvalid <= 1;
    s_axil_wdata <= data;
    s_axil_wstrb <= 4'hF;
    s_axil_bready <= 1;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        address_edge = edge_number + 1;
        s_axil_awvalid <= 0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        data_edge = edge_number + 1;
        s_axil_wvalid <= 0;
      end
    join
    write_accept_edge = (address_edge > data_edge) ? address_edge : data_edge;
    while (!s_axil_bvalid) @(posedge clk);
    check(s_axil_bresp == `HL_RESP_OKAY, $sformatf("write 0x%05h answered %0d", address, s_axil_bresp));
    s_axil_bready <= 0;
  endtask

  task automatic read(input logic [19:0] address, output logic [31:0] data);
    @(posedge clk);
    s_axil_arvalid <= 1;
    s_axil_araddr <= address;
    s_axil_rready <= 1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 0;
    while (!s_axil_rvalid) @(posedge clk);
    data = s_axil_rdata;
    check(s_axil_rresp == `HL_RESP_OKAY, $sformatf("read 0x%05h answered %0d", address, s_axil_rresp));
    s_axil_rready <= 0;
  endtask

  function automatic logic [19:0] channel_address(int channel, logic [5:0] offset);
    return `HL_REG_CHANNEL_BASE + `HL_REG_CHANNEL_STRIDE * 20'(channel) + 20'(offset);
  endfunction

  // Failures of the register block and channel checkers
  int channel_failures[CHANNELS];

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_failures
    always @(posedge clk) channel_failures[channel] = u_dut.g_channel[channel].u_channel.u_hl_channel_checker.failures;
  end

  function automatic int checker_failures();
    int total = u_dut.u_reg.u_hl_reg_checker.failures;
    foreach (channel_failures[channel]) total += channel_failures[channel];
    return total;
  endfunction

  // Test

  int stream_channels[2] = '{1, CHANNELS - 2};

  initial begin
    logic [31:0] data;
    logic [31:0] head;
    input_edge_t expected[$];
    int records;
    longint count_shift;

    $display("tb_hl_tdc_smoke: CHANNELS=%0d", CHANNELS);
    foreach (active_channel[channel]) active_channel[channel] = 0;
    s_axil_awvalid <= 0;
    s_axil_awaddr <= '0;
    s_axil_awprot <= '0;
    s_axil_wvalid <= 0;
    s_axil_wdata <= '0;
    s_axil_wstrb <= '0;
    s_axil_bready <= 0;
    s_axil_arvalid <= 0;
    s_axil_araddr <= '0;
    s_axil_arprot <= '0;
    s_axil_rready <= 0;

    // Answer every burst within a few clocks
    u_memory.latency_min = 1;
    u_memory.latency_max = 8;
    u_memory.set_ring(RING_BASE, RING_LOG2);
    rst_n <= 0;
    repeat (8) @(posedge clk);
    rst_n <= 1;

    // Identify the build
    read(`HL_REG_BUILD_ID, data);
    check(data == {8'h48, 8'h11, 5'(CHANNELS), 1'(HAS_HST), 1'(HAS_WND), 3'd4, 6'd0}, $sformatf("BUILD_ID 0x%08h", data));
    $display("smoke: BUILD_ID 0x%08h", data);

    // Wait for the table reset sequence
    do read(`HL_REG_STATUS, data); while (data[0]);
    $display("smoke: tables ready at edge %0d", edge_number);

    // Load the coarse counter, so that sample n + 4 of the accepting edge n has the loaded count
    write(`HL_REG_LOAD_LO, LOAD_VALUE[31:0]);
    write(`HL_REG_LOAD_HI, 32'(LOAD_VALUE[45:32]));
    write(`HL_REG_LOAD, 32'h1);
    count_shift = longint'(LOAD_VALUE) - (write_accept_edge + 4);
    $display("smoke: counter loaded by the write accepted at edge %0d", write_accept_edge);
    read(`HL_REG_ERROR, data);
    check(data == 0, $sformatf("ERROR 0x%0h after a load with every channel idle", data));
    begin
      logic [31:0] low;
      logic [31:0] high;
      automatic longint lower = edge_number + count_shift;
      longint count;
      read(`HL_REG_COARSE_LO, low);
      read(`HL_REG_COARSE_HI, high);
      count = longint'({high[13:0], low});
      check(count > lower && count < edge_number + count_shift,
            $sformatf("COARSE 0x%012h after the load, expected 0x%012h to 0x%012h", count, lower,
                      edge_number + count_shift));
    end

    // Ring and stream writer
    write(`HL_REG_RING_BASE_LO, RING_BASE[31:0]);
    write(`HL_REG_RING_BASE_HI, RING_BASE[63:32]);
    write(`HL_REG_RING_SIZE, RING_LOG2);
    write(`HL_REG_FLUSH_TIMEOUT, 200);
    write(`HL_REG_IRQ_THRESHOLD, 8);
    write(`HL_REG_IRQ_ENABLE, 32'(1) << `HL_IRQ_THRESHOLD);
    check(!irq, "irq high before any record");
    write(`HL_REG_DMA_CTRL, 32'h1);

    // Stream two channels, both polarities, the second with an offset taken while it is idle
    foreach (stream_channels[index]) begin
      write(channel_address(stream_channels[index], `HL_CH_CTRL), 32'h0F);
      active_channel[stream_channels[index]] = 1;
    end
    write(channel_address(stream_channels[1], `HL_CH_OFFSET), OFFSET);
    write(`HL_REG_APPLY, 32'h1);
    $display("smoke: channels %0d and %0d enabled at edge %0d", stream_channels[0], stream_channels[1], edge_number);
    read(`HL_REG_ERROR, data);
    check(data == 0, $sformatf("ERROR 0x%0h after an offset apply on an idle channel", data));

    // Clean edges, a few periods apart
    begin
      automatic real start = real'(edge_number) + 20.0;
      for (int pulse = 0; pulse < 4; pulse++) begin
        input_edges.push_back('{stream_channels[0], 0, start + 12.0 * pulse + 0.31});
        input_edges.push_back('{stream_channels[0], 1, start + 12.0 * pulse + 5.77});
        input_edges.push_back('{stream_channels[1], 0, start + 12.0 * pulse + 2.52});
        input_edges.push_back('{stream_channels[1], 1, start + 12.0 * pulse + 9.05});
      end
    end
    expected = input_edges;
    foreach (expected[index]) begin
      if (expected[index].channel == stream_channels[1]) expected[index].time_periods += OFFSET / 4096.0;
    end
    expected.sort() with (item.time_periods);

    // Let the tags drain through the merge and a partial burst
    repeat (800) @(posedge clk);
    read(`HL_REG_RING_HEAD, head);
    $display("smoke: RING_HEAD %0d after %0d bursts", head, u_memory.bursts);
    check(head == expected.size(), $sformatf("RING_HEAD %0d, expected %0d records", head, expected.size()));

    // Tags in time order with the right channel and edge
    records = (head < expected.size()) ? head : expected.size();
    for (int index = 0; index < records; index++) begin
      logic [63:0] record;
      longint expected_time;
      longint time_lsb;
      if (!u_memory.written(RING_BASE + 64'(8 * index))) begin
        check(0, $sformatf("record %0d missing from the ring", index));
        continue;
      end
      record = u_memory.read64(RING_BASE + 64'(8 * index));
      expected_time = longint'(expected[index].time_periods * 4096.0) + count_shift * 4096;
      time_lsb = longint'(record[57:0]);
      $display("smoke: record %0d 0x%016h channel %0d %s time %0d, expected %0d", index, record, record[61:58],
               record[62] ? "falling" : "rising", time_lsb, expected_time);
      check(!record[63], $sformatf("record %0d is a special record", index));
      check(int'(record[61:58]) == expected[index].channel, $sformatf("record %0d channel %0d, expected %0d", index,
                                                                record[61:58], expected[index].channel));
      check(record[62] == expected[index].falling, $sformatf("record %0d edge", index));
      check(time_lsb > expected_time - TIME_TOLERANCE && time_lsb < expected_time + TIME_TOLERANCE,
            $sformatf("record %0d time %0d, expected about %0d", index, time_lsb, expected_time));
    end

    // Counters of the first channel
    read(channel_address(stream_channels[0], `HL_CH_ACCEPTED_LO), data);
    check(data == 8, $sformatf("channel %0d accepted %0d edges, expected 8", stream_channels[0], data));

    // An offset change on a live channel is refused
    write(channel_address(stream_channels[0], `HL_CH_OFFSET), OFFSET);
    write(`HL_REG_APPLY, 32'h1);
    read(`HL_REG_ERROR, data);
    check(data == 32'h1, $sformatf("ERROR 0x%0h after an offset apply on a live channel", data));
    read(`HL_REG_IRQ_STATUS, data);
    check(data[`HL_IRQ_APPLY_ERROR], "APPLY_ERROR not raised");

    // The threshold interrupt reaches the pin and clears
    check(data[`HL_IRQ_THRESHOLD] && irq, "THRESHOLD interrupt not on irq after 16 records");
    write(`HL_REG_IRQ_STATUS, 32'h7FF);
    repeat (3) @(posedge clk);
    check(!irq, "irq still high after clearing IRQ_STATUS");

    // Calibration source select reaches its port
    write(`HL_REG_CAL_SELECT, 32'h1 << (CHANNELS - 1));
    // Give the calibration unit's output register its clock
    repeat (2) @(posedge clk);
    check(cal_select == CHANNELS'(1) << (CHANNELS - 1), "cal_select does not follow CAL_SELECT");

    repeat (2) @(posedge clk);
    errors += checker_failures() + u_memory.errors;
    $display("tb_hl_tdc_smoke: %0d checks, %0d errors, %0d assertion failures, %0d memory model errors", checks, errors,
             checker_failures(), u_memory.errors);
    if (errors == 0) begin
      $display("PASS tb_hl_tdc_smoke");
    end else begin
      $display("FAIL tb_hl_tdc_smoke");
      $fatal(1, "tb_hl_tdc_smoke failed");
    end
    $finish;
  end

  initial begin
    #200us;
    $display("FAIL tb_hl_tdc_smoke: timeout");
    $fatal(1, "timeout");
  end

endmodule
