// Host driver and memory model self-check

`timescale 1ps/1fs

`include "hl_defs.vh"

module tb_hl_axi_env;

  localparam real PERIOD = 1.0e6 / 480.0;
  localparam int  REGISTERS = 16;
  localparam logic [63:0] RING_BASE = 64'h0000_0012_3400_0000;
  localparam int  RING_LOG2 = 13;
  localparam int  BURSTS = 400;

  logic clk = 0;
  logic rst_n = 0;

  always #(PERIOD / 2.0) clk = !clk;

  // AXI4-Lite
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [19:0] s_axil_awaddr;
  logic [2:0]  s_axil_awprot;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0]  s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [19:0] s_axil_araddr;
  logic [2:0]  s_axil_arprot;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;

  int errors = 0;

  `include "hl_axil_host_instance.svh"

  `include "hl_axi_mem_instance.svh"

  // Register responder with random stalls
  logic [31:0] registers [REGISTERS];
  logic        have_address;
  logic        have_data;
  logic [19:0] write_address;
  logic [31:0] write_data;
  logic [3:0]  write_strobe;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axil_awready <= 0;
      s_axil_wready <= 0;
      s_axil_bvalid <= 0;
      s_axil_bresp <= 0;
      s_axil_arready <= 0;
      s_axil_rvalid <= 0;
      s_axil_rdata <= 0;
      s_axil_rresp <= 0;
      have_address <= 0;
      have_data <= 0;
      foreach (registers[index]) registers[index] <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        have_address <= 1;
        write_address <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        have_data <= 1;
        write_data <= s_axil_wdata;
        write_strobe <= s_axil_wstrb;
      end
      s_axil_awready <= !have_address && !(s_axil_awvalid && s_axil_awready) && ($urandom % 3 != 0);
      s_axil_wready <= !have_data && !(s_axil_wvalid && s_axil_wready) && ($urandom % 3 != 0);
      if (have_address && have_data && !s_axil_bvalid) begin
        if (write_address < 20'(4 * REGISTERS)) begin
          for (int lane = 0; lane < 4; lane++)
            if (write_strobe[lane]) registers[write_address[5:2]][8*lane +: 8] <= write_data[8*lane +: 8];
          s_axil_bresp <= `HL_RESP_OKAY;
        end else begin
          s_axil_bresp <= `HL_RESP_SLVERR;
        end
        s_axil_bvalid <= 1;
        have_address <= 0;
        have_data <= 0;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 0;
      s_axil_arready <= !s_axil_rvalid && !(s_axil_arvalid && s_axil_arready) && ($urandom % 2 == 0);
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rvalid <= 1;
        s_axil_rdata <= (s_axil_araddr < 20'(4 * REGISTERS)) ? registers[s_axil_araddr[5:2]] : 32'hBAD0_BAD0;
        s_axil_rresp <= (s_axil_araddr < 20'(4 * REGISTERS)) ? `HL_RESP_OKAY : `HL_RESP_SLVERR;
      end
      if (s_axil_rvalid && s_axil_rready) s_axil_rvalid <= 0;
    end
  end

  // Burst writer standing in for the stream writer
  logic [63:0] expected [longint];
  longint      issue_cycle [$];
  longint      response_count = 0;
  longint      error_count = 0;
  int          min_latency = 1 << 30;
  int          max_latency = 0;
  longint      cycle = 0;

  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n && m_axi_bvalid && m_axi_bready) begin
      automatic int latency = int'(cycle - issue_cycle.pop_front());
      response_count++;
      if (m_axi_bresp != `HL_RESP_OKAY) error_count++;
      if (latency < min_latency) min_latency = latency;
      if (latency > max_latency) max_latency = latency;
    end
  end

  task automatic write_burst(longint number);
    logic [63:0] address;
    int first;
    int count;
    logic [63:0] record;
    first = (number * 32) % 1024 + ((number % 7 == 3) ? 1 : 0);
    count = (number % 5 == 4 || number % 7 == 3) ? 1 + $urandom % 31 : 32;
    if (first % 32 + count > 32) count = 32 - first % 32;
    address = RING_BASE + 64'(8 * first);
    @(negedge clk);
    while (u_memory.outstanding >= 16) @(negedge clk);
    m_axi_awvalid = 1;
    m_axi_awaddr = address;
    m_axi_awlen = 8'((first % 2 + count + 1) / 2 - 1);
    while (!m_axi_awready) @(negedge clk);
    @(negedge clk);
    m_axi_awvalid = 0;
    for (int beat = 0; beat < (first % 2 + count + 1) / 2; beat++) begin
      logic [127:0] data;
      logic [15:0]  strobe = '0;
      for (int half = 0; half < 2; half++) begin
        int slot = (first & ~1) + 2 * beat + half;
        record = {$urandom, $urandom};
        data[64*half +: 64] = record;
        if (slot >= first && slot < first + count) begin
          strobe[8*half +: 8] = 8'hFF;
          if (number != 37) expected[longint'((RING_BASE >> 3) + 64'(slot))] = record;
        end
      end
      m_axi_wvalid = 1;
      m_axi_wdata = data;
      m_axi_wstrb = strobe;
      m_axi_wlast = (beat == (first % 2 + count + 1) / 2 - 1);
      while (!m_axi_wready) @(negedge clk);
      @(negedge clk);
      m_axi_wvalid = 0;
      m_axi_wlast = 0;
    end
    issue_cycle.push_back(cycle);
  endtask

  initial begin
    automatic int seed = 1;
    automatic logic [31:0] model [REGISTERS];
    logic [31:0] value;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("axi env: self-check, seed %0d", seed);

    // Hold the write bus idle until the burst writer drives it
    m_axi_awvalid = 0;
    m_axi_awid = '0;
    m_axi_awaddr = '0;
    m_axi_awlen = '0;
    m_axi_awsize = 3'b100;
    m_axi_awburst = 2'b01;
    m_axi_awlock = 0;
    m_axi_awcache = 4'b0011;
    m_axi_awprot = '0;
    m_axi_awqos = '0;
    m_axi_wvalid = 0;
    m_axi_wdata = '0;
    m_axi_wstrb = '0;
    m_axi_wlast = 0;
    m_axi_bready = 1;

    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // Registers through the driver
    $display("axi env: register writes and reads");
    foreach (model[index]) model[index] = 0;
    for (int step = 0; step < 300; step++) begin
      automatic int index = $urandom % REGISTERS;
      automatic logic [3:0] strobe = ($urandom % 4 == 0) ? 4'($urandom) : 4'hF;
      value = $urandom;
      if ($urandom % 2) begin
        u_host.write(20'(4 * index), value, `HL_RESP_OKAY, strobe);
        for (int lane = 0; lane < 4; lane++) if (strobe[lane]) model[index][8*lane +: 8] = value[8*lane +: 8];
      end else begin
        u_host.read(20'(4 * index), value);
        if (value !== model[index]) begin
          errors++;
          $error("register %0d read 0x%08h, expected 0x%08h", index, value, model[index]);
        end
      end
    end
    u_host.write(20'h00400, 32'h1, `HL_RESP_SLVERR);
    u_host.read(20'h00400, value, `HL_RESP_SLVERR);

    // Bursts into the memory model
    $display("axi env: %0d bursts with random ready and latency", BURSTS);
    u_memory.set_ring(RING_BASE, RING_LOG2);
    u_memory.awready_percent = 70;
    u_memory.wready_percent = 80;
    u_memory.error_burst = 37;
    for (longint number = 0; number < BURSTS; number++) write_burst(number);
    while (response_count < BURSTS) @(negedge clk);

    // Check contents, latency and the injected error
    foreach (expected[key]) begin
      automatic logic [63:0] observed = u_memory.read64(64'(key) << 3);
      if (observed !== expected[key]) begin
        errors++;
        if (errors < 10) $error("record at 0x%h read 0x%h, expected 0x%h", key << 3, observed, expected[key]);
      end
    end
    $display("axi env: %0d records checked, latency %0d to %0d clocks, %0d error responses, %0d outstanding at most",
             expected.size(), min_latency, max_latency, error_count, u_memory.peak_outstanding);
    // Responses keep burst order, so a short latency can wait behind a long one
    if (min_latency < 100 || max_latency > 400 + 16) begin
      errors++;
      $error("burst latency %0d to %0d outside 100 to 416 clocks", min_latency, max_latency);
    end
    if (error_count != 1) begin
      errors++;
      $error("%0d error responses, expected 1", error_count);
    end
    if (u_memory.peak_outstanding < 8) begin
      errors++;
      $error("only %0d bursts outstanding at most", u_memory.peak_outstanding);
    end

    errors += u_host.errors + u_memory.errors;
    if (errors == 0) $display("PASS tb_hl_axi_env");
    else $display("FAIL tb_hl_axi_env: %0d errors", errors);
    if (errors != 0) $fatal(1, "axi env self-check failed");
    $finish;
  end

  initial begin
    #(PERIOD * 200000.0);
    $display("axi env: %0d bursts, %0d beats, %0d outstanding, %0d responses", u_memory.bursts, u_memory.beats,
             u_memory.outstanding, response_count);
    $fatal(1, "FAIL tb_hl_axi_env: watchdog");
  end

endmodule
