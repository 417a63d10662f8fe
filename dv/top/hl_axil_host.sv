// AXI4-Lite host driver

`timescale 1ps/1fs

`include "hl_defs.vh"

module hl_axil_host (
  input  logic        clk,
  input  logic        rst_n,

  output logic        s_axil_awvalid,
  input  logic        s_axil_awready,
  output logic [19:0] s_axil_awaddr,
  output logic [2:0]  s_axil_awprot,
  output logic        s_axil_wvalid,
  input  logic        s_axil_wready,
  output logic [31:0] s_axil_wdata,
  output logic [3:0]  s_axil_wstrb,
  input  logic        s_axil_bvalid,
  output logic        s_axil_bready,
  input  logic [1:0]  s_axil_bresp,
  output logic        s_axil_arvalid,
  input  logic        s_axil_arready,
  output logic [19:0] s_axil_araddr,
  output logic [2:0]  s_axil_arprot,
  input  logic        s_axil_rvalid,
  output logic        s_axil_rready,
  input  logic [31:0] s_axil_rdata,
  input  logic [1:0]  s_axil_rresp
);

  bit     random_delays = 1;
  int     errors = 0;

  // Clocks from valid to ready of the last transfer
  int     last_accept_clocks = 0;

  initial begin
    s_axil_awvalid = 0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 0;
    s_axil_arvalid = 0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 0;
  end

  function automatic int pause();
    if (!random_delays) return 0;
    case ($urandom % 8)
      0, 1, 2, 3: return 0;
      4, 5: return 1;
      6: return 2;
      default: return 3 + $urandom % 4;
    endcase
  endfunction

  // Requests go through one server process, so the bus tasks are elaborated once. The caller's
  // side is a class, because Verilator copies a module task into every call site, and the
  // testbench's thousands of register accesses made its one initial block too large to
  // compile in reasonable time. A class method is compiled once.
  typedef struct {
    bit          write;
    logic [19:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } request_t;

  class request_link;
    bit          busy = 0;
    request_t    requests [$];
    longint      issued = 0;
    longint      completed = 0;
    logic [31:0] result_data;
    logic [1:0]  result_response;
    event        request_posted;
    event        request_done;
    int          errors = 0;
    longint      writes = 0;
    longint      reads = 0;

    task automatic transfer(input bit write, input logic [19:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic [1:0] response);
      request_t request;
      longint   ticket;
      request.write = write;
      request.address = address;
      request.data = data;
      request.strobe = strobe;
      while (busy) @(request_done);
      busy = 1;
      ticket = issued++;
      requests.push_back(request);
      ->request_posted;
      while (completed <= ticket) @(request_done);
      read_data = result_data;
      response = result_response;
      busy = 0;
      ->request_done;
    endtask

    function automatic string response_name(logic [1:0] response);
      case (response)
        `HL_RESP_OKAY: return "OKAY";
        `HL_RESP_EXOKAY: return "EXOKAY";
        `HL_RESP_SLVERR: return "SLVERR";
        default: return "DECERR";
      endcase
    endfunction

    // Write and read with their counts and the response check
    task automatic write_raw(input logic [19:0] address, input logic [31:0] data, input logic [3:0] strobe,
                             output logic [1:0] response);
      logic [31:0] unused;
      transfer(1, address, data, strobe, unused, response);
      writes++;
    endtask

    task automatic read_raw(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response);
      transfer(0, address, '0, '0, data, response);
      reads++;
    endtask

    task automatic write(input logic [19:0] address, input logic [31:0] data, input logic [1:0] expected,
                         input logic [3:0] strobe);
      logic [1:0] response;
      write_raw(address, data, strobe, response);
      if (response !== expected) begin
        errors++;
        $error("axil: write 0x%05h = 0x%08h answered %s, expected %s", address, data, response_name(response),
               response_name(expected));
      end
    endtask

    task automatic read(input logic [19:0] address, output logic [31:0] data, input logic [1:0] expected);
      logic [1:0] response;
      read_raw(address, data, response);
      if (response !== expected) begin
        errors++;
        $error("axil: read 0x%05h answered %s, expected %s", address, response_name(response),
               response_name(expected));
      end
    endtask
  endclass

  request_link link = new;

  initial begin
    forever begin
      request_t request;
      while (link.requests.size() == 0) @(link.request_posted);
      request = link.requests.pop_front();
      if (request.write) write_bus(request.address, request.data, request.strobe, link.result_response);
      else read_bus(request.address, link.result_data, link.result_response);
      link.completed++;
      ->link.request_done;
    end
  end

  // Accesses for the testbench
  task automatic write(input logic [19:0] address, input logic [31:0] data,
                       input logic [1:0] expected = `HL_RESP_OKAY, input logic [3:0] strobe = 4'hF);
    link.write(address, data, expected, strobe);
    errors = link.errors;
  endtask

  task automatic write_raw(input logic [19:0] address, input logic [31:0] data, input logic [3:0] strobe,
                           output logic [1:0] response);
    link.write_raw(address, data, strobe, response);
  endtask

  task automatic read(input logic [19:0] address, output logic [31:0] data,
                      input logic [1:0] expected = `HL_RESP_OKAY);
    link.read(address, data, expected);
    errors = link.errors;
  endtask

  task automatic read_raw(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response);
    link.read_raw(address, data, response);
  endtask

  // Drive at the falling edge and sample just after it, because every ready and valid of the
  // subordinate changes at the rising edge only. A process woken at the rising edge sees the
  // values after that edge in one simulator and before it in the other.
  task automatic settle();
    @(negedge clk);
    #1;
  endtask

  task automatic write_bus(input logic [19:0] address, input logic [31:0] data, input logic [3:0] strobe,
                           output logic [1:0] response);
    int address_pause = pause();
    int data_pause = pause();
    int response_pause = pause();
    int waited = 0;
    if (clk !== 1'b0) @(negedge clk);
    fork
      begin
        repeat (address_pause) @(negedge clk);
        s_axil_awvalid = 1;
        s_axil_awaddr = address;
        s_axil_awprot = 3'($urandom);
        #1;
        while (!s_axil_awready) begin
          settle();
          waited++;
        end
        @(negedge clk);
        s_axil_awvalid = 0;
      end
      begin
        repeat (data_pause) @(negedge clk);
        s_axil_wvalid = 1;
        s_axil_wdata = data;
        s_axil_wstrb = strobe;
        #1;
        while (!s_axil_wready) settle();
        @(negedge clk);
        s_axil_wvalid = 0;
      end
      begin
        repeat (response_pause) @(negedge clk);
        s_axil_bready = 1;
      end
    join
    s_axil_bready = 1;
    #1;
    while (!s_axil_bvalid) settle();
    response = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 0;
    last_accept_clocks = waited;
  endtask

  task automatic read_bus(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response);
    int address_pause = pause();
    int response_pause = pause();
    int waited = 0;
    if (clk !== 1'b0) @(negedge clk);
    repeat (address_pause) @(negedge clk);
    s_axil_arvalid = 1;
    s_axil_araddr = address;
    s_axil_arprot = 3'($urandom);
    #1;
    while (!s_axil_arready) begin
      settle();
      waited++;
    end
    @(negedge clk);
    s_axil_arvalid = 0;
    repeat (response_pause) @(negedge clk);
    s_axil_rready = 1;
    #1;
    while (!s_axil_rvalid) settle();
    data = s_axil_rdata;
    response = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 0;
    last_accept_clocks = waited;
  endtask

  // Read outside the request server, while the server waits on a write. The caller makes sure
  // that no other read is under way.
  task automatic read_beside(input logic [19:0] address, output logic [31:0] data, output logic [1:0] response);
    read_bus(address, data, response);
    link.reads++;
  endtask

  // Handshakes of a race seen coming
  bit race_read_ready = 0;
  bit race_address_ready = 0;
  bit race_data_ready = 0;

  // A read and a write on their own channels, for races at the subordinate. The second access
  // raises its valids so that its handshake comes a given number of clocks after that of the
  // first, if the subordinate is ready then, and 0 clocks puts both handshakes on one edge. The
  // caller keeps the request server idle meanwhile.
  task automatic read_and_write(input logic [19:0] read_address, output logic [31:0] read_data,
                                output logic [1:0] read_response, input logic [19:0] write_address,
                                input logic [31:0] write_data, output logic [1:0] write_response,
                                input bit write_first, input int clocks_apart);
    race_read_ready = 0;
    race_address_ready = 0;
    race_data_ready = 0;
    if (clk !== 1'b0) @(negedge clk);
    fork
      begin
        if (write_first) begin
          wait (race_address_ready && race_data_ready);
          repeat (clocks_apart) @(negedge clk);
        end
        s_axil_arvalid = 1;
        s_axil_araddr = read_address;
        s_axil_arprot = 3'($urandom);
        #1;
        while (!s_axil_arready) settle();
        race_read_ready = 1;
        @(negedge clk);
        s_axil_arvalid = 0;
        s_axil_rready = 1;
        #1;
        while (!s_axil_rvalid) settle();
        read_data = s_axil_rdata;
        read_response = s_axil_rresp;
        @(negedge clk);
        s_axil_rready = 0;
      end
      begin
        if (!write_first) begin
          wait (race_read_ready);
          repeat (clocks_apart) @(negedge clk);
        end
        fork
          begin
            s_axil_awvalid = 1;
            s_axil_awaddr = write_address;
            s_axil_awprot = 3'($urandom);
            #1;
            while (!s_axil_awready) settle();
            race_address_ready = 1;
            @(negedge clk);
            s_axil_awvalid = 0;
          end
          begin
            s_axil_wvalid = 1;
            s_axil_wdata = write_data;
            s_axil_wstrb = 4'hF;
            #1;
            while (!s_axil_wready) settle();
            race_data_ready = 1;
            @(negedge clk);
            s_axil_wvalid = 0;
          end
        join
        s_axil_bready = 1;
        #1;
        while (!s_axil_bvalid) settle();
        write_response = s_axil_bresp;
        @(negedge clk);
        s_axil_bready = 0;
      end
    join
    link.reads++;
    link.writes++;
  endtask

  // Read a 48-bit counter, low word first
  task automatic read_wide(input logic [19:0] address, output logic [47:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read(address, low);
    read(address + 20'h4, high);
    value = {high[15:0], low};
  endtask

  function automatic logic [19:0] channel_register(int channel, logic [5:0] offset);
    return `HL_REG_CHANNEL_BASE + `HL_REG_CHANNEL_STRIDE * channel + 20'(offset);
  endfunction

endmodule
