  // Unit soft resets raced against unit reads

  localparam int RACE_CALIBRATION = 0;
  localparam int RACE_MEASUREMENT = 1;
  localparam int RACE_HISTOGRAM = 2;
  localparam int RACE_WANDER = 3;
  localparam int RACE_ROUNDS = 7;

  // Handshake edges of the last race
  longint race_read_taken = -1;
  longint race_read_answered = -1;
  longint race_write_taken = -1;
  longint race_write_answered = -1;
  bit     race_address_seen = 0;
  bit     race_data_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      race_address_seen = 0;
      race_data_seen = 0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) race_read_taken = edge_now();
      if (s_axil_rvalid && s_axil_rready) race_read_answered = edge_now();
      if (s_axil_awvalid && s_axil_awready) race_address_seen = 1;
      if (s_axil_wvalid && s_axil_wready) race_data_seen = 1;
      if (race_address_seen && race_data_seen) begin
        race_write_taken = edge_now();
        race_address_seen = 0;
        race_data_seen = 0;
      end
      if (s_axil_bvalid && s_axil_bready) race_write_answered = edge_now();
    end
  end

  function automatic string race_unit_name(int unit);
    case (unit)
      RACE_CALIBRATION: return "calibration";
      RACE_MEASUREMENT: return "measurement";
      RACE_HISTOGRAM: return "histogram";
      default: return "wander";
    endcase
  endfunction

  // A setting of the unit that its soft reset keeps, so the read gives the value written on either side of it
  function automatic logic [19:0] race_register(int unit, int round);
    case (unit)
      RACE_CALIBRATION: return CAL_TIME_LIMIT;
      RACE_MEASUREMENT: return msr_register(4, CTX_WINDOW_LO);
      RACE_HISTOGRAM: return hst_register(round % ANALYSIS_BANKS, 8'h08);
      default: return wnd_register(WND_PERIOD);
    endcase
  endfunction

  // Read a unit register and write the unit's soft reset, the second handshake some clocks after the first
  task automatic race_once(int unit, int round, bit write_first, int clocks_apart, inout logic [31:0] value);
    logic [19:0] address = race_register(unit, round);
    int          bit_index = (unit == RACE_CALIBRATION) ? `HL_RESET_CALIBRATION : `HL_RESET_ANALYSIS;
    logic [31:0] previous = value;
    logic [31:0] data;
    logic [1:0]  read_response;
    logic [1:0]  write_response;
    longint      apart;
    string       order = "before";
    string       what;

    // Give the register a value it has not held
    do value = $urandom; while (value == previous);
    write_register(address, value);

    consumer_pause();
    note($sformatf("SOFT %0d", bit_index));
    u_host.read_and_write(address, data, read_response, `HL_REG_SOFT_RESET, 32'h1 << bit_index, write_response,
                          write_first, clocks_apart);
    note("SOFT_END");
    consumer_resume();

    apart = write_first ? race_read_taken - race_write_taken : race_write_taken - race_read_taken;
    if (write_first) order = "after";
    what = $sformatf("%s read of 0x%05h %0d clocks %s the reset", race_unit_name(unit), address, clocks_apart, order);
    $display("reset-race: %s: read taken at edge %0d, answered at %0d; reset taken at %0d, answered at %0d", what,
             race_read_taken, race_read_answered, race_write_taken, race_write_answered);
    if (apart != clocks_apart)
      fail($sformatf("%s: the handshakes came %0d clocks apart, so the race was not run", what, apart));
    if (write_response !== `HL_RESP_OKAY) fail($sformatf("%s: SOFT_RESET answered %0d", what, write_response));
    if (read_response !== `HL_RESP_OKAY || data !== value)
      fail($sformatf("%s: read 0x%08h (%0d), expected 0x%08h, which the soft reset keeps", what, data,
                     read_response, value));

    // A read taken after the reset write waits for the unit's own reset, and the write response shows its end
    // only for the calibration unit and the histogram banks, whose clear outlasts the other analysis resets. A
    // read taken on the same edge as the write may go first.
    if (write_first && clocks_apart > 0 && (unit == RACE_CALIBRATION || unit == RACE_HISTOGRAM) &&
        race_read_answered + 2 < race_write_answered)
      fail($sformatf("%s: read answered at edge %0d, before the reset ended at %0d", what, race_read_answered,
                     race_write_answered));
    expect_irq(`HL_IRQ_RESET_DONE, 1, what);
  endtask

  // Every unit of the build with a soft reset and a register port, reads 1 to 3 clocks before the reset
  // and 0 to 3 clocks after it
  task automatic test_reset_race();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] value = 0;
    foreach (offsets[channel]) offsets[channel] = int'($urandom % 2001) - 1000;
    bring_up(15, '1, offsets);
    if (HAS_HST != 0)
      for (int bank = 0; bank < ANALYSIS_BANKS; bank++) bank_wait_idle(bank);
    first = edge_now();
    interval_min = 40.0;
    interval_max = 120.0;
    traffic_all(TRAFFIC_RANDOM);

    for (int unit = RACE_CALIBRATION; unit <= RACE_WANDER; unit++) begin
      if ((unit == RACE_HISTOGRAM && HAS_HST == 0) || (unit == RACE_WANDER && HAS_WND == 0)) continue;
      $display("reset-race: %s unit at edge %0d", race_unit_name(unit), edge_now());
      for (int round = 0; round < RACE_ROUNDS; round++)
        race_once(unit, round, round >= 3, (round >= 3) ? round - 3 : round + 1, value);
    end

    traffic_stop();
    drain();
    log_counters("reset_race");
    segment("reset_race", first, edge_now(), "exact", 0, 0);
  endtask

  task automatic run_reset_race_test(string name, output bit found);
    found = 1;
    case (name)
      "reset-race": test_reset_race();
      default: found = 0;
    endcase
  endtask
