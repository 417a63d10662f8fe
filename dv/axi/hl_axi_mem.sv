// AXI4 write memory model

`include "hl_defs.vh"

module hl_axi_mem #(
  parameter int ADDR_WIDTH = 64,
  parameter int DATA_WIDTH = 128,
  parameter int ID_WIDTH = 4,
  parameter int MAX_OUTSTANDING = `HL_MAX_BURSTS
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    s_axi_awvalid,
  output logic                    s_axi_awready,
  input  logic [ID_WIDTH-1:0]     s_axi_awid,
  input  logic [ADDR_WIDTH-1:0]   s_axi_awaddr,
  input  logic [7:0]              s_axi_awlen,
  input  logic [2:0]              s_axi_awsize,
  input  logic [1:0]              s_axi_awburst,
  input  logic                    s_axi_awlock,
  input  logic [3:0]              s_axi_awcache,
  input  logic [2:0]              s_axi_awprot,
  input  logic [3:0]              s_axi_awqos,
  input  logic                    s_axi_wvalid,
  output logic                    s_axi_wready,
  input  logic [DATA_WIDTH-1:0]   s_axi_wdata,
  input  logic [DATA_WIDTH/8-1:0] s_axi_wstrb,
  input  logic                    s_axi_wlast,
  output logic                    s_axi_bvalid,
  input  logic                    s_axi_bready,
  output logic [ID_WIDTH-1:0]     s_axi_bid,
  output logic [1:0]              s_axi_bresp
);

  localparam int BEAT_BYTES = DATA_WIDTH / 8;
  localparam int RECORD_BYTES = 8;
  localparam int RECORDS_PER_BEAT = BEAT_BYTES / RECORD_BYTES;
  localparam int BLOCK_BYTES = 256;
  localparam int MAX_BEATS = BLOCK_BYTES / BEAT_BYTES;

  typedef struct {
    longint                number;
    logic [ADDR_WIDTH-1:0] addr;
    int                    beats;
    logic [1:0]            resp;
    longint                aw_cycle;
    longint                latency;
  } burst_t;

  typedef struct {
    logic [DATA_WIDTH-1:0]   data;
    logic [DATA_WIDTH/8-1:0] strb;
    logic                    last;
  } beat_t;

  typedef struct {
    longint                burst;
    logic [ADDR_WIDTH-1:0] addr;
    logic [63:0]           data;
    logic [1:0]            resp;
    longint                cycle;
  } record_write_t;

  typedef struct {
    longint                burst;
    logic [ADDR_WIDTH-1:0] addr;
    int                    slots;
    logic [1:0]            resp;
    longint                aw_cycle;
    longint                data_cycle;
  } burst_log_t;

  typedef struct {
    longint                due;
    logic [1:0]            resp;
    logic [ADDR_WIDTH-1:0] addr;
  } response_t;

  // Settings, written by the testbench
  int unsigned           latency_min = 100;
  int unsigned           latency_max = 400;
  int unsigned           awready_percent = 100;
  int unsigned           wready_percent = 100;
  bit                    check_ring = 0;
  logic [ADDR_WIDTH-1:0] ring_base = '0;
  longint unsigned       ring_bytes = 0;
  longint                error_burst = -1;
  logic [1:0]            error_response = `HL_RESP_SLVERR;
  bit                    error_range_enable = 0;
  logic [ADDR_WIDTH-1:0] error_low = '0;
  logic [ADDR_WIDTH-1:0] error_high = '0;
  logic [1:0]            error_range_response = `HL_RESP_SLVERR;
  bit                    log_enable = 0;
  longint                origin = 0;

  // Contents, counters and logs, read by the testbench
  logic [63:0]           records [longint];
  record_write_t         record_log [$];
  burst_log_t            burst_log [$];
  int                    errors = 0;
  int                    outstanding = 0;
  int                    peak_outstanding = 0;
  longint                bursts = 0;
  longint                beats = 0;
  longint                record_writes = 0;
  longint                cycle = 0;
  longint                first_write_cycle = -1;
  longint                last_write_cycle = -1;
  logic [ADDR_WIDTH-1:0] failed_address = '1;

  burst_t                address_queue [$];
  beat_t                 beat_queue [$];
  response_t             response_queue [$];
  record_write_t         pending [$];
  longint                last_due = 0;
  int                    beats_taken = 0;
  logic [ADDR_WIDTH-1:0] next_byte;
  bit                    reset_before = 0;
  int                    dump_file = 0;

  function automatic void fail(string message);
    errors++;
    $error("axi memory: %s", message);
  endfunction

  function automatic void set_ring(logic [ADDR_WIDTH-1:0] base, int log2_bytes);
    ring_base = base;
    ring_bytes = longint'(1) << log2_bytes;
    check_ring = 1;
  endfunction

  function automatic void open_dump(string path);
    dump_file = $fopen(path, "w");
    if (dump_file == 0) $fatal(1, "axi memory: cannot write %s", path);
  endfunction

  function automatic void close_dump();
    if (dump_file != 0) $fclose(dump_file);
    dump_file = 0;
  endfunction

  function automatic bit written(logic [ADDR_WIDTH-1:0] addr);
    return records.exists(longint'(addr >> 3));
  endfunction

  // Unwritten records read as X
  function automatic logic [63:0] read64(logic [ADDR_WIDTH-1:0] addr);
    if (addr[2:0] != 3'd0) fail($sformatf("read at %h not record aligned", addr));
    if (!written(addr)) return 'x;
    return records[longint'(addr >> 3)];
  endfunction

  // Check a burst's address phase
  function automatic void check_address(logic [ADDR_WIDTH-1:0] addr, int count);
    logic [ADDR_WIDTH-1:0] aligned = addr & ~ADDR_WIDTH'(BEAT_BYTES - 1);
    logic [ADDR_WIDTH-1:0] end_byte = aligned + ADDR_WIDTH'(count * BEAT_BYTES);
    if (s_axi_awid !== '0) fail($sformatf("awid %0d", s_axi_awid));
    if (s_axi_awsize !== 3'($clog2(BEAT_BYTES))) fail($sformatf("awsize %0d", s_axi_awsize));
    if (s_axi_awburst !== 2'b01) fail($sformatf("awburst %0d is not INCR", s_axi_awburst));
    if (s_axi_awlock !== 1'b0) fail("awlock set");
    if (s_axi_awcache !== 4'b0011) fail($sformatf("awcache %b", s_axi_awcache));
    if (s_axi_awprot !== 3'b000) fail($sformatf("awprot %b", s_axi_awprot));
    if (s_axi_awqos !== 4'b0000) fail($sformatf("awqos %0d", s_axi_awqos));
    if (addr % ADDR_WIDTH'(RECORD_BYTES) != 0) fail($sformatf("address %h not record aligned", addr));
    if (aligned / ADDR_WIDTH'(BLOCK_BYTES) != (end_byte - 1) / ADDR_WIDTH'(BLOCK_BYTES))
      fail($sformatf("burst at %h of %0d beats crosses a %0d-byte block", addr, count, BLOCK_BYTES));
    if (check_ring && (addr < ring_base || end_byte > ring_base + ADDR_WIDTH'(ring_bytes)))
      fail($sformatf("burst at %h of %0d beats leaves the ring at %h", addr, count, ring_base));
  endfunction

  // Pick the response by burst number, then by address range
  function automatic logic [1:0] response_for(longint number, logic [ADDR_WIDTH-1:0] addr);
    if (error_burst >= 0 && number == error_burst) return error_response;
    if (error_range_enable && addr >= error_low && addr <= error_high) return error_range_response;
    return `HL_RESP_OKAY;
  endfunction

  // Take one beat of the oldest burst, its strobes contiguous from the burst address
  function automatic void take_beat(burst_t burst, beat_t beat);
    logic [ADDR_WIDTH-1:0] beat_base = (burst.addr & ~ADDR_WIDTH'(BEAT_BYTES - 1)) +
                                       ADDR_WIDTH'(beats_taken * BEAT_BYTES);
    bit expect_last = (beats_taken == burst.beats - 1);
    if (beat.last !== expect_last)
      fail($sformatf("burst %0d beat %0d: wlast %0b, expected %0b", burst.number, beats_taken, beat.last, expect_last));
    if (beat.strb == '0) fail($sformatf("burst %0d beat %0d has no strobe", burst.number, beats_taken));
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      logic [ADDR_WIDTH-1:0] byte_addr = beat_base + ADDR_WIDTH'(lane);
      if (beat.strb[lane]) begin
        if (byte_addr != next_byte)
          fail($sformatf("burst %0d: strobed byte %h, expected the next byte at %h", burst.number, byte_addr, next_byte));
        next_byte = byte_addr + 1;
      end
    end
    for (int slot = 0; slot < RECORDS_PER_BEAT; slot++) begin
      logic [RECORD_BYTES-1:0] slot_strb = beat.strb[slot*RECORD_BYTES +: RECORD_BYTES];
      if (slot_strb == '1)
        pending.push_back('{burst.number, beat_base + ADDR_WIDTH'(slot * RECORD_BYTES), beat.data[slot*64 +: 64],
                            burst.resp, cycle});
      else if (slot_strb != '0)
        fail($sformatf("burst %0d beat %0d: strobe %b splits a record", burst.number, beats_taken, slot_strb));
    end
    beats_taken++;
  endfunction

  // Store a finished burst and schedule its response in burst order
  function automatic void finish_burst(burst_t burst);
    longint due = cycle + burst.latency;
    if (pending.size() == 0) fail($sformatf("burst %0d has no strobe set", burst.number));
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    response_queue.push_back('{due, burst.resp, burst.addr});
    if (burst.resp != `HL_RESP_OKAY) failed_address = burst.addr;
    if (log_enable) burst_log.push_back('{burst.number, burst.addr, pending.size(), burst.resp, burst.aw_cycle, cycle});
    foreach (pending[index]) begin
      if (burst.resp == `HL_RESP_OKAY) begin
        records[longint'(pending[index].addr >> 3)] = pending[index].data;
        record_writes++;
        if (first_write_cycle < 0) first_write_cycle = cycle;
        last_write_cycle = cycle;
        if (dump_file != 0)
          $fdisplay(dump_file, "%0d %016h %0d %0d", (pending[index].addr - ring_base) >> 3, pending[index].data,
                    burst.number, cycle - origin);
      end
      if (log_enable) record_log.push_back(pending[index]);
    end
    pending.delete();
    beats_taken = 0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_before && (s_axi_awvalid !== 1'b0 || s_axi_wvalid !== 1'b0)) fail("valid driven during reset");
      reset_before = 1;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bresp <= `HL_RESP_OKAY;
      address_queue.delete();
      beat_queue.delete();
      response_queue.delete();
      pending.delete();
      beats_taken = 0;
      outstanding = 0;
    end else begin
      reset_before = 0;

      // Accept addresses and data
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;
        burst.number = bursts++;
        burst.addr = s_axi_awaddr;
        burst.beats = int'(s_axi_awlen) + 1;
        burst.resp = response_for(burst.number, s_axi_awaddr);
        burst.aw_cycle = cycle;
        burst.latency = longint'($urandom_range(latency_max, latency_min));
        check_address(burst.addr, burst.beats);
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
        if (outstanding > MAX_OUTSTANDING) fail($sformatf("%0d bursts outstanding", outstanding));
      end
      if (s_axi_wvalid && s_axi_wready) begin
        beat_queue.push_back('{s_axi_wdata, s_axi_wstrb, s_axi_wlast});
        beats++;
      end

      // Match beats to addresses in order
      while (address_queue.size() > 0 && beat_queue.size() > 0) begin
        if (beats_taken == 0) next_byte = address_queue[0].addr;
        take_beat(address_queue[0], beat_queue.pop_front());
        if (beats_taken == address_queue[0].beats) finish_burst(address_queue.pop_front());
      end
      if (address_queue.size() == 0 && beat_queue.size() > MAX_OUTSTANDING * MAX_BEATS)
        fail("write data far ahead of any address");

      // Return responses, the latency counted from the last beat
      if (s_axi_bvalid && s_axi_bready) begin
        void'(response_queue.pop_front());
        outstanding--;
      end
      if (response_queue.size() > 0 && response_queue[0].due <= cycle && !(s_axi_bvalid && !s_axi_bready)) begin
        s_axi_bvalid <= 1'b1;
        s_axi_bresp <= response_queue[0].resp;
        if (response_queue[0].resp != `HL_RESP_OKAY)
          $display("axi memory: burst at %h answered with error %0d", response_queue[0].addr, response_queue[0].resp);
      end else if (!(s_axi_bvalid && !s_axi_bready)) begin
        s_axi_bvalid <= 1'b0;
      end

      // Draw the ready signals for the next clock
      s_axi_awready <= $urandom_range(99) < awready_percent;
      s_axi_wready <= $urandom_range(99) < wready_percent;
    end
  end

  assign s_axi_bid = '0;

  // Manager handshake rules
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  address_held: assert property (held_until_ready(s_axi_awvalid, s_axi_awready, {s_axi_awaddr, s_axi_awlen}))
    else fail("awvalid or address dropped before awready");
  data_held: assert property (held_until_ready(s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
    else fail("wvalid or data dropped before wready");

endmodule
