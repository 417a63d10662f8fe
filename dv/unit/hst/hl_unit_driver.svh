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

  // One access with the soft reset pulsed nearby. lead counts the clocks from the request to the pulse and
  // is negative when the pulse comes first. An access taken before the pulse may be answered in the first
  // clock of reset_busy, but a request in the clock of the pulse or later waits for the end of the reset.
  task automatic unit_access_near_reset(input bit write, input logic [19:0] address, input logic [31:0] data,
                                        input int lead, output logic [31:0] read_data, output bit error);
    longint asked = 0;
    longint start = 0;
    longint finish = 0;
    longint answered;
    if (clk !== 1'b0) @(negedge clk);
    fork
      begin
        repeat (lead > 0 ? lead : 0) @(negedge clk);
        soft_reset_pulse(start, finish);
      end
      begin
        repeat (lead < 0 ? -lead : 0) @(negedge clk);
        asked = bus_clock;
        unit_access(write, address, data, 4'hF, read_data, error);
      end
    join
    answered = asked + unit_last_clocks;
    if (answered > start + 1 && answered < finish)
      unit_fail($sformatf("%s 0x%05h asked in clock %0d answered in clock %0d, inside the soft reset from %0d to %0d",
                          write ? "write" : "read", address, asked, answered, start, finish));
    if (asked >= start && asked < finish && answered < finish)
      unit_fail($sformatf("%s 0x%05h asked in clock %0d answered in clock %0d, before the soft reset from %0d ended in %0d",
                          write ? "write" : "read", address, asked, answered, start, finish));
  endtask

  // Leads for unit_access_near_reset: requests up to three clocks either side of the pulse, and around the
  // clock in which reset_busy falls, for a reset whose pulse and first clock without reset_busy are length apart
  function automatic void reset_leads(longint length, ref int leads [$]);
    leads = '{3, 2, 1, 0, -1, -2, -3};
    for (longint back = length - 2; back <= length + 1; back++) if (back > 3) leads.push_back(-int'(back));
  endfunction
