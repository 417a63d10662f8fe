// Histogram and coincidence registers

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_regs #(
    parameter integer CHANNELS = 16,
    parameter integer HST_BANKS = 4,
    parameter integer BINS = 16384,
    parameter integer BIN_BITS = $clog2(BINS)
) (
    input                                                            clk,
    input                                                            rst_n,
    input                                                            flush,
    input                                                            reset_busy,
    input                                                            unit_request,
    input                                                            unit_write,
    input  [                              `HL_AXIL_ADDR_WIDTH-1:0]   unit_address,
    input  [                              `HL_AXIL_DATA_WIDTH-1:0]   unit_write_data,
    input  [                          `HL_AXIL_DATA_WIDTH/8-1:0]     unit_write_strobe,
    output                                                           unit_done,
    output [                              `HL_AXIL_DATA_WIDTH-1:0]   unit_read_data,
    output                                                           unit_error,
    input  [                                   `HL_TIME_WIDTH-1:0]   horizon,
    output [                    HST_BANKS*`HL_CHANNEL_WIDTH-1:0]     start_channel,
    output [                                        HST_BANKS-1:0]   start_falling,
    output [                                        HST_BANKS-1:0]   stop_rising,
    output [                                        HST_BANKS-1:0]   stop_falling,
    output [                                 HST_BANKS*CHANNELS-1:0] stop_mask,
    output [                 HST_BANKS*`HL_HST_OFFSET_WIDTH-1:0]     offset,
    output [                  HST_BANKS*`HL_HST_SHIFT_WIDTH-1:0]     shift,
    output [                                        HST_BANKS-1:0]   bank_run_set,
    output [                                        HST_BANKS-1:0]   bank_run_clear,
    output [                                        HST_BANKS-1:0]   bank_clear,
    output [                   HST_BANKS*`HL_HST_NEAR_WIDTH-1:0]     bank_open_near,
    output [                   HST_BANKS*`HL_HST_NEAR_WIDTH-1:0]     bank_close_near,
    output [                                        HST_BANKS-1:0]   read_request,
    output [                                         BIN_BITS-1:0]   read_bin,
    input  [                                        HST_BANKS-1:0]   read_done,
    input  [                 HST_BANKS*`HL_HST_BIN_WIDTH-1:0]        read_data,
    input  [HST_BANKS*`HL_HB_COUNTERS*`HL_HST_COUNTER_WIDTH-1:0]     bank_counters,
    input  [                                        HST_BANKS-1:0]   bank_running,
    input  [                                        HST_BANKS-1:0]   bank_busy,
    input  [                                        HST_BANKS-1:0]   bank_clearing,
    input  [                                        HST_BANKS-1:0]   bank_clear_done,
    input  [                                        HST_BANKS-1:0]   bank_idle_event,
    output [                             `HL_HST_WINDOW_WIDTH-1:0]   window,
    output [                          `HL_HST_COUNTERS*CHANNELS-1:0] coinc_mask,
    output [                                 `HL_HST_COUNTERS-1:0]   coinc_rising,
    output [                                 `HL_HST_COUNTERS-1:0]   coinc_falling,
    output                                                           coinc_run_set,
    output                                                           coinc_run_clear,
    output                                                           coinc_clear,
    output [                               `HL_HST_NEAR_WIDTH-1:0]   coinc_open_near,
    output [                               `HL_HST_NEAR_WIDTH-1:0]   coinc_close_near,
    input  [         `HL_HST_COUNTERS*`HL_HST_COUNTER_WIDTH-1:0]     coinc_counts,
    input  [                            `HL_HST_COUNTER_WIDTH-1:0]   coinc_lost,
    input                                                            coinc_running,
    input                                                            coinc_busy,
    input                                                            coinc_idle_event,
    output                                                           irq_event
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR_WIDTH = `HL_HST_NEAR_WIDTH;
  localparam integer COUNTERS = `HL_HST_COUNTERS;
  localparam integer COUNTER_WIDTH = `HL_HST_COUNTER_WIDTH;
  localparam integer BANK_COUNTERS = `HL_HB_COUNTERS;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_HST_OFFSET_WIDTH;
  localparam integer SHIFT_WIDTH = `HL_HST_SHIFT_WIDTH;
  localparam integer WINDOW_WIDTH = `HL_HST_WINDOW_WIDTH;
  localparam integer MASK_WIDTH = CHANNELS + 2;
  localparam integer HIGH_WIDTH = COUNTER_WIDTH - DATA_WIDTH;
  localparam integer TIME_HIGH_WIDTH = TIME_WIDTH - DATA_WIDTH;
  localparam integer BANK_WIDTH = 3;
  localparam [BANK_WIDTH-1:0] BANK_LIMIT = HST_BANKS[BANK_WIDTH-1:0];
  localparam [16:0] BIN_LIMIT = BINS[16:0];
  localparam [`HL_AXIL_ADDR_WIDTH-1:0] HST_BASE = `HL_REG_HST_BASE;
  localparam [10:0] MASK_OFFSET = `HL_CO_MASK_BASE;
  localparam [10:0] COUNT_OFFSET = `HL_CO_COUNT_BASE;
  localparam [3:0] MASK_AREA = MASK_OFFSET[10:7];
  localparam [3:0] COUNT_AREA = COUNT_OFFSET[10:7];

  // Reset of the data registers
  reg                             data_rst_n_reg;

  // Request
  reg                             pending_reg;
  reg                             waiting_bin_reg;
  reg  [DATA_WIDTH-1:0]           bin_value;
  reg                             done_reg;
  reg                             error_reg;
  reg  [DATA_WIDTH-1:0]           data_reg;
  wire                            take;
  wire [DATA_WIDTH-1:0]           write_mask;
  wire [DATA_WIDTH-1:0]           written;

  // Decode
  wire                            bin_space;
  wire                            register_space;
  wire                            coinc_space;
  wire [BANK_WIDTH-1:0]           bank;
  wire                            bank_present;
  wire [7:0]                      bank_offset;
  wire [10:0]                     coinc_offset;
  wire [1:0]                      bin_bank;
  wire [15:0]                     bin_index;
  wire                            bin_bank_present;
  wire                            bin_bank_idle;
  wire                            bin_read;
  wire [HST_BANKS-1:0]            bank_select;
  wire                            counter_area;
  reg                             bin_space_reg;
  reg                             bin_bank_present_reg;
  reg                             bank_present_reg;
  reg                             coinc_space_reg;
  reg  [HST_BANKS-1:0]            bank_hit_reg;
  reg                             counter_area_reg;
  reg                             counter_high_reg;
  reg  [4:0]                      counter_index_reg;
  reg                             mask_area_reg;
  reg                             count_area_reg;
  reg  [COUNTERS-1:0]             coinc_hit_reg;

  // Settings
  reg  [HST_BANKS*CHANNEL_WIDTH-1:0] start_channel_reg;
  reg  [HST_BANKS-1:0]               start_falling_reg;
  reg  [HST_BANKS-1:0]               stop_rising_reg;
  reg  [HST_BANKS-1:0]               stop_falling_reg;
  reg  [HST_BANKS*CHANNELS-1:0]      stop_mask_reg;
  reg  [HST_BANKS*OFFSET_WIDTH-1:0]  offset_reg;
  reg  [HST_BANKS*SHIFT_WIDTH-1:0]   shift_reg;
  reg  [HST_BANKS*TIME_WIDTH-1:0]    bank_open_reg;
  reg  [HST_BANKS*TIME_WIDTH-1:0]    bank_close_reg;
  reg  [HST_BANKS-1:0]               clear_notify_reg;
  reg  [WINDOW_WIDTH-1:0]            window_reg;
  reg  [COUNTERS*MASK_WIDTH-1:0]     coinc_mask_reg;
  reg  [TIME_WIDTH-1:0]              coinc_open_reg;
  reg  [TIME_WIDTH-1:0]              coinc_close_reg;
  reg  [DATA_WIDTH-1:0]              snapshot_reg;
  reg                                irq_reg;
  wire [TIME_WIDTH-1:0]              edge_time;

  // Write decisions
  reg  [HST_BANKS-1:0]            run_set;
  reg  [HST_BANKS-1:0]            run_clear;
  reg  [HST_BANKS-1:0]            clear_command;
  reg                             coinc_set;
  reg                             coinc_stop;
  reg                             coinc_zero;
  wire [HST_BANKS-1:0]            bank_idle;
  wire                            coinc_idle;

  // Read
  reg  [DATA_WIDTH-1:0]           read_value;
  reg                             read_error;
  reg                             snapshot_load;
  reg  [DATA_WIDTH-1:0]           snapshot_value;
  integer                         index;
  wire [7:0]                      counter_offset;
  wire [4:0]                      counter_index;
  wire [HST_BANKS-1:0]            bank_hit;
  wire                            mask_area;
  wire                            count_area;
  wire [3:0]                      coinc_counter;
  wire [COUNTERS-1:0]             coinc_hit;
  reg  [BANK_COUNTERS*COUNTER_WIDTH-1:0] block_counters;
  reg  [COUNTER_WIDTH-1:0]        bank_counter;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Take a request outside the soft reset and the clock of its pulse
  assign take = pending_reg && !reset_busy && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else if (unit_request || (flush && waiting_bin_reg && !(|read_done))) begin
      pending_reg <= 1'b1;
    end else if (take) begin
      pending_reg <= 1'b0;
    end
  end

  // Decode the address
  assign bin_space      = (unit_address[`HL_AXIL_ADDR_WIDTH-1:`HL_REG_BIN_SPAN] == `HL_HST_BIN_SELECT);
  assign register_space = (unit_address[`HL_AXIL_ADDR_WIDTH-1:`HL_REG_HST_SPAN] ==
                           HST_BASE[`HL_AXIL_ADDR_WIDTH-1:`HL_REG_HST_SPAN]);
  assign coinc_space    = register_space && unit_address[`HL_HST_COINC_BIT];
  assign bank           = unit_address[`HL_HST_COINC_BIT-1:`HL_HST_BANK_SPAN];
  assign bank_present   = register_space && !coinc_space && (bank < BANK_LIMIT);
  assign bank_offset    = unit_address[`HL_HST_BANK_SPAN-1:0];
  assign coinc_offset   = unit_address[`HL_HST_COINC_BIT-1:0];
  assign bin_bank       = unit_address[17:16];
  assign bin_index      = {2'b00, unit_address[15:2]};
  assign bin_bank_present = ({1'b0, bin_bank} < BANK_LIMIT) && ({1'b0, bin_index} < BIN_LIMIT);

  assign counter_offset = bank_offset - `HL_HB_COUNTER_BASE;
  assign counter_index  = counter_offset[7:3];
  assign bank_hit       = {{(HST_BANKS - 1) {1'b0}}, 1'b1} << bank;
  assign mask_area      = (coinc_offset[10:7] == MASK_AREA) && (coinc_offset[6] == 1'b0) &&
                          (coinc_offset[1:0] == 2'b00);
  assign count_area     = (coinc_offset[10:7] == COUNT_AREA) && (coinc_offset[1:0] == 2'b00);
  assign coinc_counter  = mask_area ? coinc_offset[5:2] : coinc_offset[6:3];
  assign coinc_hit      = {{(COUNTERS - 1) {1'b0}}, 1'b1} << coinc_counter;
  assign counter_area   = (bank_offset >= `HL_HB_COUNTER_BASE) && (bank_offset <= `HL_HB_COUNTER_LAST);

  // Register the decode with the request. The address is held until the
  // answer and a request is taken a clock after its pulse at the earliest,
  // so every use below sees the address of its own access.
  always @(posedge clk) begin
    if (!rst_n) begin
      bin_space_reg        <= 1'b0;
      bin_bank_present_reg <= 1'b0;
      bank_present_reg     <= 1'b0;
      coinc_space_reg      <= 1'b0;
      bank_hit_reg         <= {HST_BANKS{1'b0}};
      counter_area_reg     <= 1'b0;
      counter_high_reg     <= 1'b0;
      counter_index_reg    <= 5'd0;
      mask_area_reg        <= 1'b0;
      count_area_reg       <= 1'b0;
      coinc_hit_reg        <= {COUNTERS{1'b0}};
    end else if (unit_request) begin
      bin_space_reg        <= bin_space;
      bin_bank_present_reg <= bin_bank_present;
      bank_present_reg     <= bank_present;
      coinc_space_reg      <= coinc_space;
      bank_hit_reg         <= bank_hit;
      counter_area_reg     <= counter_area;
      counter_high_reg     <= counter_offset[2];
      counter_index_reg    <= counter_index;
      mask_area_reg        <= mask_area;
      count_area_reg       <= count_area;
      coinc_hit_reg        <= coinc_hit;
    end
  end

  // Pick the addressed bank's counter
  always @(*) begin
    block_counters = {(BANK_COUNTERS * COUNTER_WIDTH) {1'b0}};
    for (index = 0; index < HST_BANKS; index = index + 1) begin
      if (bank_hit_reg[index]) begin
        block_counters = bank_counters[index*BANK_COUNTERS*COUNTER_WIDTH+:BANK_COUNTERS*COUNTER_WIDTH];
      end
    end
    case (counter_index_reg)
      5'd0: bank_counter = block_counters[0*COUNTER_WIDTH+:COUNTER_WIDTH];
      5'd1: bank_counter = block_counters[1*COUNTER_WIDTH+:COUNTER_WIDTH];
      5'd2: bank_counter = block_counters[2*COUNTER_WIDTH+:COUNTER_WIDTH];
      5'd3: bank_counter = block_counters[3*COUNTER_WIDTH+:COUNTER_WIDTH];
      5'd4: bank_counter = block_counters[4*COUNTER_WIDTH+:COUNTER_WIDTH];
      default: bank_counter = block_counters[5*COUNTER_WIDTH+:COUNTER_WIDTH];
    endcase
  end
  assign bank_idle  = ~(bank_running | bank_busy | bank_clearing);
  assign coinc_idle = !coinc_running && !coinc_busy;
  assign bank_select = {{(HST_BANKS - 1) {1'b0}}, 1'b1} << bin_bank;
  assign bin_bank_idle = |(bank_select & bank_idle);
  assign bin_read = take && bin_space_reg && !unit_write && bin_bank_present_reg && bin_bank_idle;

  // Merge the written bytes into the old value
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < DATA_WIDTH / 8; byte_index = byte_index + 1) begin : g_strobe
      assign write_mask[byte_index*8+:8] = {8{unit_write_strobe[byte_index]}};
    end
  endgenerate

  assign written = unit_write_data & write_mask;
  assign edge_time = horizon + `HL_HST_OPEN_LEAD;

  // Writes
  always @(*) begin
    run_set = {HST_BANKS{1'b0}};
    run_clear = {HST_BANKS{1'b0}};
    clear_command = {HST_BANKS{1'b0}};
    coinc_set = 1'b0;
    coinc_stop = 1'b0;
    coinc_zero = 1'b0;
    if (take && unit_write && bank_present_reg) begin
      for (index = 0; index < HST_BANKS; index = index + 1) begin
        if (bank_hit_reg[index]) begin
          if (bank_offset == `HL_HB_CTRL && unit_write_strobe[0]) begin
            run_set[index] = bank_idle[index] && unit_write_data[`HL_HB_RUN];
            run_clear[index] = bank_running[index] && !unit_write_data[`HL_HB_RUN];
          end
          clear_command[index] = (bank_offset == `HL_HB_COMMAND) && unit_write_strobe[0] &&
                                 unit_write_data[0] && bank_idle[index];
        end
      end
    end
    if (take && unit_write && coinc_space_reg) begin
      coinc_set = (coinc_offset == `HL_CO_CTRL) && unit_write_strobe[0] && unit_write_data[0] && coinc_idle;
      coinc_stop = (coinc_offset == `HL_CO_CTRL) && unit_write_strobe[0] && !unit_write_data[0] && coinc_running;
      coinc_zero = (coinc_offset == `HL_CO_COMMAND) && unit_write_strobe[0] && unit_write_data[0] && coinc_idle;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      start_channel_reg <= {(HST_BANKS * CHANNEL_WIDTH) {1'b0}};
      start_falling_reg <= {HST_BANKS{1'b0}};
      stop_rising_reg   <= {HST_BANKS{1'b0}};
      stop_falling_reg  <= {HST_BANKS{1'b0}};
      stop_mask_reg     <= {(HST_BANKS * CHANNELS) {1'b0}};
      offset_reg        <= {(HST_BANKS * OFFSET_WIDTH) {1'b0}};
      shift_reg         <= {(HST_BANKS * SHIFT_WIDTH) {1'b0}};
      window_reg        <= {WINDOW_WIDTH{1'b0}};
      coinc_mask_reg    <= {(COUNTERS * MASK_WIDTH) {1'b0}};
    end else if (take && unit_write && bank_present_reg) begin
      for (index = 0; index < HST_BANKS; index = index + 1) begin
        if (bank_hit_reg[index] && bank_idle[index]) begin
          case (bank_offset)
            `HL_HB_CTRL: begin
              if (unit_write_strobe[0]) begin
                start_falling_reg[index] <= unit_write_data[`HL_HB_START_FALLING];
                stop_rising_reg[index]   <= unit_write_data[`HL_HB_STOP_RISING];
                stop_falling_reg[index]  <= unit_write_data[`HL_HB_STOP_FALLING];
                start_channel_reg[index*CHANNEL_WIDTH+:CHANNEL_WIDTH] <=
                    unit_write_data[`HL_HB_START_MSB:`HL_HB_START_LSB];
              end
              if (unit_write_strobe[1]) begin
                shift_reg[index*SHIFT_WIDTH+:SHIFT_WIDTH] <= unit_write_data[`HL_HB_SHIFT_MSB:`HL_HB_SHIFT_LSB];
              end
            end
            `HL_HB_STOP_MASK: begin
              stop_mask_reg[index*CHANNELS+:CHANNELS] <=
                  (stop_mask_reg[index*CHANNELS+:CHANNELS] & ~write_mask[CHANNELS-1:0]) | written[CHANNELS-1:0];
            end
            `HL_HB_OFFSET: begin
              offset_reg[index*OFFSET_WIDTH+:OFFSET_WIDTH] <=
                  (offset_reg[index*OFFSET_WIDTH+:OFFSET_WIDTH] & ~write_mask) | written;
            end
            default: begin
            end
          endcase
        end
      end
    end else if (take && unit_write && coinc_space_reg && coinc_idle) begin
      if (coinc_offset == `HL_CO_WINDOW) begin
        window_reg <= (window_reg & ~write_mask[WINDOW_WIDTH-1:0]) | written[WINDOW_WIDTH-1:0];
      end
      for (index = 0; index < COUNTERS; index = index + 1) begin
        if (mask_area_reg && coinc_hit_reg[index]) begin
          coinc_mask_reg[index*MASK_WIDTH+:MASK_WIDTH] <=
              (coinc_mask_reg[index*MASK_WIDTH+:MASK_WIDTH] & ~write_mask[MASK_WIDTH-1:0]) |
              {written[`HL_CO_FALLING:`HL_CO_RISING], written[CHANNELS-1:0]};
        end
      end
    end
  end

  // Interval edges, cleared with the counters
  always @(posedge clk) begin
    if (!data_rst_n_reg || flush) begin
      bank_open_reg   <= {(HST_BANKS * TIME_WIDTH) {1'b0}};
      bank_close_reg  <= {(HST_BANKS * TIME_WIDTH) {1'b0}};
      coinc_open_reg  <= {TIME_WIDTH{1'b0}};
      coinc_close_reg <= {TIME_WIDTH{1'b0}};
    end else begin
      for (index = 0; index < HST_BANKS; index = index + 1) begin
        if (clear_command[index]) begin
          bank_open_reg[index*TIME_WIDTH+:TIME_WIDTH]  <= {TIME_WIDTH{1'b0}};
          bank_close_reg[index*TIME_WIDTH+:TIME_WIDTH] <= {TIME_WIDTH{1'b0}};
        end
        if (run_set[index]) begin
          bank_open_reg[index*TIME_WIDTH+:TIME_WIDTH] <= edge_time;
        end
        if (run_clear[index]) begin
          bank_close_reg[index*TIME_WIDTH+:TIME_WIDTH] <= edge_time;
        end
      end
      if (coinc_zero) begin
        coinc_open_reg  <= {TIME_WIDTH{1'b0}};
        coinc_close_reg <= {TIME_WIDTH{1'b0}};
      end
      if (coinc_set) begin
        coinc_open_reg <= edge_time;
      end
      if (coinc_stop) begin
        coinc_close_reg <= edge_time;
      end
    end
  end

  // Read the addressed register
  always @(*) begin
    read_value = {DATA_WIDTH{1'b0}};
    read_error = 1'b0;
    snapshot_load = 1'b0;
    snapshot_value = {DATA_WIDTH{1'b0}};
    if (bin_space_reg) begin
      read_error = 1'b1;
    end else if (bank_present_reg) begin
      for (index = 0; index < HST_BANKS; index = index + 1) begin
        if (bank_hit_reg[index]) begin
          case (bank_offset)
            `HL_HB_CTRL: begin
              read_value[`HL_HB_RUN]                          = bank_running[index];
              read_value[`HL_HB_START_FALLING]                = start_falling_reg[index];
              read_value[`HL_HB_STOP_RISING]                  = stop_rising_reg[index];
              read_value[`HL_HB_STOP_FALLING]                 = stop_falling_reg[index];
              read_value[`HL_HB_START_MSB:`HL_HB_START_LSB]   = start_channel_reg[index*CHANNEL_WIDTH+:CHANNEL_WIDTH];
              read_value[`HL_HB_SHIFT_MSB:`HL_HB_SHIFT_LSB]   = shift_reg[index*SHIFT_WIDTH+:SHIFT_WIDTH];
            end
            `HL_HB_STOP_MASK: read_value[CHANNELS-1:0] = stop_mask_reg[index*CHANNELS+:CHANNELS];
            `HL_HB_OFFSET: read_value = offset_reg[index*OFFSET_WIDTH+:OFFSET_WIDTH];
            `HL_HB_COMMAND: read_value = {DATA_WIDTH{1'b0}};
            `HL_HB_STATUS: begin
              read_value[`HL_HST_STATUS_RUN]      = bank_running[index];
              read_value[`HL_HST_STATUS_BUSY]     = bank_busy[index];
              read_value[`HL_HST_STATUS_CLEARING] = bank_clearing[index];
            end
            `HL_HB_OPEN_LO: begin
              read_value = bank_open_reg[index*TIME_WIDTH+:DATA_WIDTH];
              snapshot_load = 1'b1;
              snapshot_value[TIME_HIGH_WIDTH-1:0] = bank_open_reg[index*TIME_WIDTH+DATA_WIDTH+:TIME_HIGH_WIDTH];
            end
            `HL_HB_CLOSE_LO: begin
              read_value = bank_close_reg[index*TIME_WIDTH+:DATA_WIDTH];
              snapshot_load = 1'b1;
              snapshot_value[TIME_HIGH_WIDTH-1:0] = bank_close_reg[index*TIME_WIDTH+DATA_WIDTH+:TIME_HIGH_WIDTH];
            end
            `HL_HB_OPEN_HI, `HL_HB_CLOSE_HI: read_value = snapshot_reg;
            default: begin
              if (counter_area_reg) begin
                if (counter_high_reg) begin
                  read_value = snapshot_reg;
                end else begin
                  read_value = bank_counter[DATA_WIDTH-1:0];
                  snapshot_load = 1'b1;
                  snapshot_value[HIGH_WIDTH-1:0] = bank_counter[COUNTER_WIDTH-1:DATA_WIDTH];
                end
              end else begin
                read_error = 1'b1;
              end
            end
          endcase
        end
      end
    end else if (coinc_space_reg) begin
      case (coinc_offset)
        `HL_CO_CTRL: read_value[0] = coinc_running;
        `HL_CO_WINDOW: read_value[WINDOW_WIDTH-1:0] = window_reg;
        `HL_CO_COMMAND: read_value = {DATA_WIDTH{1'b0}};
        `HL_CO_STATUS: begin
          read_value[`HL_HST_STATUS_RUN]  = coinc_running;
          read_value[`HL_HST_STATUS_BUSY] = coinc_busy;
        end
        `HL_CO_OPEN_LO: begin
          read_value = coinc_open_reg[DATA_WIDTH-1:0];
          snapshot_load = 1'b1;
          snapshot_value[TIME_HIGH_WIDTH-1:0] = coinc_open_reg[TIME_WIDTH-1:DATA_WIDTH];
        end
        `HL_CO_CLOSE_LO: begin
          read_value = coinc_close_reg[DATA_WIDTH-1:0];
          snapshot_load = 1'b1;
          snapshot_value[TIME_HIGH_WIDTH-1:0] = coinc_close_reg[TIME_WIDTH-1:DATA_WIDTH];
        end
        `HL_CO_LOST_LO: begin
          read_value = coinc_lost[DATA_WIDTH-1:0];
          snapshot_load = 1'b1;
          snapshot_value[HIGH_WIDTH-1:0] = coinc_lost[COUNTER_WIDTH-1:DATA_WIDTH];
        end
        `HL_CO_OPEN_HI, `HL_CO_CLOSE_HI, `HL_CO_LOST_HI: read_value = snapshot_reg;
        default: begin
          read_error = !(mask_area_reg || count_area_reg);
          for (index = 0; index < COUNTERS; index = index + 1) begin
            if (mask_area_reg && coinc_hit_reg[index]) begin
              read_value[CHANNELS-1:0] = coinc_mask_reg[index*MASK_WIDTH+:CHANNELS];
              read_value[`HL_CO_FALLING:`HL_CO_RISING] = coinc_mask_reg[index*MASK_WIDTH+CHANNELS+:2];
            end
            if (count_area_reg && coinc_hit_reg[index]) begin
              if (coinc_offset[2]) begin
                read_value = snapshot_reg;
              end else begin
                read_value = coinc_counts[index*COUNTER_WIDTH+:DATA_WIDTH];
                snapshot_load = 1'b1;
                snapshot_value[HIGH_WIDTH-1:0] = coinc_counts[index*COUNTER_WIDTH+DATA_WIDTH+:HIGH_WIDTH];
              end
            end
          end
        end
      endcase
    end else begin
      read_error = 1'b1;
    end
  end

  // Only the bank that was asked returns a bin
  always @(*) begin
    bin_value = {DATA_WIDTH{1'b0}};
    for (index = 0; index < HST_BANKS; index = index + 1) begin
      if (read_done[index]) begin
        bin_value = bin_value | read_data[index*`HL_HST_BIN_WIDTH+:`HL_HST_BIN_WIDTH];
      end
    end
  end

  // Answer: register accesses in the next clock, bin reads when the RAM returns
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_bin_reg  <= 1'b0;
      done_reg         <= 1'b0;
      error_reg        <= 1'b0;
    end else if (bin_read) begin
      waiting_bin_reg  <= 1'b1;
      done_reg         <= 1'b0;
    end else if (waiting_bin_reg) begin
      if (|read_done) begin
        waiting_bin_reg <= 1'b0;
        done_reg        <= 1'b1;
        error_reg       <= 1'b0;
      end else if (flush) begin
        // The pulse empties the read path, so the pending request takes
        // the bin again after the reset
        waiting_bin_reg <= 1'b0;
      end
    end else if (take) begin
      done_reg  <= 1'b1;
      error_reg <= unit_write ? (bin_space_reg || !(bank_present_reg || coinc_space_reg) || read_error) : read_error;
    end else begin
      done_reg  <= 1'b0;
      error_reg <= 1'b0;
    end
  end

  // Load the answer data. It is read only with done_reg, which is low in
  // every clock after a reset edge.
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      data_reg <= {DATA_WIDTH{1'b0}};
    end else if (!bin_read) begin
      if (waiting_bin_reg) begin
        if (|read_done) begin
          data_reg <= bin_value;
        end
      end else if (take) begin
        data_reg <= unit_write ? {DATA_WIDTH{1'b0}} : read_value;
      end else begin
        data_reg <= {DATA_WIDTH{1'b0}};
      end
    end
  end

  // Keep the high word of the last low-word read
  always @(posedge clk) begin
    if (!data_rst_n_reg || flush) begin
      snapshot_reg <= {DATA_WIDTH{1'b0}};
    end else if (take && !unit_write && snapshot_load && !bin_space_reg) begin
      snapshot_reg <= snapshot_value;
    end
  end

  // Raise HISTOGRAM at the end of a commanded clear and when a closed
  // interval has finished
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      clear_notify_reg <= {HST_BANKS{1'b0}};
      irq_reg          <= 1'b0;
    end else begin
      clear_notify_reg <= (clear_notify_reg & ~bank_clear_done) | clear_command;
      irq_reg          <= (|(clear_notify_reg & bank_clear_done)) || (|bank_idle_event) || coinc_idle_event;
    end
  end

  // Outputs
  generate
    genvar counter;
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_mask
      assign coinc_mask[counter*CHANNELS+:CHANNELS] = coinc_mask_reg[counter*MASK_WIDTH+:CHANNELS];
      assign coinc_rising[counter] = coinc_mask_reg[counter*MASK_WIDTH+CHANNELS];
      assign coinc_falling[counter] = coinc_mask_reg[counter*MASK_WIDTH+CHANNELS+1];
    end

    genvar bank_index;
    for (bank_index = 0; bank_index < HST_BANKS; bank_index = bank_index + 1) begin : g_bank
      assign bank_open_near[bank_index*NEAR_WIDTH+:NEAR_WIDTH] =
          bank_open_reg[bank_index*TIME_WIDTH+:NEAR_WIDTH];
      assign bank_close_near[bank_index*NEAR_WIDTH+:NEAR_WIDTH] =
          bank_close_reg[bank_index*TIME_WIDTH+:NEAR_WIDTH];
    end
  endgenerate

  assign unit_done       = done_reg;
  assign unit_read_data  = data_reg;
  assign unit_error      = error_reg;
  assign start_channel   = start_channel_reg;
  assign start_falling   = start_falling_reg;
  assign stop_rising     = stop_rising_reg;
  assign stop_falling    = stop_falling_reg;
  assign stop_mask       = stop_mask_reg;
  assign offset          = offset_reg;
  assign shift           = shift_reg;
  assign bank_run_set    = run_set;
  assign bank_run_clear  = run_clear;
  assign bank_clear      = clear_command;
  assign read_request    = bin_read ? bank_select : {HST_BANKS{1'b0}};
  assign read_bin        = unit_address[BIN_BITS+1:2];
  assign window          = window_reg;
  assign coinc_run_set   = coinc_set;
  assign coinc_run_clear = coinc_stop;
  assign coinc_clear     = coinc_zero;
  assign coinc_open_near = coinc_open_reg[NEAR_WIDTH-1:0];
  assign coinc_close_near = coinc_close_reg[NEAR_WIDTH-1:0];
  assign irq_event       = irq_reg;

  wire unused_regs = ^counter_offset[1:0];

endmodule
