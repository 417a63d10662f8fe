// AXI4 write memory model

`timescale 1ps/1fs

`include "hl_defs.vh"

module hl_axi_memory (
  input  logic         clk,
  input  logic         rst_n,

  input  logic         m_axi_awvalid,
  output logic         m_axi_awready,
  input  logic [3:0]   m_axi_awid,
  input  logic [63:0]  m_axi_awaddr,
  input  logic [7:0]   m_axi_awlen,
  input  logic [2:0]   m_axi_awsize,
  input  logic [1:0]   m_axi_awburst,
  input  logic         m_axi_awlock,
  input  logic [3:0]   m_axi_awcache,
  input  logic [2:0]   m_axi_awprot,
  input  logic [3:0]   m_axi_awqos,
  input  logic         m_axi_wvalid,
  output logic         m_axi_wready,
  input  logic [127:0] m_axi_wdata,
  input  logic [15:0]  m_axi_wstrb,
  input  logic         m_axi_wlast,
  output logic         m_axi_bvalid,
  input  logic         m_axi_bready,
  output logic [3:0]   m_axi_bid,
  output logic [1:0]   m_axi_bresp
);

  typedef struct {
    logic [63:0] address;
    int          beats;
    longint      number;
  } burst_t;

  typedef struct {
    logic [127:0] data [$];
    logic [15:0]  strobe [$];
  } burst_data_t;

  typedef struct {
    longint      due;
    logic [1:0]  response;
    logic [63:0] address;
  } response_t;

  // Settings
  int          aw_ready_percent = 100;
  int          w_ready_percent = 100;
  int          latency_min = 100;
  int          latency_max = 400;
  longint      error_burst = -1;
  logic [1:0]  error_response = `HL_RESP_SLVERR;
  logic [63:0] ring_base = '0;
  int          ring_log2 = 13;

  // State
  logic [63:0]  records [longint];
  burst_t       addresses [$];
  burst_data_t  data_bursts [$];
  burst_data_t  assembling;
  response_t    responses [$];
  longint       cycle = 0;
  longint       bursts = 0;
  longint       beats = 0;
  longint       record_writes = 0;
  longint       outstanding = 0;
  int           peak_outstanding = 0;
  int           errors = 0;
  int           dump_file = 0;
  longint       last_response_due = 0;
  longint       origin = 0;
  longint       first_write_cycle = -1;
  longint       last_write_cycle = -1;
  logic [63:0]  failed_address = '1;
  bit           reset_before = 0;

  function automatic void open_dump(string path);
    dump_file = $fopen(path, "w");
    if (dump_file == 0) $fatal(1, "memory: cannot write %s", path);
  endfunction

  function automatic void close_dump();
    if (dump_file != 0) $fclose(dump_file);
    dump_file = 0;
  endfunction

  function automatic void set_ring(logic [63:0] base, int log2_bytes);
    ring_base = base;
    ring_log2 = log2_bytes;
  endfunction

  function automatic logic [63:0] peek(logic [63:0] address);
    longint key = longint'(address >> 3);
    if (!records.exists(key)) return 64'hDEAD_DEAD_DEAD_DEAD;
    return records[key];
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("memory: %s", text);
  endfunction

  // Check a burst against the stream writer's rules
  function automatic void check_address();
    logic [63:0] ring_end = ring_base + (64'd1 << ring_log2);
    if (m_axi_awid !== 4'd0) fail($sformatf("awid %0d", m_axi_awid));
    if (m_axi_awsize !== 3'b100) fail($sformatf("awsize %0d", m_axi_awsize));
    if (m_axi_awburst !== 2'b01) fail($sformatf("awburst %0d", m_axi_awburst));
    if (m_axi_awlock !== 1'b0) fail("awlock set");
    if (m_axi_awcache !== 4'b0011) fail($sformatf("awcache %b", m_axi_awcache));
    if (m_axi_awprot !== 3'b000) fail($sformatf("awprot %b", m_axi_awprot));
    if (m_axi_awqos !== 4'd0) fail($sformatf("awqos %0d", m_axi_awqos));
    if (m_axi_awaddr[2:0] !== 3'd0) fail($sformatf("address 0x%h not record aligned", m_axi_awaddr));
    if ({1'b0, m_axi_awaddr[7:4], 4'd0} + 9'd16 * ({1'b0, m_axi_awlen} + 9'd1) > 9'd256)
      fail($sformatf("burst at 0x%h of %0d beats crosses a 256-byte block", m_axi_awaddr, m_axi_awlen + 1));
    if (m_axi_awaddr < ring_base || m_axi_awaddr >= ring_end)
      fail($sformatf("burst at 0x%h outside the ring", m_axi_awaddr));
  endfunction

  // Store a burst once address and data are both in. A burst may start at an odd record, so its
  // first beat is the aligned one below the address and only its upper half may be strobed.
  function automatic void complete_burst();
    burst_t      burst = addresses.pop_front();
    burst_data_t data = data_bursts.pop_front();
    response_t   response;
    if (data.data.size() != burst.beats)
      fail($sformatf("burst %0d: %0d beats for awlen %0d", burst.number, data.data.size(), burst.beats - 1));
    response.response = (burst.number == error_burst) ? error_response : `HL_RESP_OKAY;
    if (burst.number == error_burst) failed_address = burst.address;
    response.address = burst.address;
    for (int beat = 0; beat < data.data.size(); beat++) begin
      for (int half = 0; half < 2; half++) begin
        logic [7:0]  strobe = data.strobe[beat][8*half +: 8];
        logic [63:0] address = {burst.address[63:4], 4'd0} + 64'(16 * beat + 8 * half);
        logic [63:0] value = data.data[beat][64*half +: 64];
        if (beat == 0 && address < burst.address && strobe != 8'h00)
          fail($sformatf("burst %0d: strobe %h below the unaligned start 0x%h", burst.number, data.strobe[beat],
                         burst.address));
        if (strobe != 8'h00 && strobe != 8'hFF)
          fail($sformatf("burst %0d beat %0d: strobe %h splits a record", burst.number, beat, data.strobe[beat]));
        if (strobe == 8'hFF && response.response == `HL_RESP_OKAY) begin
          records[longint'(address >> 3)] = value;
          record_writes++;
          if (first_write_cycle < 0) first_write_cycle = cycle;
          last_write_cycle = cycle;
          if (dump_file != 0)
            $fdisplay(dump_file, "%0d %016h %0d %0d", (address - ring_base) >> 3, value, burst.number, cycle - origin);
        end
      end
      if (data.strobe[beat] == 16'h0000) fail($sformatf("burst %0d beat %0d has no strobe", burst.number, beat));
    end
    response.due = cycle + latency_min + $urandom % (latency_max - latency_min + 1);
    if (response.due <= last_response_due) response.due = last_response_due + 1;
    last_response_due = response.due;
    responses.push_back(response);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_before && (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)) fail("valid driven during reset");
      reset_before = 1;
      addresses.delete();
      data_bursts.delete();
      assembling.data.delete();
      assembling.strobe.delete();
      responses.delete();
      outstanding = 0;
      m_axi_awready <= 0;
      m_axi_wready <= 0;
      m_axi_bvalid <= 0;
      m_axi_bresp <= `HL_RESP_OKAY;
      m_axi_bid <= '0;
    end else begin
      reset_before = 0;

      // Address channel
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        check_address();
        burst.address = m_axi_awaddr;
        burst.beats = int'(m_axi_awlen) + 1;
        burst.number = bursts++;
        addresses.push_back(burst);
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = int'(outstanding);
        if (outstanding > `HL_MAX_BURSTS) fail($sformatf("%0d bursts outstanding", outstanding));
      end

      // Data channel
      if (m_axi_wvalid && m_axi_wready) begin
        assembling.data.push_back(m_axi_wdata);
        assembling.strobe.push_back(m_axi_wstrb);
        beats++;
        if (m_axi_wlast) begin
          data_bursts.push_back(assembling);
          assembling.data.delete();
          assembling.strobe.delete();
        end else if (assembling.data.size() > 16) begin
          fail("burst of more than 16 beats without wlast");
        end
      end
      while (addresses.size() > 0 && data_bursts.size() > 0) complete_burst();

      // Response channel
      if (m_axi_bvalid && m_axi_bready) begin
        void'(responses.pop_front());
        outstanding--;
      end
      if (responses.size() > 0 && responses[0].due <= cycle && !(m_axi_bvalid && !m_axi_bready)) begin
        m_axi_bvalid <= 1;
        m_axi_bresp <= responses[0].response;
        if (responses[0].response != `HL_RESP_OKAY)
          $display("memory: burst at 0x%h answered with error %0d", responses[0].address, responses[0].response);
      end else if (!(m_axi_bvalid && !m_axi_bready)) begin
        m_axi_bvalid <= 0;
      end

      m_axi_awready <= ($urandom % 100) < aw_ready_percent;
      m_axi_wready <= ($urandom % 100) < w_ready_percent;
    end
  end

  // Manager handshake rules
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  address_held: assert property (held_until_ready(m_axi_awvalid, m_axi_awready, {m_axi_awaddr, m_axi_awlen}))
    else fail("awvalid or address dropped before awready");
  data_held: assert property (held_until_ready(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
    else fail("wvalid or data dropped before wready");

endmodule
