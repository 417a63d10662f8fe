// Analysis bus driver

  localparam longint BUS_PERIOD = `HL_PERIOD_LSB;
  localparam int     BUS_SETTLE = `HL_BUS_SETTLE;

  typedef logic [`HL_TIME_WIDTH-1:0] bus_time_t;

  typedef struct {
    int     channel;
    bit     falling;
    longint offset;
  } bus_event_t;

  // Times are kept as offsets from the horizon of clock 0, so the generator never wraps
  bus_time_t  horizon_base = '0;
  bus_event_t arrivals [longint][$];
  longint     lane_last_clock [CHANNELS];
  longint     lane_last_offset [CHANNELS];
  longint     bus_events = 0;
  longint     bus_clock = 0;
  int         bus_log = 0;

  function automatic bus_time_t bus_time_of(longint offset);
    return horizon_base + bus_time_t'(offset);
  endfunction

  function automatic longint horizon_offset(longint clock);
    return BUS_PERIOD * clock;
  endfunction

  function automatic void bus_reset_lanes();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      lane_last_clock[channel] = -1;
      lane_last_offset[channel] = -(longint'(1) << 60);
    end
  endfunction

  // Earliest and latest clock at which an event of this time may arrive:
  // horizon(t - 1) <= time < horizon(t + BUS_SETTLE)
  function automatic longint first_arrival(longint offset);
    return offset / BUS_PERIOD - BUS_SETTLE + 1;
  endfunction

  function automatic longint last_arrival(longint offset);
    return offset / BUS_PERIOD + 1;
  endfunction

  // Post an event: lag 0 is the earliest clock the bus allows, BUS_SETTLE the latest.
  // A lane carries one event per clock in non-decreasing time, so a busy lane pushes the
  // event later, and an event that no longer fits is a generator error.
  function automatic bit post(int channel, bit falling, longint offset, int lag);
    longint clock = first_arrival(offset) + lag;
    if (clock < bus_clock + 2) clock = bus_clock + 2;
    if (clock <= lane_last_clock[channel]) clock = lane_last_clock[channel] + 1;
    if (offset < lane_last_offset[channel]) begin
      $error("bus driver: lane %0d time %0d before its previous %0d", channel, offset, lane_last_offset[channel]);
      return 0;
    end
    if (clock > last_arrival(offset)) begin
      $error("bus driver: lane %0d event at %0d has no free clock (last %0d, now %0d)", channel, offset,
             lane_last_clock[channel], bus_clock);
      return 0;
    end
    arrivals[clock].push_back('{channel, falling, offset});
    lane_last_clock[channel] = clock;
    lane_last_offset[channel] = offset;
    return 1;
  endfunction

  // Earliest time offset an event may still be given, for scenarios planning ahead
  function automatic longint bus_free_offset();
    return horizon_offset(bus_clock + 2);
  endfunction

  // Drive the lanes and the horizon for the coming clock
  always @(negedge clk) begin : drive_bus
    logic [CHANNELS-1:0]                valid;
    logic [CHANNELS-1:0]                falling;
    logic [CHANNELS*`HL_TIME_WIDTH-1:0] times;
    bus_event_t                         item;
    valid = '0;
    falling = '0;
    times = '0;
    if (arrivals.exists(bus_clock)) begin
      for (int index = 0; index < arrivals[bus_clock].size(); index++) begin
        item = arrivals[bus_clock][index];
        if (valid[item.channel]) $fatal(1, "bus driver: two events on lane %0d in clock %0d", item.channel, bus_clock);
        if (item.offset < horizon_offset(bus_clock - 1) || item.offset >= horizon_offset(bus_clock + BUS_SETTLE))
          $fatal(1, "bus driver: event at %0d outside the bus window of clock %0d", item.offset, bus_clock);
        valid[item.channel] = 1'b1;
        falling[item.channel] = item.falling;
        times[item.channel*`HL_TIME_WIDTH +: `HL_TIME_WIDTH] = bus_time_of(item.offset);
        bus_events++;
        if (bus_log != 0)
          $fdisplay(bus_log, "B %0d %0d %0d %015h", bus_clock, item.channel, item.falling, bus_time_of(item.offset));
      end
      arrivals.delete(bus_clock);
    end
    bus_valid = valid;
    bus_falling = falling;
    bus_time = times;
    bus_horizon = bus_time_of(horizon_offset(bus_clock));
  end

  always @(posedge clk) bus_clock++;
