  // Analysis tests

  localparam real    LSB_PS = PERIOD / 4096.0;
  localparam int     ANALYSIS_BANKS = 4;
  localparam int     FULL_BINS = 16384;
  localparam longint RESULT_TOP = (longint'(1) << 47) - 1;

  // Measurement context registers
  localparam logic [7:0] CTX_CONTROL = 8'h00;
  localparam logic [7:0] CTX_MODE = 8'h04;
  localparam logic [7:0] CTX_START_SOURCE = 8'h08;
  localparam logic [7:0] CTX_STOP_SOURCE = 8'h0C;
  localparam logic [7:0] CTX_READY_SOURCE = 8'h10;
  localparam logic [7:0] CTX_COUNT_LIMIT = 8'h14;
  localparam logic [7:0] CTX_PERIODS = 8'h18;
  localparam logic [7:0] CTX_WINDOW_LO = 8'h1C;
  localparam logic [7:0] CTX_WINDOW_HI = 8'h20;
  localparam logic [7:0] CTX_OFFSET_LO = 8'h24;
  localparam logic [7:0] CTX_OFFSET_HI = 8'h28;
  localparam logic [7:0] CTX_STATUS = 8'h30;

  function automatic logic [19:0] msr_register(int index, logic [7:0] offset);
    return `HL_REG_MSR_BASE + 20'h100 * 20'(index) + 20'(offset);
  endfunction

  function automatic logic [19:0] hst_register(int bank, logic [7:0] offset);
    return `HL_REG_HST_BASE + 20'h100 * 20'(bank) + 20'(offset);
  endfunction

  function automatic logic [19:0] bin_register(int bank, int index);
    return `HL_REG_BIN_BASE + 20'h10000 * 20'(bank) + 20'(4 * index);
  endfunction

  // Channel enables with STREAM on a subset only
  task automatic analysis_channels(logic [CHANNELS-1:0] enable, logic [CHANNELS-1:0] stream);
    for (int channel = 0; channel < CHANNELS; channel++)
      write_register(channel_register(channel, `HL_CH_CTRL),
                     enable[channel] ? (stream[channel] ? 32'h0F : 32'h0D) : 32'h0C);
    write_register(`HL_REG_APPLY, 32'h1);
  endtask

  // Edges placed in corrected time: a channel's offset moves its tags, so subtract it here
  function automatic void toggle_at(int channel, real corrected_ps, int offsets [CHANNELS]);
    u_line.add_edge(channel, corrected_ps - offsets[channel] * LSB_PS, !u_line.current_level(channel));
  endfunction

  function automatic real last_edge_ps(int channel);
    if (u_line.input_edges[channel].size() == 0) return 0.0;
    return u_line.input_edges[channel][$].time_ps - u_line.sample_time(u_line.origin);
  endfunction

  // Histogram banks
  task automatic bank_clear(logic [3:0] banks);
    logic [31:0] status;
    int          polls;
    for (int bank = 0; bank < 4; bank++)
      if (banks[bank]) write_register(hst_register(bank, 8'h0C), 32'h1);
    for (int bank = 0; bank < 4; bank++) begin
      if (!banks[bank]) continue;
      polls = 0;
      do begin
        read_register(hst_register(bank, 8'h10), status);
        polls++;
      end while (status[2:0] != 0 && polls < 20000);
      if (status[2:0] != 0) fail($sformatf("bank %0d still clearing after %0d reads", bank, polls));
    end
  endtask

  task automatic bank_open(int bank, int start_channel, bit start_falling, logic [15:0] stops, bit stop_rising,
                           bit stop_falling, int shift, logic [31:0] offset);
    write_register(hst_register(bank, 8'h04), 32'(stops));
    write_register(hst_register(bank, 8'h08), offset);
    write_register(hst_register(bank, 8'h00), {18'h0, 6'(shift), 4'(start_channel), stop_falling, stop_rising,
                                               start_falling, 1'b1});
  endtask

  task automatic bank_close(int bank);
    logic [31:0] control;
    read_register(hst_register(bank, 8'h00), control);
    write_register(hst_register(bank, 8'h00), control & ~32'h1);
  endtask

  task automatic bank_wait_idle(int bank);
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(hst_register(bank, 8'h10), status);
      polls++;
    end while (status[2:0] != 0 && polls < 2000);
    if (status[2:0] != 0) fail($sformatf("bank %0d not idle after the close", bank));
  endtask

  // Counters through the unit's snapshot, then bins from first to last
  task automatic bank_read(int bank, int first_bin, int last_bin);
    logic [31:0] data;
    note($sformatf("HST_READ %0d %0d %0d", bank, first_bin, last_bin));
    read_register(hst_register(bank, 8'h00), data);
    read_register(hst_register(bank, 8'h10), data);
    for (int offset = 'h18; offset <= 'h50; offset += 8) begin
      read_register(hst_register(bank, 8'(offset)), data);
      read_register(hst_register(bank, 8'(offset + 4)), data);
    end
    for (int index = first_bin; index <= last_bin; index++) read_register(bin_register(bank, index), data);
  endtask

  // Coincidence counters
  task automatic coincidence_open(logic [31:0] masks [16], logic [15:0] window);
    write_register(20'h02808, 32'h1);
    write_register(20'h02804, 32'(window));
    for (int counter = 0; counter < 16; counter++) write_register(20'h02880 + 20'(4 * counter), masks[counter]);
    write_register(20'h02800, 32'h1);
  endtask

  task automatic coincidence_close_read();
    logic [31:0] status;
    logic [31:0] data;
    int          polls = 0;
    write_register(20'h02800, 32'h0);
    do begin
      read_register(20'h0280C, status);
      polls++;
    end while (status[1:0] != 0 && polls < 2000);
    if (status[1:0] != 0) fail("coincidence counters not idle after the close");
    note("CO_READ");
    for (int address = 'h02810; address <= 'h02824; address += 4) read_register(20'(address), data);
    for (int counter = 0; counter < 16; counter++) begin
      read_register(20'h02900 + 20'(8 * counter), data);
      read_register(20'h02904 + 20'(8 * counter), data);
    end
  endtask

  // Measurement contexts
  task automatic context_setup(int index, int mode, int start, int stop, int ready, int limit, int periods,
                               longint window, longint offset);
    write_register(msr_register(index, CTX_MODE), 32'(mode));
    write_register(msr_register(index, CTX_START_SOURCE), 32'(start));
    write_register(msr_register(index, CTX_STOP_SOURCE), 32'(stop));
    write_register(msr_register(index, CTX_READY_SOURCE), 32'(ready));
    write_register(msr_register(index, CTX_COUNT_LIMIT), 32'(limit));
    write_register(msr_register(index, CTX_PERIODS), 32'(periods));
    write_register(msr_register(index, CTX_WINDOW_LO), window[31:0]);
    write_register(msr_register(index, CTX_WINDOW_HI), {16'h0, window[47:32]});
    write_register(msr_register(index, CTX_OFFSET_LO), offset[31:0]);
    write_register(msr_register(index, CTX_OFFSET_HI), {16'h0, offset[47:32]});
  endtask

  task automatic context_wait_done(int index);
    logic [31:0] status;
    int          polls = 0;
    do begin
      read_register(msr_register(index, CTX_STATUS), status);
      polls++;
    end while (!status[1] && polls < 500);
    if (!status[1]) fail($sformatf("context %0d not done after the stop", index));
  endtask

  task automatic context_read(int index);
    logic [31:0] data;
    note($sformatf("MSR_READ %0d", index));
    read_register(msr_register(index, CTX_STATUS), data);
    for (int offset = 'h34; offset <= 'h88; offset += 4) read_register(msr_register(index, 8'(offset)), data);
  endtask

  // Bursts of start and stop edges whose order flips between raw and corrected time
  task automatic pair_traffic(int steps, int offsets [CHANNELS], bit instants);
    for (int step = 0; step < steps; step++) begin
      real base = u_line.edge_time(edge_now() + 16) + random_real(0.0, PERIOD);
      for (int channel = 0; channel < CHANNELS; channel++)
        if (last_edge_ps(channel) + offsets[channel] * LSB_PS + 4.5 * PERIOD > base)
          base = last_edge_ps(channel) + offsets[channel] * LSB_PS + 4.5 * PERIOD;
      if (instants && step % 10 == 9) begin
        // Every channel at one corrected instant, all rising or all falling. A channel at the
        // other level is first turned 1.5 clocks ahead, which keeps it clear of the dead time.
        bit level = (step % 20 == 9);
        for (int channel = 0; channel < CHANNELS; channel++)
          if (u_line.current_level(channel) == level) toggle_at(channel, base - 1.5 * PERIOD, offsets);
        for (int channel = 0; channel < CHANNELS; channel++) toggle_at(channel, base, offsets);
      end else begin
        for (int bank = 0; bank < 4; bank++) begin
          int start_channel = 4 * bank;
          toggle_at(start_channel, base, offsets);
          for (int stop = 1; stop < 4; stop++) begin
            real at = base + random_real(-0.5 * PERIOD, 2.5 * PERIOD);
            if ($urandom % 4 == 0) begin
              // A narrow pulse, often both edges in one sample
              toggle_at(start_channel + stop, at, offsets);
              toggle_at(start_channel + stop, at + random_real(150.0, 1500.0), offsets);
            end else begin
              toggle_at(start_channel + stop, at, offsets);
            end
          end
        end
      end
      wait_clocks(4 + $urandom % 4);
    end
  endtask

  // Histograms and coincidences on reordered pairs, then sixteen channels at one instant
  task automatic analysis_pairs(int offsets [CHANNELS]);
    logic [31:0] masks [16];
    logic [31:0] data;
    $display("analysis: histograms and coincidences on reordered pairs");
    bank_clear(4'hF);
    foreach (masks[counter]) masks[counter] = 32'h0;
    masks[0] = 32'h0001_FFFF;
    masks[1] = 32'h0003_0003;
    masks[2] = 32'h0003_000F;
    masks[3] = 32'h0002_00F0;
    masks[4] = 32'h0003_0001;
    masks[5] = 32'h0003_8421;
    masks[6] = 32'h0003_FFFF;
    for (int counter = 7; counter < 15; counter++) masks[counter] = {14'h0, 2'(1 + $urandom % 3), 16'($urandom)};
    for (int bank = 0; bank < 4; bank++)
      bank_open(bank, 4 * bank, bank % 2, 16'hE << (4 * bank), 1, 1, 6 + bank, 32'(bank * 700));
    masks[7] = 32'h0002_FFFF;
    coincidence_open(masks, 16'd900);
    wait_clocks(20);
    pair_traffic(150, offsets, 1);

    // Read a running bank: bins answer SLVERR with data 0, and a clear or a new stop mask is ignored
    read_register(hst_register(1, 8'h10), data);
    if (data[2:0] != 3'b001) fail($sformatf("HB_STATUS 0x%08h of a running bank", data));
    read_register(bin_register(1, 3), data, `HL_RESP_SLVERR);
    if (data != 0) fail($sformatf("bin read of a running bank returned 0x%08h", data));
    write_register(hst_register(1, 8'h0C), 32'h1);
    write_register(hst_register(1, 8'h04), 32'h0);
    read_register(hst_register(1, 8'h10), data);
    if (data[2]) fail("a clear of a running bank started the clear engine");
    pair_traffic(150, offsets, 1);
    wait_clocks(60);
    for (int bank = 0; bank < 4; bank++) bank_close(bank);
    for (int bank = 0; bank < 4; bank++) bank_wait_idle(bank);
    for (int bank = 0; bank < 4; bank++) bank_read(bank, 0, 383);
    coincidence_close_read();
  endtask

  // Every mode on every context, with random roles, limits and offsets
  task automatic analysis_modes(int rounds);
    for (int round = 0; round < rounds; round++) begin
      $display("analysis: measurement round %0d at edge %0d", round, edge_now());
      for (int index = 0; index < 8; index++) begin
        int     mode = (index + round) % 8;
        int     start = (2 * index + round) % CHANNELS;
        int     stop = (2 * index + 1 + round) % CHANNELS;
        int     ready = (2 * index + 2 + round) % CHANNELS;
        int     limits [5] = '{1, 3, 25, 0, 200};
        int     limit = limits[(index + 2 * round) % 5];
        longint offset = 0;
        longint window = 4096 * (4 + $urandom % 40) + $urandom % 4096;
        if ((index + round) % 5 == 2) offset = -RESULT_TOP + 40000 + $urandom % 20000;
        if ((index + round) % 5 == 4) offset = RESULT_TOP - $urandom % 2;
        if (mode >= 5 && (index + round) % 5 == 2) offset = 2 - RESULT_TOP;
        // Short windows count 0 or 1, so a count of 1 gives the largest result and a count of 0
        // against the largest offset the smallest one that a raw result can reach (-2^47 + 1)
        if (mode == 6) begin
          window = 3000;
          offset = (round % 2 == 0) ? 1 - RESULT_TOP : RESULT_TOP;
        end
        context_setup(index, mode, start | (($urandom % 2) << 8), stop | (($urandom % 2) << 8),
                      ready | (($urandom % 2) << 8), limit, (index + 3 * round) % 5, window, offset);
      end
      for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h1);
      // Same-polarity edges stay outside the dead time, which the accuracy check needs
      interval_min = 1.6;
      interval_max = 7.0;
      traffic_all(TRAFFIC_RANDOM);
      wait_clocks(1200 + $urandom % 600);
      traffic_stop();
      wait_clocks(64);
      for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
      for (int index = 0; index < 8; index++) context_wait_done(index);
      for (int index = 0; index < 8; index++) context_read(index);
    end
  endtask

  // Rising edges of some channels at one corrected instant, clear of the dead time
  task automatic rise_together(logic [15:0] channels, int offsets [CHANNELS]);
    real base = u_line.edge_time(edge_now() + 16);
    for (int channel = 0; channel < CHANNELS; channel++)
      if (channels[channel] && last_edge_ps(channel) + offsets[channel] * LSB_PS + 4.5 * PERIOD > base)
        base = last_edge_ps(channel) + offsets[channel] * LSB_PS + 4.5 * PERIOD;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!channels[channel]) continue;
      if (u_line.current_level(channel)) toggle_at(channel, base - 1.5 * PERIOD, offsets);
      toggle_at(channel, base, offsets);
    end
    wait_clocks(6);
  endtask

  // Placed start (channel 0), stop (1) and ready (2) events, with state left for the host stop
  task automatic analysis_directed(int offsets [CHANNELS]);
    $display("analysis: placed start, stop and ready events");
    context_setup(0, 1, 0, 1, 2, 0, 1, 0, 0);
    context_setup(1, 0, 0, 1, 2, 0, 1, 0, 0);
    context_setup(2, 6, 0, 1, 2, 0, 1, 4096 * 200, 0);
    context_setup(3, 5, 0, 1, 2, 0, 1, 0, 0);
    context_setup(4, 4, 0, 1, 2, 0, 0, 0, 0);
    context_setup(5, 4, 0, 1, 2, 0, 5, 0, 0);
    context_setup(6, 2, 2, 1, 0, 0, 1, 0, 0);
    // Every role on one edge: a stop, then a ready and then a start at one time
    context_setup(7, 1, 1, 1, 1, 0, 1, 0, 0);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h1);
    wait_clocks(40);
    for (int step = 0; step < 6; step++) begin
      rise_together(16'h0002, offsets);
      rise_together(16'h0004, offsets);
      rise_together(16'h0004, offsets);
      rise_together(16'h0002, offsets);
      rise_together(16'h0001, offsets);
      rise_together(16'h0004, offsets);
      rise_together(16'h0002, offsets);
      rise_together(16'h0007, offsets);
      rise_together(16'h0002, offsets);
    end

    // Arm and start, then stop from the host while the start is pending
    rise_together(16'h0004, offsets);
    rise_together(16'h0001, offsets);
    wait_clocks(60);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
  endtask

  // A context on every channel pair at the capture limit, while channels 0 and 8 stream
  task automatic analysis_full_rate();
    int modes [8] = '{0, 1, 2, 3, 4, 5, 6, 0};
    $display("analysis: a context on every channel pair at the capture limit");
    for (int index = 0; index < 8; index++) begin
      context_setup(index, modes[index], 2 * index | ((index / 7) << 8), (2 * index + 1) | ((index % 2) << 8),
                    (2 * index + 1) | (((index + 1) % 2) << 8), 0, 3, 4096 * 5 + 77, 0);
      write_register(msr_register(index, CTX_CONTROL), 32'h1);
    end

    // Each polarity about every 3.05 clocks, just outside the dead time
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * (1.52 + 0.002 * channel);
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    wait_clocks(1200);
    traffic_stop();
    wait_clocks(64);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
  endtask

  // Analysis soft reset in mid-traffic, an access in the first clock after it, then a clean run
  task automatic analysis_soft_reset();
    logic [31:0] data;
    longint      reset_start;
    longint      reset_clocks;
    logic [31:0] masks [16];
    $display("analysis: soft reset of the analysis units in mid-traffic");
    for (int index = 0; index < 8; index++) begin
      context_setup(index, 3, index, 0, 0, 0, 1, 0, 0);
      write_register(msr_register(index, CTX_CONTROL), 32'h1);
    end
    bank_clear(4'h1);
    bank_open(0, 0, 0, 16'h0006, 1, 1, 8, 0);
    foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h1 << counter);
    coincidence_open(masks, 16'd0);
    interval_min = 1.6;
    interval_max = 6.0;
    traffic_all(TRAFFIC_RANDOM);
    wait_clocks(800);
    u_host.random_delays = 0;
    note("ANALYSIS_RESET");
    reset_start = edge_now();
    write_register(`HL_REG_SOFT_RESET, 32'h1 << `HL_RESET_ANALYSIS);
    reset_clocks = edge_now() - reset_start;
    write_register(msr_register(0, CTX_CONTROL), 32'h1);
    $display("analysis: soft reset answered after %0d clocks, START accepted %0d clocks after it", reset_clocks,
             u_host.last_accept_clocks);

    // A STOP before the run's start time ends it at that time with no result
    write_register(msr_register(0, CTX_CONTROL), 32'h2);
    context_wait_done(0);

    // The banks clear their bins during the reset, so the response cannot come sooner
    if (reset_clocks < FULL_BINS / 2) fail($sformatf("analysis soft reset answered after %0d clocks", reset_clocks));
    u_host.random_delays = 1;
    read_register(hst_register(0, 8'h00), data);
    if (data[0]) fail("HB_CTRL.RUN still set after the analysis soft reset");
    read_register(20'h02800, data);
    if (data[0]) fail("CO_CTRL.RUN still set after the analysis soft reset");
    bank_read(0, 0, 63);
    note("CO_READ");
    for (int address = 'h02810; address <= 'h02824; address += 4) read_register(20'(address), data);
    for (int counter = 0; counter < 16; counter++) begin
      read_register(20'h02900 + 20'(8 * counter), data);
      read_register(20'h02904 + 20'(8 * counter), data);
    end
    for (int index = 0; index < 8; index++) context_read(index);
    expect_irq(`HL_IRQ_RESET_DONE, 1, "RESET_DONE after the analysis soft reset");

    // A clean run on the same traffic
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h1);
    bank_open(0, 0, 0, 16'h0006, 1, 1, 8, 0);
    wait_clocks(600);
    traffic_stop();
    wait_clocks(64);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
    bank_close(0);
    bank_wait_idle(0);
    bank_read(0, 0, 383);
  endtask

  // A disabled channel's lane delay changes while the other fifteen run: no lane edge lost or repeated
  task automatic analysis_lane_offset(int offsets [CHANNELS]);
    logic [31:0] masks [16];
    $display("analysis: offset of a disabled channel changed under traffic");
    traffic_stop();
    analysis_channels(16'hFFFE, 16'h0002);
    wait_idle(0);
    write_register(channel_register(0, `HL_CH_OFFSET), 32'hFFFF_8000);
    write_register(`HL_REG_APPLY, 32'h1);
    foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h1 << counter);
    masks[0] = 32'h0;
    coincidence_open(masks, 16'd0);
    for (int index = 0; index < 8; index++) begin
      context_setup(index, 3, 1 + index, 0, 0, 0, 1, 0, 0);
      write_register(msr_register(index, CTX_CONTROL), 32'h1);
    end
    bank_clear(4'hF);
    for (int bank = 0; bank < 4; bank++) bank_open(bank, 4 * bank + 1, 0, 16'h000C << (4 * bank), 1, 1, 10, 0);
    for (int channel = 1; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * (4.0 + 0.01 * channel);
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
      traffic[channel] = TRAFFIC_PERIODIC;
    end
    wait_clocks(1000);
    note("OFFSET_CHANGE 0");
    write_register(channel_register(0, `HL_CH_OFFSET), 32'h0);
    write_register(`HL_REG_APPLY, 32'h1);
    wait_clocks(1000);
    write_register(channel_register(0, `HL_CH_OFFSET), 32'hFFFF_8000);
    write_register(`HL_REG_APPLY, 32'h1);
    wait_clocks(1000);
    traffic_stop();
    wait_clocks(64);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
    for (int bank = 0; bank < 4; bank++) bank_close(bank);
    for (int bank = 0; bank < 4; bank++) bank_wait_idle(bank);
    for (int bank = 0; bank < 4; bank++) bank_read(bank, 0, 127);
    coincidence_close_read();
    write_register(channel_register(0, `HL_CH_OFFSET), 32'(offsets[0]) & 32'hFFFF);
    write_register(`HL_REG_APPLY, 32'h1);
  endtask

  task automatic test_analysis();
    int     offsets [CHANNELS];
    longint first;
    foreach (offsets[channel]) begin
      case (channel % 4)
        0: offsets[channel] = -32768 + int'($urandom % 4096);
        1: offsets[channel] = 32767 - int'($urandom % 4096);
        default: offsets[channel] = int'($urandom % 65536) - 32768;
      endcase
    end
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);
    analysis_channels('1, 16'h0101);
    first = edge_now();
    analysis_pairs(offsets);
    analysis_modes(8);
    analysis_directed(offsets);
    analysis_full_rate();
    analysis_soft_reset();
    analysis_lane_offset(offsets);
    traffic_stop();
    drain();
    log_counters("analysis");
    segment("analysis", first, edge_now(), "exact", 0, 0);
  endtask

  // Four hits per clock across the four banks, one bank on a single bin, every bin read back
  task automatic test_histogram();
    int     offsets [CHANNELS];
    longint first;
    longint clocks_run = 20000;
    longint traffic_start;
    logic [31:0] data;
    void'($value$plusargs("HISTOGRAM_CLOCKS=%d", clocks_run));
    foreach (offsets[channel]) offsets[channel] = 0;
    poll_min = 16;
    poll_max = 64;
    bring_up(15, '0, offsets);
    analysis_channels('1, 16'h0001);
    first = edge_now();

    // A clearing bank answers bin reads with SLVERR and data 0
    write_register(hst_register(0, 8'h0C), 32'h1);
    read_register(hst_register(0, 8'h10), data);
    if (!data[2]) fail($sformatf("HB_STATUS 0x%08h after a clear", data));
    read_register(bin_register(0, 100), data, `HL_RESP_SLVERR);
    if (data != 0) fail($sformatf("bin read of a clearing bank returned 0x%08h", data));
    bank_clear(4'hF);
    bank_open(0, 0, 0, 16'h000F, 1, 1, 16, 0);
    bank_open(1, 4, 0, 16'h00F0, 1, 1, 6, 0);
    bank_open(2, 8, 1, 16'h0F00, 1, 1, 9, 3000);
    bank_open(3, 12, 0, 16'hF000, 1, 1, 0, 12000);
    wait_clocks(20);

    // One edge every four clocks on every channel, the four of a bank a clock apart
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * 4.0;
      next_edge[channel] = u_line.edge_time(edge_now() + 8) + PERIOD * (channel % 4) + random_real(0.0, 0.2 * PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    traffic_start = edge_now();
    note("HISTOGRAM_TRAFFIC");
    while (edge_now() - traffic_start < clocks_run) begin
      wait_clocks(4096);
      $display("histogram: %0d clocks of traffic, %0d edges driven", edge_now() - traffic_start, total_edges());
    end
    traffic_stop();
    note("HISTOGRAM_TRAFFIC_END");
    wait_clocks(64);
    for (int bank = 0; bank < 4; bank++) bank_close(bank);
    for (int bank = 0; bank < 4; bank++) bank_wait_idle(bank);
    u_host.random_delays = 0;
    for (int bank = 0; bank < 4; bank++) begin
      $display("histogram: reading the %0d bins of bank %0d", FULL_BINS, bank);
      bank_read(bank, 0, FULL_BINS - 1);
    end
    u_host.random_delays = 1;

    // Fifteen stop channels at the capture limit into one bank, far beyond one stop per clock:
    // stops are lost, and the counters still add up to the stops of the interval
    $display("histogram: fifteen stop channels at the capture limit into bank 1");
    bank_clear(4'h2);
    bank_open(1, 0, 0, 16'hFFFE, 1, 1, 10, 0);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * (1.52 + 0.002 * channel);
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + random_real(0.0, PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    wait_clocks(600);
    traffic_stop();
    wait_clocks(64);
    bank_close(1);
    bank_wait_idle(1);
    note("HST_LOSSY 1");
    bank_read(1, 0, 63);
    drain();
    log_counters("histogram");
    segment("histogram", first, edge_now(), "exact", 0, 0);
  endtask

  // Write response latency seen at the stream writer, from a burst's completion to its response
  longint latency_clock = 0;
  longint latency_low = -1;
  longint latency_high = -1;
  longint latency_sum = 0;
  longint latency_bursts = 0;
  longint burst_addresses [$];
  longint burst_lasts [$];
  longint burst_completions [$];

  always @(posedge clk) begin
    latency_clock++;
    if (!rst_n) begin
      burst_addresses.delete();
      burst_lasts.delete();
      burst_completions.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) burst_addresses.push_back(latency_clock);
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) burst_lasts.push_back(latency_clock);
      while (burst_addresses.size() > 0 && burst_lasts.size() > 0) begin
        automatic longint address_clock = burst_addresses.pop_front();
        automatic longint last_clock = burst_lasts.pop_front();
        burst_completions.push_back(address_clock > last_clock ? address_clock : last_clock);
      end
      if (m_axi_bvalid && m_axi_bready && burst_completions.size() > 0) begin
        automatic longint latency = latency_clock - burst_completions.pop_front();
        if (latency_low < 0 || latency < latency_low) latency_low = latency;
        if (latency > latency_high) latency_high = latency;
        latency_sum += latency;
        latency_bursts++;
      end
    end
  end

  // The memory answers a burst 100 to 400 clocks after it completes, seen one clock later here.
  // Responses leave in order, so a short draw behind a long one is pushed out and the low end is
  // seen rarely: it is only required within 100 clocks of the shortest draw.
  function automatic void check_write_latency(string name);
    longint drawn_min = longint'(u_memory.latency_min);
    longint drawn_max = longint'(u_memory.latency_max);
    $display("%s: %0d write responses %0d to %0d clocks after the burst, mean %.1f (memory draws %0d to %0d)",
             name, latency_bursts, latency_low, latency_high,
             real'(latency_sum) / real'(latency_bursts > 0 ? latency_bursts : 1), drawn_min, drawn_max);
    if (latency_bursts < 1000) fail($sformatf("only %0d write responses seen", latency_bursts));
    if (latency_low < drawn_min + 1) fail($sformatf("write response after %0d clocks", latency_low));
    if (latency_low > drawn_min + 100 || latency_high < drawn_max - 50)
      fail($sformatf("write latency %0d to %0d does not span the drawn range", latency_low, latency_high));
    $fdisplay(log_file, "G %0d WRITE_LATENCY %0d %0d %0d", edge_now(), latency_low, latency_high, latency_bursts);
  endfunction

  // Stream target with every analysis unit loaded
  task automatic test_stream_analysis();
    int          offsets [CHANNELS];
    longint      first;
    logic [31:0] masks [16];
    int          bins_read = 1024;
    void'($value$plusargs("STREAM_BINS=%d", bins_read));
    foreach (offsets[channel]) offsets[channel] = (channel % 2) ? 32767 : -32768;
    poll_min = 16;
    poll_max = 32;
    bring_up(20, '0, offsets);
    analysis_channels('1, 16'h1111);
    bank_clear(4'hF);
    for (int bank = 0; bank < 4; bank++)
      bank_open(bank, 4 * bank, 0, 16'hF << (4 * bank), 1, 1, bank == 0 ? 16 : 8 + bank, 0);
    foreach (masks[counter]) masks[counter] = 32'h0003_0000 | (32'h3 << (counter % 15));
    masks[15] = 32'h0003_FFFF;
    coincidence_open(masks, 16'd20000);
    for (int index = 0; index < 8; index++) begin
      context_setup(index, 0, 2 * index, 2 * index + 1, 0, 0, 1, 0, 0);
      write_register(msr_register(index, CTX_CONTROL), 32'h1);
    end
    wait_clocks(20);

    // One edge every four clocks on every channel: one streamed tag per clock
    first = edge_now();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      interval_period[channel] = PERIOD * 4.0;
      next_edge[channel] = u_line.edge_time(edge_now() + 4) + PERIOD * (channel % 4) + random_real(0.0, PERIOD);
    end
    traffic_all(TRAFFIC_PERIODIC);
    $display("stream-analysis: %0d streamed tags at one per clock, all sixteen channels into the analysis units",
             stream_tags);
    while (total_edges() / 4 < stream_tags) begin
      wait_clocks(4096);
      if (edge_now() % 65536 < 4096)
        $display("stream-analysis: %0d edges driven, %0d records consumed", total_edges(), consumed);
    end
    traffic_stop();
    wait_clocks(64);
    for (int index = 0; index < 8; index++) write_register(msr_register(index, CTX_CONTROL), 32'h2);
    for (int index = 0; index < 8; index++) context_wait_done(index);
    for (int index = 0; index < 8; index++) context_read(index);
    for (int bank = 0; bank < 4; bank++) bank_close(bank);
    for (int bank = 0; bank < 4; bank++) bank_wait_idle(bank);
    u_host.random_delays = 0;
    for (int bank = 0; bank < 4; bank++) begin
      $display("stream-analysis: reading bins 0 to %0d of bank %0d", bins_read - 1, bank);
      bank_read(bank, 0, bins_read - 1);
    end
    u_host.random_delays = 1;
    coincidence_close_read();
    drain();
    log_counters("stream");
    segment("stream", first, edge_now(), "exact", 0, 0);

    log_stream_rate("stream-analysis", "records", u_memory.record_writes);
    check_write_latency("stream-analysis");
    if (overflow_records != 0) fail($sformatf("%0d overflow records", overflow_records));
    if (tag_records < stream_tags) fail($sformatf("%0d tags in the ring, %0d streamed", tag_records, stream_tags));
  endtask

  task automatic run_analysis_test(string name, output bit found);
    found = 1;
    case (name)
      "analysis": test_analysis();
      "histogram": test_histogram();
      "stream-analysis": test_stream_analysis();
      default: found = 0;
    endcase
  endtask
