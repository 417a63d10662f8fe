// Calibration registers and run control

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_control #(
    parameter integer CHANNELS = 16
) (
    input clk,
    input rst_n,

    // Unit register port
    input                                    unit_request,
    input                                    unit_write,
    input  [        `HL_AXIL_ADDR_WIDTH-1:0] unit_address,
    input  [        `HL_AXIL_DATA_WIDTH-1:0] unit_write_data,
    input  [      `HL_AXIL_DATA_WIDTH/8-1:0] unit_write_strobe,
    output                                   unit_done,
    output [        `HL_AXIL_DATA_WIDTH-1:0] unit_read_data,
    output                                   unit_error,
    input                                    soft_reset,
    input                                    table_reset,
    output                                   reset_busy,
    output                                   done_event,
    output                                   timeout_event,
    output                                   offset_load,

    // Run settings
    output                                   stop_now,
    output                                   take_settings,
    output [            `HL_CDT_K_WIDTH-1:0] config_k,
    output                                   run_falling,
    output                                   run_source,
    output [            `HL_CDT_K_WIDTH-1:0] run_k,
    output [            `HL_GUARD_WIDTH-1:0] run_guard,
    output [       `HL_CDT_SETTLE_WIDTH-1:0] run_settle,
    output [        `HL_CDT_LIMIT_WIDTH-1:0] run_limit,
    output [          `HL_CHANNEL_WIDTH-1:0] run_reference,
    output [            `HL_CDT_M_WIDTH-1:0] run_m,
    output [          `HL_CHANNEL_WIDTH-1:0] run_channel,
    output [                   CHANNELS-1:0] run_mask,
    input  [                   CHANNELS-1:0] channel_enabled,
    output [                   CHANNELS-1:0] cal_enable,
    input  [                   CHANNELS-1:0] host_cal_select,
    output [                   CHANNELS-1:0] cal_select,

    // Hit counting
    output                                   enter_count,
    output                                   counting,
    output                                   clearing,
    output [     `HL_CDT_BIN_ADDR_WIDTH-1:0] clear_code,
    output                                   clear_write,
    input  [        `HL_CDT_LIMIT_WIDTH-1:0] elapsed,
    input  [`HL_LINES*`HL_CDT_BIN_WIDTH-1:0] line_count,
    input  [                  `HL_LINES-1:0] line_done,
    input                                    histogram_busy,
    input                                    count_pending,

    // Write phase
    output                                   build_start,
    input                                    build_finished,
    output                                   swapping,
    output                                   own_swap,
    input                                    own_port,
    input                                    host_waiting,
    input  [                   CHANNELS-1:0] table_busy,

    // Offset runs
    output                                   enter_offset,
    output                                   offset_running,
    input                                    offset_finished,
    input                                    offset_timed_out,
    input  [                   CHANNELS-1:0] offset_missing,
    input  [                   CHANNELS-1:0] offset_failed,
    input                                    offset_fail_event,
    input  [        `HL_AXIL_DATA_WIDTH-1:0] offset_close_count,
    input  [                   CHANNELS-1:0] offset_mask,
    input  [  CHANNELS*`HL_OFFSET_WIDTH-1:0] proposed_offset
);

  localparam integer LINES = `HL_LINES;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam integer BIN_WIDTH = `HL_CDT_BIN_WIDTH;
  localparam integer ADDR_WIDTH = `HL_CDT_BIN_ADDR_WIDTH;
  localparam integer SETTLE_WIDTH = `HL_CDT_SETTLE_WIDTH;
  localparam integer LIMIT_WIDTH = `HL_CDT_LIMIT_WIDTH;
  localparam integer DRAIN_WIDTH = 3;
  localparam integer LAST_INDEX = CHANNELS - 1;
  localparam [CHANNEL_WIDTH-1:0] LAST_CHANNEL = LAST_INDEX[CHANNEL_WIDTH-1:0];
  localparam [CHANNEL_WIDTH:0] CHANNEL_COUNT = CHANNELS[CHANNEL_WIDTH:0];
  localparam [ADDR_WIDTH-1:0] LAST_CODE = `HL_CODES - 1;
  localparam [DRAIN_WIDTH-1:0] DRAIN_CLOCKS = 3'd4;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_CLEAR = 4'd1;
  localparam [3:0] STATE_CHOOSE = 4'd2;
  localparam [3:0] STATE_COUNT = 4'd3;
  localparam [3:0] STATE_DRAIN = 4'd4;
  localparam [3:0] STATE_PORT = 4'd5;
  localparam [3:0] STATE_BUILD = 4'd6;
  localparam [3:0] STATE_SWAP = 4'd7;
  localparam [3:0] STATE_OFFSET = 4'd8;

  reg                          data_rst_n_reg;

  // Register port
  reg                          request_pending_reg;
  reg                          unit_done_reg;
  reg                          unit_error_reg;
  reg  [       DATA_WIDTH-1:0] unit_read_data_reg;
  wire                         answer;
  wire [                  7:0] register_offset;
  wire [       DATA_WIDTH-1:0] write_mask;
  wire [       DATA_WIDTH-1:0] write_bits;
  reg  [       DATA_WIDTH-1:0] read_value;
  reg                          read_error;
  wire                         access_write;
  wire                         proposed_hit;
  wire [    CHANNEL_WIDTH-1:0] proposed_channel;
  wire [       DATA_WIDTH-1:0] proposed_value;
  wire                         command_start;
  wire                         command_abort;
  wire                         command_offset;
  wire                         command_load;

  // Settings
  wire [       DATA_WIDTH-1:0] config_value;
  wire [     SETTLE_WIDTH-1:0] settle_value;
  wire [      LIMIT_WIDTH-1:0] limit_value;
  wire [       DATA_WIDTH-1:0] offset_config_value;
  wire                         run_background;
  wire                         run_auto_load;
  wire [        LIMIT_WIDTH:0] timeout_at;

  // Control
  reg  [                  3:0] state_reg;
  reg  [                  3:0] state_next;
  reg                          busy_reg;
  reg                          offset_mode_reg;
  reg                          stop_reg;
  reg                          reset_active_reg;
  reg  [       ADDR_WIDTH-1:0] clear_code_reg;
  reg  [      DRAIN_WIDTH-1:0] drain_reg;
  reg  [    CHANNEL_WIDTH-1:0] next_channel_reg;
  reg  [    CHANNEL_WIDTH-1:0] run_channel_reg;
  reg  [         CHANNELS-1:0] cal_enable_reg;
  reg  [         CHANNELS-1:0] select_reg;
  reg  [         CHANNELS-1:0] cal_select_reg;
  reg  [         CHANNELS-1:0] select_next;
  reg  [         CHANNELS-1:0] enable_next;
  reg                          found;
  reg  [    CHANNEL_WIDTH-1:0] chosen;
  reg  [    CHANNEL_WIDTH-1:0] candidate;
  reg                          found_reg;
  reg  [    CHANNEL_WIDTH-1:0] chosen_reg;
  wire [         CHANNELS-1:0] chosen_mask;
  wire                         run_done;
  wire                         run_timeout;
  wire                         run_abandon;

  // Events and status
  reg                          done_event_reg;
  reg                          timeout_event_reg;
  reg                          offset_load_reg;
  reg                          timeout_flag_reg;
  reg                          close_flag_reg;
  reg                          stopped_reg;
  reg  [       DATA_WIDTH-1:0] run_count_reg;
  reg  [         CHANNELS-1:0] done_mask_reg;
  reg  [         CHANNELS-1:0] timeout_mask_reg;

  integer index;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Stop at once on the calibration soft reset, and on a table soft reset
  // while busy, so that the table reset never meets a write phase
  assign stop_now = soft_reset || (table_reset && busy_reg);

  // Decode the register port. A request waits in the clock of a reset pulse too.
  assign answer = (unit_request || request_pending_reg) && !reset_active_reg && !stop_now;
  assign register_offset = unit_address[7:0];
  assign access_write = answer && unit_write;
  assign write_mask = {{8{unit_write_strobe[3]}}, {8{unit_write_strobe[2]}}, {8{unit_write_strobe[1]}},
                       {8{unit_write_strobe[0]}}};
  assign write_bits = unit_write_data & write_mask;
  assign proposed_hit = (register_offset >= `HL_CDT_REG_PROPOSED) && (register_offset <= `HL_CDT_REG_PROPOSED_LAST)
                        && ({1'b0, register_offset[5:2]} < CHANNEL_COUNT);
  assign proposed_channel = register_offset[5:2];

  assign command_start = access_write && (register_offset == `HL_CDT_REG_CTRL) && unit_write_strobe[0]
                         && unit_write_data[`HL_CDT_CTRL_START];
  assign command_abort = access_write && (register_offset == `HL_CDT_REG_CTRL) && unit_write_strobe[0]
                         && unit_write_data[`HL_CDT_CTRL_ABORT];
  assign command_offset = access_write && (register_offset == `HL_CDT_REG_CTRL) && unit_write_strobe[0]
                          && unit_write_data[`HL_CDT_CTRL_OFFSET_START] && !unit_write_data[`HL_CDT_CTRL_START];
  assign command_load = access_write && (register_offset == `HL_CDT_REG_CTRL) && unit_write_strobe[0]
                        && unit_write_data[`HL_CDT_CTRL_LOAD_OFFSETS];

  // Hold a request that arrives during the soft reset
  always @(posedge clk) begin
    if (!rst_n) begin
      request_pending_reg <= 1'b0;
      unit_done_reg <= 1'b0;
      unit_error_reg <= 1'b0;
    end else begin
      request_pending_reg <= (unit_request || request_pending_reg) && (reset_active_reg || stop_now);
      unit_done_reg <= answer;
      unit_error_reg <= answer && read_error;
    end
  end

  // Read the registers
  assign proposed_value = {{(DATA_WIDTH - OFFSET_WIDTH) {1'b0}},
                           proposed_offset[proposed_channel*OFFSET_WIDTH+:OFFSET_WIDTH]};

  always @* begin
    read_value = {DATA_WIDTH{1'b0}};
    read_error = 1'b0;
    case (register_offset)
      `HL_CDT_REG_CTRL: read_value = {DATA_WIDTH{1'b0}};
      `HL_CDT_REG_CONFIG: read_value = config_value;
      `HL_CDT_REG_SETTLE: read_value = {{(DATA_WIDTH - SETTLE_WIDTH) {1'b0}}, settle_value};
      `HL_CDT_REG_TIME_LIMIT: read_value = limit_value;
      `HL_CDT_REG_OFFSET_CONFIG: read_value = offset_config_value;
      `HL_CDT_REG_STATUS: begin
        read_value[`HL_CDT_STATUS_BUSY] = busy_reg;
        read_value[`HL_CDT_STATUS_WRITING] = own_port;
        read_value[`HL_CDT_STATUS_OFFSET] = (state_reg == STATE_OFFSET);
        read_value[`HL_CDT_STATUS_TIMEOUT] = timeout_flag_reg;
        read_value[`HL_CDT_STATUS_CLEARING] = clearing;
        read_value[`HL_CDT_STATUS_CLOSE] = close_flag_reg;
        read_value[`HL_CDT_STATUS_STOPPED] = stopped_reg;
        read_value[`HL_CDT_STATUS_LINES_LSB+:LINES] = line_done;
        read_value[`HL_CDT_STATUS_CHANNEL_LSB+:CHANNEL_WIDTH] = run_channel_reg;
      end
      `HL_CDT_REG_LINE_COUNT0: read_value = {{(DATA_WIDTH - BIN_WIDTH) {1'b0}}, line_count[0*BIN_WIDTH+:BIN_WIDTH]};
      `HL_CDT_REG_LINE_COUNT1: read_value = {{(DATA_WIDTH - BIN_WIDTH) {1'b0}}, line_count[1*BIN_WIDTH+:BIN_WIDTH]};
      `HL_CDT_REG_LINE_COUNT2: read_value = {{(DATA_WIDTH - BIN_WIDTH) {1'b0}}, line_count[2*BIN_WIDTH+:BIN_WIDTH]};
      `HL_CDT_REG_LINE_COUNT3: read_value = {{(DATA_WIDTH - BIN_WIDTH) {1'b0}}, line_count[3*BIN_WIDTH+:BIN_WIDTH]};
      `HL_CDT_REG_RUN_COUNT: read_value = run_count_reg;
      `HL_CDT_REG_DONE_MASK: read_value[CHANNELS-1:0] = done_mask_reg;
      `HL_CDT_REG_TIMEOUT_MASK: read_value[CHANNELS-1:0] = timeout_mask_reg;
      `HL_CDT_REG_OFFSET_MASK: read_value[CHANNELS-1:0] = offset_mask;
      `HL_CDT_REG_CLOSE_COUNT: read_value = offset_close_count;
      `HL_CDT_REG_CLOSE_MASK: read_value[CHANNELS-1:0] = offset_failed;
      default: begin
        if (proposed_hit) begin
          read_value = proposed_value;
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_read_data_reg <= {DATA_WIDTH{1'b0}};
    end else if (answer) begin
      unit_read_data_reg <= unit_write ? {DATA_WIDTH{1'b0}} : read_value;
    end
  end

  // Keep the settings and take the run's copy with a start
  assign take_settings = (command_start || command_offset) && !busy_reg;

  hl_cdt_settings u_settings (
      .clk                (clk),
      .rst_n              (rst_n),
      .write              (access_write),
      .register_offset    (register_offset),
      .write_mask         (write_mask),
      .write_bits         (write_bits),
      .take               (take_settings),
      .config_value       (config_value),
      .settle_value       (settle_value),
      .limit_value        (limit_value),
      .offset_config_value(offset_config_value),
      .config_k           (config_k),
      .run_falling        (run_falling),
      .run_source         (run_source),
      .run_background     (run_background),
      .run_k              (run_k),
      .run_guard          (run_guard),
      .run_settle         (run_settle),
      .run_limit          (run_limit),
      .run_reference      (run_reference),
      .run_m              (run_m),
      .run_auto_load      (run_auto_load),
      .timeout_at         (timeout_at)
  );

  // Pick the channel of the next run: the configured one, or in background
  // mode the first enabled channel from the pointer on
  always @* begin
    found = 1'b0;
    chosen = next_channel_reg;
    candidate = next_channel_reg;
    if (!run_background) begin
      found = 1'b1;
    end else begin
      for (index = 0; index < CHANNELS; index = index + 1) begin
        candidate = (index[CHANNEL_WIDTH-1:0] > LAST_CHANNEL - next_channel_reg)
                    ? next_channel_reg + index[CHANNEL_WIDTH-1:0] - LAST_CHANNEL - 1'b1
                    : next_channel_reg + index[CHANNEL_WIDTH-1:0];
        if (!found && |(channel_enabled & ({{(CHANNELS - 1) {1'b0}}, 1'b1} << candidate))) begin
          found = 1'b1;
          chosen = candidate;
        end
      end
    end
  end

  // Register the choice, which is only used a clock or more after the pointer moves
  always @(posedge clk) begin
    if (!rst_n) begin
      found_reg <= 1'b0;
      chosen_reg <= {CHANNEL_WIDTH{1'b0}};
    end else begin
      found_reg <= found;
      chosen_reg <= chosen;
    end
  end

  assign chosen_mask = {{(CHANNELS - 1) {1'b0}}, 1'b1} << chosen_reg;
  assign run_mask = {{(CHANNELS - 1) {1'b0}}, 1'b1} << run_channel_reg;

  // Judge the counting run
  assign run_done = &line_done;
  assign run_timeout = (run_limit != {LIMIT_WIDTH{1'b0}}) && ({1'b0, elapsed} == timeout_at);
  assign run_abandon = run_background && !(|(channel_enabled & run_mask));

  // Sequence the runs
  always @* begin
    state_next = state_reg;
    select_next = select_reg;
    enable_next = cal_enable_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (busy_reg && offset_mode_reg) begin
          state_next = STATE_OFFSET;
          select_next = {CHANNELS{1'b1}};
        end else if (busy_reg) begin
          state_next = STATE_CHOOSE;
        end
      end
      STATE_CLEAR: begin
        if (clear_write && (clear_code_reg == LAST_CODE)) begin
          state_next = STATE_IDLE;
        end
      end
      STATE_CHOOSE: begin
        if (!busy_reg || command_abort) begin
          state_next = STATE_IDLE;
        end else if (found_reg) begin
          state_next = STATE_COUNT;
          enable_next = chosen_mask;
          select_next = run_source ? chosen_mask : {CHANNELS{1'b0}};
        end
      end
      STATE_COUNT: begin
        if (run_done) begin
          state_next = STATE_DRAIN;
          enable_next = {CHANNELS{1'b0}};
          select_next = {CHANNELS{1'b0}};
        end else if (run_timeout || run_abandon || command_abort) begin
          state_next = STATE_CLEAR;
          enable_next = {CHANNELS{1'b0}};
          select_next = {CHANNELS{1'b0}};
        end
      end
      STATE_DRAIN: begin
        if ((drain_reg == {DRAIN_WIDTH{1'b0}}) && !histogram_busy) begin
          state_next = STATE_PORT;
        end
      end
      STATE_PORT: begin
        if (!host_waiting && !(|(table_busy & run_mask))) begin
          state_next = STATE_BUILD;
        end
      end
      STATE_BUILD: begin
        if (build_finished) begin
          state_next = STATE_SWAP;
        end
      end
      STATE_SWAP: begin
        state_next = (run_background && busy_reg && !stop_reg) ? STATE_CHOOSE : STATE_IDLE;
      end
      STATE_OFFSET: begin
        if (offset_finished || offset_timed_out || command_abort) begin
          state_next = STATE_IDLE;
          select_next = {CHANNELS{1'b0}};
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase

    // Begin nothing in the clock of an abort
    if (command_abort && (state_reg == STATE_IDLE)) begin
      state_next = STATE_IDLE;
      select_next = select_reg;
    end

    if (stop_now) begin
      state_next = STATE_CLEAR;
      select_next = {CHANNELS{1'b0}};
      enable_next = {CHANNELS{1'b0}};
    end
  end

  assign enter_count = (state_reg == STATE_CHOOSE) && (state_next == STATE_COUNT);
  assign enter_offset = (state_reg == STATE_IDLE) && (state_next == STATE_OFFSET);
  assign build_start = (state_reg == STATE_PORT) && (state_next == STATE_BUILD);
  assign own_swap = (state_reg == STATE_SWAP) && !stop_now;
  assign clearing = (state_reg == STATE_CLEAR);

  // Clear only once the increments still in flight have been written, since
  // they share the RAM write port
  assign clear_write = clearing && !histogram_busy && !count_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_CLEAR;
      cal_enable_reg <= {CHANNELS{1'b0}};
      select_reg <= {CHANNELS{1'b0}};
      cal_select_reg <= {CHANNELS{1'b0}};
      clear_code_reg <= {ADDR_WIDTH{1'b0}};
      drain_reg <= {DRAIN_WIDTH{1'b0}};
      reset_active_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      cal_enable_reg <= enable_next;
      select_reg <= select_next;
      cal_select_reg <= host_cal_select | select_next;
      if (stop_now || (state_reg != STATE_CLEAR)) begin
        clear_code_reg <= {ADDR_WIDTH{1'b0}};
      end else if (clear_write) begin
        clear_code_reg <= clear_code_reg + 1'b1;
      end
      drain_reg <= (state_reg == STATE_DRAIN) ? drain_reg - {{(DRAIN_WIDTH - 1) {1'b0}}, (drain_reg != 0)}
                   : DRAIN_CLOCKS;
      if (stop_now) begin
        reset_active_reg <= 1'b1;
      end else if ((state_reg == STATE_CLEAR) && (state_next == STATE_IDLE)) begin
        reset_active_reg <= 1'b0;
      end
    end
  end

  // Keep the busy flag, the mode and a pending stop
  always @(posedge clk) begin
    if (!rst_n || stop_now) begin
      busy_reg <= 1'b0;
      offset_mode_reg <= 1'b0;
      stop_reg <= 1'b0;
      next_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      run_channel_reg <= {CHANNEL_WIDTH{1'b0}};
    end else begin
      if ((command_start || command_offset) && !busy_reg) begin
        busy_reg <= 1'b1;
        offset_mode_reg <= command_offset;
        stop_reg <= 1'b0;
        next_channel_reg <= config_value[`HL_CDT_CONFIG_CHANNEL_MSB:0];
      end else begin
        if (command_abort) begin
          stop_reg <= 1'b1;
          if ((state_reg == STATE_IDLE) || (state_reg == STATE_CHOOSE) || (state_reg == STATE_OFFSET)) begin
            busy_reg <= 1'b0;
          end
        end
        if ((state_reg == STATE_SWAP) && (state_next == STATE_IDLE)) begin
          busy_reg <= 1'b0;
        end

        // Hold BUSY over the clear that follows a discarded run, so that no
        // START counts into a histogram that is still being cleared
        if ((state_reg == STATE_COUNT) && (state_next == STATE_CLEAR) && !run_background) begin
          stop_reg <= 1'b1;
        end
        if ((state_reg == STATE_CLEAR) && (state_next == STATE_IDLE) && (stop_reg || command_abort)) begin
          busy_reg <= 1'b0;
        end
        if ((state_reg == STATE_OFFSET) && (state_next == STATE_IDLE)) begin
          busy_reg <= 1'b0;
        end
      end
      if (enter_count) begin
        run_channel_reg <= chosen_reg;
      end
      if ((state_reg == STATE_COUNT) && (state_next != STATE_COUNT)) begin
        next_channel_reg <= (run_channel_reg == LAST_CHANNEL) ? {CHANNEL_WIDTH{1'b0}} : run_channel_reg + 1'b1;
      end
    end
  end

  // Raise events and keep the status
  always @(posedge clk) begin
    if (!rst_n) begin
      done_event_reg <= 1'b0;
      timeout_event_reg <= 1'b0;
      offset_load_reg <= 1'b0;
      timeout_flag_reg <= 1'b0;
      close_flag_reg <= 1'b0;
      stopped_reg <= 1'b0;
      done_mask_reg <= {CHANNELS{1'b0}};
      timeout_mask_reg <= {CHANNELS{1'b0}};
    end else begin
      done_event_reg <= own_swap || ((state_reg == STATE_OFFSET) && offset_finished && !stop_now);
      timeout_event_reg <= !stop_now && (((state_reg == STATE_COUNT) && !run_done && run_timeout)
                                           || ((state_reg == STATE_OFFSET) && !offset_finished && offset_timed_out));
      offset_load_reg <= command_load
                         || ((state_reg == STATE_OFFSET) && offset_finished && run_auto_load && !stop_now
                             && !(|offset_failed));
      if (stop_now || enter_count || enter_offset) begin
        timeout_flag_reg <= 1'b0;
      end else if ((state_reg == STATE_COUNT) && !run_done && run_timeout) begin
        timeout_flag_reg <= 1'b1;
      end else if ((state_reg == STATE_OFFSET) && !offset_finished && offset_timed_out) begin
        timeout_flag_reg <= 1'b1;
      end
      if (stop_now || enter_count || enter_offset) begin
        close_flag_reg <= 1'b0;
      end else if (offset_fail_event) begin
        close_flag_reg <= 1'b1;
      end
      if (stop_now) begin
        stopped_reg <= busy_reg;
      end else if (enter_count || enter_offset) begin
        stopped_reg <= 1'b0;
      end
      done_mask_reg <= (done_mask_reg & ~((access_write && (register_offset == `HL_CDT_REG_DONE_MASK))
                                          ? write_bits[CHANNELS-1:0] : {CHANNELS{1'b0}}))
                       | (run_mask & {CHANNELS{own_swap}});
      timeout_mask_reg <= (timeout_mask_reg & ~((access_write && (register_offset == `HL_CDT_REG_TIMEOUT_MASK))
                                                ? write_bits[CHANNELS-1:0] : {CHANNELS{1'b0}}))
                          | (run_mask & {CHANNELS{(state_reg == STATE_COUNT) && !run_done && run_timeout
                                                  && !stop_now}})
                          | (offset_missing & {CHANNELS{(state_reg == STATE_OFFSET) && !offset_finished
                                                        && offset_timed_out && !stop_now}});
    end
  end

  // Count the completed runs
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      run_count_reg <= {DATA_WIDTH{1'b0}};
    end else if (own_swap) begin
      run_count_reg <= run_count_reg + 1'b1;
    end
  end

  assign unit_done = unit_done_reg;
  assign unit_read_data = unit_read_data_reg;
  assign unit_error = unit_error_reg;
  assign reset_busy = reset_active_reg;
  assign done_event = done_event_reg;
  assign timeout_event = timeout_event_reg;
  assign offset_load = offset_load_reg;
  assign counting = (state_reg == STATE_COUNT);
  assign swapping = (state_reg == STATE_SWAP);
  assign offset_running = (state_reg == STATE_OFFSET);
  assign clear_code = clear_code_reg;
  assign run_channel = run_channel_reg;
  assign cal_enable = cal_enable_reg;
  assign cal_select = cal_select_reg;

  // The unit sees only its own range
  wire unused_address = ^unit_address[`HL_AXIL_ADDR_WIDTH-1:8];

endmodule
