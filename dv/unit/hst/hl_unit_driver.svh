// Unit register port driver

  int     unit_errors = 0;
  int     unit_log = 0;
  bit     unit_busy = 0;
  longint unit_last_clocks = 0;
  bit     reset_running = 0;

  function automatic void unit_fail(string text);
    unit_errors++;
    $error("unit port: %s", text);
  endfunction

  // One request, held until done; the answer is sampled at the falling edge
  task automatic unit_access(input bit write, input logic [19:0] address, input logic [31:0] data,
                             input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    longint start;
    longint waited = 0;
    while (unit_busy) @(negedge clk);
    unit_busy = 1;
    if (clk !== 1'b0) @(negedge clk);
    start = bus_clock;
    unit_request = 1'b1;
    unit_write = write;
    unit_address = address;
    unit_write_data = data;
    unit_write_strobe = strobe;
    @(negedge clk);
    unit_request = 1'b0;
    while (unit_done !== 1'b1) begin
      waited++;
      if (reset_running || reset_busy === 1'b1) waited = 0;
      if (waited > `HL_UNIT_ANSWER_LIMIT && !reset_running) begin
        unit_fail($sformatf("no answer to %s 0x%05h after %0d clocks", write ? "write" : "read", address, waited));
        break;
      end
      if (waited > 100000) $fatal(1, "unit port: no answer at all to 0x%05h", address);
      @(negedge clk);
    end
    read_data = unit_read_data;
    error = unit_error;
    if (unit_log != 0)
      $fdisplay(unit_log, "%s %0d %0d %05h %08h %0d", write ? "W" : "R", start, bus_clock, address,
                write ? data : read_data, error);
    unit_last_clocks = bus_clock - start;
    @(negedge clk);
    if (unit_done === 1'b1) unit_fail($sformatf("done held for two clocks at 0x%05h", address));
    unit_write = 1'b0;
    unit_address = '0;
    unit_write_data = '0;
    unit_write_strobe = '0;
    unit_busy = 0;
  endtask

  task automatic unit_write_register(logic [19:0] address, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    bit          error;
    unit_access(1, address, data, 4'hF, unused, error);
    if (error !== expect_error) unit_fail($sformatf("write 0x%05h = 0x%08h answered error %0d", address, data, error));
  endtask

  task automatic unit_read_register(logic [19:0] address, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    unit_access(0, address, '0, '0, data, error);
    if (error !== expect_error) unit_fail($sformatf("read 0x%05h answered error %0d", address, error));
  endtask

  // Done never comes without a request outstanding
  always @(negedge clk) begin
    if (rst_n && unit_done === 1'b1 && !unit_busy) unit_fail("done without a request");
  end

  // Analysis soft reset: busy within a clock of the pulse, held until the end
  task automatic soft_reset_pulse(output longint start, output longint finish);
    if (clk !== 1'b0) @(negedge clk);
    start = bus_clock;
    reset_running = 1;
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
    if (reset_busy !== 1'b1) unit_fail("reset_busy not raised within one clock of the soft reset");
    while (reset_busy === 1'b1) begin
      if (bus_clock - start > 200000) $fatal(1, "unit port: reset_busy stuck");
      @(negedge clk);
    end
    finish = bus_clock;
    reset_running = 0;
    if (unit_log != 0) $fdisplay(unit_log, "S %0d %0d", start, finish);
  endtask
