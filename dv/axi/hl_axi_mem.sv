// AXI4 write-only memory model

module hl_axi_mem #(
  parameter int ADDR_WIDTH = 64,
  parameter int DATA_WIDTH = 128,
  parameter int ID_WIDTH = 4,
  parameter int MAX_OUTSTANDING = 16,
  parameter int SLOT_BYTES = 8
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
  localparam int SLOTS_PER_BEAT = BEAT_BYTES / SLOT_BYTES;
  localparam int BLOCK_BYTES = 256;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct {
    longint unsigned number;
    logic [ADDR_WIDTH-1:0] addr;
    int beats;
    logic [1:0] resp;
    longint unsigned aw_cycle;
    longint unsigned latency;
  } burst_t;

  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [DATA_WIDTH/8-1:0] strb;
    logic last;
  } beat_t;

  typedef struct {
    longint unsigned burst;
    logic [ADDR_WIDTH-1:0] addr;
    logic [SLOT_BYTES*8-1:0] data;
    logic [1:0] resp;
    longint unsigned cycle;
  } slot_write_t;

  typedef struct {
    longint unsigned burst;
    logic [ADDR_WIDTH-1:0] addr;
    int slots;
    logic [1:0] resp;
    longint unsigned aw_cycle;
    longint unsigned data_cycle;
  } burst_log_t;

  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
  } response_t;

  // Settings, written by the testbench
  int unsigned latency_min = 100;
  int unsigned latency_max = 400;
  int unsigned awready_percent = 100;
  int unsigned wready_percent = 100;
  bit check_ring = 0;
  logic [ADDR_WIDTH-1:0] ring_base = '0;
  longint unsigned ring_bytes = 0;
  bit error_range_enable = 0;
  logic [ADDR_WIDTH-1:0] error_low = '0;
  logic [ADDR_WIDTH-1:0] error_high = '0;
  logic [1:0] error_range_resp = 2'b10;
  longint signed error_burst = -1;
  logic [1:0] error_burst_resp = 2'b10;

  // Contents and logs, read by the testbench
  logic [7:0] memory[logic [ADDR_WIDTH-1:0]];
  slot_write_t slot_log[$];
  burst_log_t burst_log[$];
  int errors = 0;
  int outstanding = 0;
  int max_outstanding_seen = 0;
  longint unsigned bursts_accepted = 0;
  longint unsigned cycle = 0;

  burst_t address_queue[$];
  beat_t beat_queue[$];
  response_t response_queue[$];
  longint unsigned last_due = 0;
  int beats_taken = 0;
  logic [ADDR_WIDTH-1:0] next_byte;
  slot_write_t pending_slots[$];

  function automatic logic [7:0] read_byte(logic [ADDR_WIDTH-1:0] addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return 8'hxx;
  endfunction

  function automatic logic [63:0] read64(logic [ADDR_WIDTH-1:0] addr);
    logic [63:0] value;
    for (int index = 0; index < 8; index++) begin
      value[index*8+:8] = read_byte(addr + ADDR_WIDTH'(index));
    end
    return value;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("axi memory: %s", message);
  endfunction

  // Check a burst's address phase
  function automatic void check_address(logic [ADDR_WIDTH-1:0] addr, int beats);
    logic [ADDR_WIDTH-1:0] aligned = addr & ~ADDR_WIDTH'(BEAT_BYTES - 1);
    logic [ADDR_WIDTH-1:0] end_byte = aligned + ADDR_WIDTH'(beats * BEAT_BYTES);
    if (s_axi_awsize != 3'($clog2(BEAT_BYTES))) fail($sformatf("awsize %0d", s_axi_awsize));
    if (s_axi_awburst != 2'b01) fail($sformatf("awburst %0d is not INCR", s_axi_awburst));
    if (s_axi_awid != '0) fail($sformatf("awid %0d", s_axi_awid));
    if (s_axi_awlock != 1'b0 || s_axi_awcache != 4'b0011 || s_axi_awprot != 3'b000 || s_axi_awqos != 4'b0000) begin
      fail("unexpected awlock, awcache, awprot or awqos");
    end
    if ((addr % ADDR_WIDTH'(SLOT_BYTES)) != 0) fail($sformatf("address %h is not slot aligned", addr));
    if ((aligned / ADDR_WIDTH'(BLOCK_BYTES)) != ((end_byte - 1) / ADDR_WIDTH'(BLOCK_BYTES))) begin
      fail($sformatf("burst at %h of %0d beats crosses a %0d-byte block", addr, beats, BLOCK_BYTES));
    end
    if (check_ring && (addr < ring_base || end_byte > ring_base + ADDR_WIDTH'(ring_bytes))) begin
      fail($sformatf("burst at %h of %0d beats leaves the ring at %h", addr, beats, ring_base));
    end
  endfunction

  // Error injection by address range or by burst number
  function automatic logic [1:0] response_for(longint unsigned number, logic [ADDR_WIDTH-1:0] addr);
    if (error_burst >= 0 && number == $unsigned(error_burst)) return error_burst_resp;
    if (error_range_enable && addr >= error_low && addr <= error_high) return error_range_resp;
    return RESP_OKAY;
  endfunction

  // Take one beat of the oldest burst and check its strobes against the burst so far
  function automatic void take_beat(burst_t burst, beat_t beat);
    logic [ADDR_WIDTH-1:0] beat_base = (burst.addr & ~ADDR_WIDTH'(BEAT_BYTES - 1)) +
                                       ADDR_WIDTH'(beats_taken * BEAT_BYTES);
    bit expect_last = (beats_taken == burst.beats - 1);
    if (beat.last !== expect_last) begin
      fail($sformatf("burst %0d beat %0d: wlast %0b, expected %0b", burst.number, beats_taken, beat.last, expect_last));
    end
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      logic [ADDR_WIDTH-1:0] byte_addr = beat_base + ADDR_WIDTH'(lane);
      if (beat.strb[lane]) begin
        if (byte_addr != next_byte) begin
          fail($sformatf("burst %0d: strobed byte %h, expected the next byte at %h", burst.number, byte_addr, next_byte));
        end
        next_byte = byte_addr + 1;
      end
    end
    for (int slot = 0; slot < SLOTS_PER_BEAT; slot++) begin
      logic [SLOT_BYTES-1:0] slot_strb = beat.strb[slot*SLOT_BYTES+:SLOT_BYTES];
      if (slot_strb == '1) begin
        pending_slots.push_back('{burst.number, beat_base + ADDR_WIDTH'(slot * SLOT_BYTES),
                                  beat.data[slot*SLOT_BYTES*8+:SLOT_BYTES*8], burst.resp, cycle});
      end else if (slot_strb != '0) begin
        fail($sformatf("burst %0d: partial slot strobes %b", burst.number, slot_strb));
      end
    end
    beats_taken++;
  endfunction

  // Finish a burst: store it, log it and schedule its response in order
  function automatic void finish_burst(burst_t burst);
    longint unsigned due = burst.aw_cycle + burst.latency;
    if (pending_slots.size() == 0) fail($sformatf("burst %0d has no strobe set", burst.number));
    if (due <= cycle) due = cycle + 1;
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    response_queue.push_back('{due, burst.resp});
    burst_log.push_back('{burst.number, burst.addr, pending_slots.size(), burst.resp, burst.aw_cycle, cycle});
    foreach (pending_slots[index]) begin
      if (burst.resp == RESP_OKAY) begin
        for (int byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
          memory[pending_slots[index].addr + ADDR_WIDTH'(byte_index)] = pending_slots[index].data[byte_index*8+:8];
        end
      end
      slot_log.push_back(pending_slots[index]);
    end
    pending_slots.delete();
    beats_taken = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bresp <= RESP_OKAY;
      address_queue.delete();
      beat_queue.delete();
      response_queue.delete();
      pending_slots.delete();
      beats_taken = 0;
      outstanding = 0;
    end else begin
      cycle++;

      // Accept addresses and data
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;
        burst.number = bursts_accepted++;
        burst.addr = s_axi_awaddr;
        burst.beats = int'(s_axi_awlen) + 1;
        burst.resp = response_for(burst.number, s_axi_awaddr);
        burst.aw_cycle = cycle;
        burst.latency = longint'($urandom_range(latency_max, latency_min));
        check_address(burst.addr, burst.beats);
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
        if (outstanding > MAX_OUTSTANDING) fail($sformatf("%0d bursts outstanding", outstanding));
      end
      if (s_axi_wvalid && s_axi_wready) begin
        beat_queue.push_back('{s_axi_wdata, s_axi_wstrb, s_axi_wlast});
      end

      // Match data beats to addresses in order
      while (address_queue.size() > 0 && beat_queue.size() > 0) begin
        if (beats_taken == 0) next_byte = address_queue[0].addr;
        take_beat(address_queue[0], beat_queue.pop_front());
        if (beats_taken == address_queue[0].beats) begin
          finish_burst(address_queue.pop_front());
        end
      end
      if (address_queue.size() == 0 && beat_queue.size() > MAX_OUTSTANDING * 256) begin
        fail("write data far ahead of any address");
      end

      // Return responses
      if (s_axi_bvalid && s_axi_bready) begin
        void'(response_queue.pop_front());
        outstanding--;
      end
      if (response_queue.size() > 0 && response_queue[0].due <= cycle + 1 &&
          !(s_axi_bvalid && !s_axi_bready)) begin
        s_axi_bvalid <= 1'b1;
        s_axi_bresp <= response_queue[0].resp;
      end else if (!(s_axi_bvalid && !s_axi_bready)) begin
        s_axi_bvalid <= 1'b0;
      end

      // Draw the ready signals for the next clock
      s_axi_awready <= ($urandom_range(99) < awready_percent);
      s_axi_wready <= ($urandom_range(99) < wready_percent);
    end
  end

  assign s_axi_bid = '0;

endmodule
