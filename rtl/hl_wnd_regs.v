// Wander registers and snapshot

`include "hl_defs.vh"
`include "hl_wnd_defs.vh"

module hl_wnd_regs (
    input                                               clk,
    input                                               rst_n,
    input                                               unit_request,
    input                                               unit_write,
    input  [               `HL_AXIL_ADDR_WIDTH-1:0]     unit_address,
    input  [               `HL_AXIL_DATA_WIDTH-1:0]     unit_write_data,
    input  [             `HL_AXIL_DATA_WIDTH/8-1:0]     unit_write_strobe,
    output                                              unit_done,
    output [               `HL_AXIL_DATA_WIDTH-1:0]     unit_read_data,
    output                                              unit_error,
    input                                               soft_reset,
    output                                              reset_busy,
    output                                              irq_event,
    output                                              status_idle,
    output                                              clear,
    output                                              start,
    output                                              stop,
    output [                 `HL_CHANNEL_WIDTH-1:0]     tested_channel,
    output                                              tested_falling,
    output [                 `HL_CHANNEL_WIDTH-1:0]     reference_channel,
    output                                              reference_falling,
    output [                `HL_WND_TAU0_WIDTH-1:0]     tau0,
    output [              `HL_WND_PERIOD_WIDTH-1:0]     period,
    input  [                  `HL_COARSE_WIDTH-1:0]     start_count,
    input                                               engine_busy,
    input  [               `HL_WND_COUNT_WIDTH-1:0]     samples,
    input  [`HL_WND_COUNT_WIDTH-`HL_WND_COUNT_LOW_WIDTH-1:0] samples_less,
    input  [               `HL_WND_COUNT_WIDTH-1:0]     missing,
    input  [                  `HL_WND_TE_WIDTH-1:0]     te,
    input  [             `HL_WND_TIE_SUM_WIDTH-1:0]     tie_sum,
    input  [         `HL_WND_TIE_SQUARES_WIDTH-1:0]     tie_squares,
    input  [`HL_WND_N_COUNT*`HL_WND_MTIE_WIDTH-1:0]     mtie,
    input  [`HL_WND_N_COUNT*`HL_WND_TDEV_WIDTH-1:0]     tdev_sums
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer STROBE_WIDTH = DATA_WIDTH / 8;
  localparam integer COUNT_WIDTH = `HL_WND_COUNT_WIDTH;
  localparam integer TE_WIDTH = `HL_WND_TE_WIDTH;
  localparam integer TIE_SUM_WIDTH = `HL_WND_TIE_SUM_WIDTH;
  localparam integer SQUARES_WIDTH = `HL_WND_TIE_SQUARES_WIDTH;
  localparam integer MTIE_WIDTH = `HL_WND_MTIE_WIDTH;
  localparam integer TDEV_WIDTH = `HL_WND_TDEV_WIDTH;
  localparam integer N_COUNT = `HL_WND_N_COUNT;
  localparam integer N_SLOTS = 16;
  localparam integer TAU0_WIDTH = `HL_WND_TAU0_WIDTH;
  localparam integer SELECT_WIDTH = `HL_WND_SELECT_WIDTH;
  localparam integer SPAN_WIDTH = `HL_WND_COUNT_LOW_WIDTH;
  localparam [DATA_WIDTH-1:0] CTRL_MASK = `HL_WND_CTRL_MASK;
  localparam [DATA_WIDTH-1:0] TAU0_MASK = `HL_WND_TAU0_MASK;
  localparam [DATA_WIDTH-1:0] TAU0_RESET = `HL_WND_TAU0_RESET;
  localparam [TAU0_WIDTH-1:0] TAU0_MIN = `HL_WND_TAU0_MIN;
  localparam [2:0] RESET_CLOCKS = `HL_WND_RESET_CLOCKS - 1;

  // Settings
  reg  [   DATA_WIDTH-1:0] ctrl_reg;
  reg  [   DATA_WIDTH-1:0] tau0_reg;
  reg  [   DATA_WIDTH-1:0] period_reg;
  reg  [ SELECT_WIDTH-1:0] select_reg;
  reg  [`HL_CHANNEL_WIDTH-1:0] run_tested_reg;
  reg                      run_tested_falling_reg;
  reg  [`HL_CHANNEL_WIDTH-1:0] run_reference_reg;
  reg                      run_reference_falling_reg;
  reg  [   DATA_WIDTH-1:0] run_period_reg;
  reg  [   TAU0_WIDTH-1:0] tau0_effective;
  reg                      start_reg;
  reg                      stop_reg;

  // Reset and request control
  reg                      reset_busy_reg;
  reg  [              2:0] reset_count_reg;
  wire                     reset_active;
  reg                      pending_reg;
  wire                     execute;
  reg                      read_stage_reg;
  reg                      done_reg;
  reg                      error_reg;
  reg  [   DATA_WIDTH-1:0] read_data_reg;
  wire [              7:0] offset;
  wire [   DATA_WIDTH-1:0] strobe_mask;
  wire [   DATA_WIDTH-1:0] ctrl_written;
  wire [   DATA_WIDTH-1:0] tau0_merged;
  wire [   DATA_WIDTH-1:0] tau0_written;
  wire [   DATA_WIDTH-1:0] period_written;
  wire [ SELECT_WIDTH-1:0] select_written;
  wire                     write_execute;

  // Snapshot
  reg                      snapshot_busy_reg;
  reg                      irq_reg;
  wire                     take;
  reg  [  COUNT_WIDTH-1:0] snap_samples_reg;
  reg  [  COUNT_WIDTH-1:0] snap_missing_reg;
  reg  [     TE_WIDTH-1:0] snap_te_reg;
  reg  [TIE_SUM_WIDTH-1:0] snap_tie_sum_reg;
  reg  [SQUARES_WIDTH-1:0] snap_squares_reg;
  reg  [   MTIE_WIDTH-1:0] snap_mtie_reg      [0:N_SLOTS-1];
  reg  [   TDEV_WIDTH-1:0] snap_tdev_reg      [0:N_SLOTS-1];

  // Selected n
  reg  [   MTIE_WIDTH-1:0] selected_mtie_reg;
  reg  [   TDEV_WIDTH-1:0] selected_tdev_reg;
  reg  [  COUNT_WIDTH-1:0] selected_count_reg;
  reg                      selected_enough_reg;
  reg  [   SPAN_WIDTH-1:0] selected_triple_reg;
  reg  [   SPAN_WIDTH-1:0] selected_below_reg;
  reg  [COUNT_WIDTH-SPAN_WIDTH-1:0] snap_samples_less_reg;
  wire [     SPAN_WIDTH:0] selected_low;
  wire                     snap_samples_high;
  wire [  COUNT_WIDTH-1:0] selected_terms;
  reg  [             15:0] selected_n_reg;
  reg  [             15:0] span;
  reg                      span_valid;

  integer entry;

  // Hold the soft reset for a fixed number of clocks
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_busy_reg <= 1'b0;
      reset_count_reg <= 3'd0;
    end else if (soft_reset) begin
      reset_busy_reg <= 1'b1;
      reset_count_reg <= RESET_CLOCKS;
    end else if (reset_busy_reg) begin
      reset_count_reg <= reset_count_reg - 3'd1;
      if (reset_count_reg == 3'd0) begin
        reset_busy_reg <= 1'b0;
      end
    end
  end

  assign reset_active = soft_reset || reset_busy_reg;

  // Take a request, and wait while the reset runs
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      read_stage_reg <= 1'b0;
      done_reg <= 1'b0;
      error_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      error_reg <= 1'b0;
      read_stage_reg <= 1'b0;
      if (unit_request) begin
        pending_reg <= 1'b1;
      end else if (execute) begin
        pending_reg <= 1'b0;
      end
      if (execute && unit_write) begin
        done_reg <= 1'b1;
        error_reg <= (offset > `HL_WND_LAST_OFFSET);
      end
      if (execute && !unit_write) begin
        read_stage_reg <= 1'b1;
      end
      if (read_stage_reg) begin
        done_reg <= 1'b1;
        error_reg <= (offset > `HL_WND_LAST_OFFSET);
      end
    end
  end

  assign execute = pending_reg && !reset_active;
  assign offset = unit_address[7:0];
  assign write_execute = execute && unit_write && (offset <= `HL_WND_LAST_OFFSET);

  // Merge the written bytes
  genvar lane;
  generate
    for (lane = 0; lane < STROBE_WIDTH; lane = lane + 1) begin : g_strobe
      assign strobe_mask[lane*8+:8] = {8{unit_write_strobe[lane]}};
    end
  endgenerate

  assign ctrl_written = ((ctrl_reg & ~strobe_mask) | (unit_write_data & strobe_mask)) & CTRL_MASK;
  assign tau0_merged = ((tau0_reg & ~strobe_mask) | (unit_write_data & strobe_mask)) & TAU0_MASK;
  assign tau0_written = (tau0_merged[TAU0_WIDTH-1:0] < TAU0_MIN) ?
                        {tau0_merged[DATA_WIDTH-1:TAU0_WIDTH], TAU0_MIN} : tau0_merged;
  assign period_written = (period_reg & ~strobe_mask) | (unit_write_data & strobe_mask);
  assign select_written = unit_write_strobe[0] ? unit_write_data[SELECT_WIDTH-1:0] : select_reg;

  // Write the settings, start and stop runs
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg <= {DATA_WIDTH{1'b0}};
      tau0_reg <= TAU0_RESET;
      period_reg <= {DATA_WIDTH{1'b0}};
      select_reg <= {SELECT_WIDTH{1'b0}};
      start_reg <= 1'b0;
      stop_reg <= 1'b0;
    end else begin
      start_reg <= 1'b0;
      stop_reg <= 1'b0;
      if (reset_active) begin
        ctrl_reg[`HL_WND_CTRL_ENABLE] <= 1'b0;
      end else if (write_execute) begin
        case (offset)
          `HL_WND_CTRL: begin
            ctrl_reg <= ctrl_written;
            start_reg <= ctrl_written[`HL_WND_CTRL_ENABLE] && !ctrl_reg[`HL_WND_CTRL_ENABLE];
            stop_reg <= !ctrl_written[`HL_WND_CTRL_ENABLE] && ctrl_reg[`HL_WND_CTRL_ENABLE];
          end
          `HL_WND_TAU0: tau0_reg <= tau0_written;
          `HL_WND_PERIOD: period_reg <= period_written;
          `HL_WND_SELECT: select_reg <= select_written;
          default: begin
          end
        endcase
      end
    end
  end

  // Latch the run settings at the start
  always @(posedge clk) begin
    if (!rst_n) begin
      run_tested_reg <= {`HL_CHANNEL_WIDTH{1'b0}};
      run_tested_falling_reg <= 1'b0;
      run_reference_reg <= {`HL_CHANNEL_WIDTH{1'b0}};
      run_reference_falling_reg <= 1'b0;
      run_period_reg <= {DATA_WIDTH{1'b0}};
    end else if (start_reg) begin
      run_tested_reg <= ctrl_reg[`HL_WND_CTRL_TESTED_LSB+:`HL_CHANNEL_WIDTH];
      run_tested_falling_reg <= ctrl_reg[`HL_WND_CTRL_TESTED_FALLING];
      run_reference_reg <= ctrl_reg[`HL_WND_CTRL_REFERENCE_LSB+:`HL_CHANNEL_WIDTH];
      run_reference_falling_reg <= ctrl_reg[`HL_WND_CTRL_REFERENCE_FALLING];
      run_period_reg <= period_reg;
    end
  end

  always @(*) begin
    case (tau0_reg[TAU0_WIDTH+2:TAU0_WIDTH])
      3'd1: tau0_effective = `HL_WND_PRESET_1MS;
      3'd2: tau0_effective = `HL_WND_PRESET_2MS;
      3'd3: tau0_effective = `HL_WND_PRESET_5MS;
      3'd4: tau0_effective = `HL_WND_PRESET_10MS;
      3'd5: tau0_effective = `HL_WND_PRESET_20MS;
      3'd6: tau0_effective = `HL_WND_PRESET_30TH;
      default: tau0_effective = tau0_reg[TAU0_WIDTH-1:0];
    endcase
  end

  // Copy every result at once while the engine holds no sample
  assign take = snapshot_busy_reg && !engine_busy && !reset_active;

  always @(posedge clk) begin
    if (!rst_n || reset_active) begin
      snapshot_busy_reg <= 1'b0;
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= take;
      if (write_execute && offset == `HL_WND_SNAPSHOT && unit_write_strobe[0] && unit_write_data[0]) begin
        snapshot_busy_reg <= 1'b1;
      end else if (take) begin
        snapshot_busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || reset_active) begin
      snap_samples_reg <= {COUNT_WIDTH{1'b0}};
      snap_samples_less_reg <= {(COUNT_WIDTH - SPAN_WIDTH) {1'b1}};
      snap_missing_reg <= {COUNT_WIDTH{1'b0}};
      snap_te_reg <= {TE_WIDTH{1'b0}};
      snap_tie_sum_reg <= {TIE_SUM_WIDTH{1'b0}};
      snap_squares_reg <= {SQUARES_WIDTH{1'b0}};
      for (entry = 0; entry < N_SLOTS; entry = entry + 1) begin
        snap_mtie_reg[entry] <= {MTIE_WIDTH{1'b0}};
        snap_tdev_reg[entry] <= {TDEV_WIDTH{1'b0}};
      end
    end else if (take) begin
      snap_samples_reg <= samples;
      snap_samples_less_reg <= samples_less;
      snap_missing_reg <= missing;
      snap_te_reg <= te;
      snap_tie_sum_reg <= tie_sum;
      snap_squares_reg <= tie_squares;
      for (entry = 0; entry < N_COUNT; entry = entry + 1) begin
        snap_mtie_reg[entry] <= mtie[entry*MTIE_WIDTH+:MTIE_WIDTH];
        snap_tdev_reg[entry] <= tdev_sums[entry*TDEV_WIDTH+:TDEV_WIDTH];
      end
    end
  end

  // Select the n of WND_SELECT, then count its TDEV terms
  always @(*) begin
    span_valid = 1'b1;
    case (select_reg)
      4'd0: span = 16'd1;
      4'd1: span = 16'd2;
      4'd2: span = 16'd5;
      4'd3: span = 16'd10;
      4'd4: span = 16'd20;
      4'd5: span = 16'd50;
      4'd6: span = 16'd100;
      4'd7: span = 16'd200;
      4'd8: span = 16'd500;
      4'd9: span = 16'd1000;
      default: begin
        span = 16'd0;
        span_valid = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    selected_n_reg <= span;
    selected_triple_reg <= span[SPAN_WIDTH-1:0] + {span[SPAN_WIDTH-2:0], 1'b0};
    selected_below_reg <= span[SPAN_WIDTH-1:0] + {span[SPAN_WIDTH-2:0], 1'b0} - 12'd1;
    if (span_valid) begin
      selected_mtie_reg <= snap_mtie_reg[select_reg];
      selected_tdev_reg <= snap_tdev_reg[select_reg];
    end else begin
      selected_mtie_reg <= {MTIE_WIDTH{1'b0}};
      selected_tdev_reg <= {TDEV_WIDTH{1'b0}};
    end
    selected_enough_reg <= span_valid &&
                           (snap_samples_high || snap_samples_reg[SPAN_WIDTH-1:0] >= selected_triple_reg);
    selected_count_reg <= {selected_low[SPAN_WIDTH] ? snap_samples_less_reg : snap_samples_reg[COUNT_WIDTH-1:SPAN_WIDTH],
                           selected_low[SPAN_WIDTH-1:0]};
  end

  // Subtract 3n - 1, which is below 2^12, from the low bits only. A borrow
  // takes the upper bits less one, which the engine counts beside them.
  assign selected_low = {1'b0, snap_samples_reg[SPAN_WIDTH-1:0]} - {1'b0, selected_below_reg};
  assign snap_samples_high = |snap_samples_reg[COUNT_WIDTH-1:SPAN_WIDTH];

  assign selected_terms = selected_enough_reg ? selected_count_reg : {COUNT_WIDTH{1'b0}};

  // Read one word
  always @(posedge clk) begin
    if (execute && !unit_write) begin
      case (offset)
        `HL_WND_CTRL: read_data_reg <= ctrl_reg;
        `HL_WND_TAU0: read_data_reg <= tau0_reg;
        `HL_WND_PERIOD: read_data_reg <= period_reg;
        `HL_WND_STATUS: begin
          read_data_reg <= {DATA_WIDTH{1'b0}};
          read_data_reg[`HL_WND_STATUS_RUNNING] <= ctrl_reg[`HL_WND_CTRL_ENABLE];
          read_data_reg[`HL_WND_STATUS_SNAPSHOT] <= snapshot_busy_reg;
          read_data_reg[`HL_WND_STATUS_ENGINE] <= engine_busy;
        end
        `HL_WND_START_LO: read_data_reg <= start_count[31:0];
        `HL_WND_START_HI: read_data_reg <= {18'd0, start_count[45:32]};
        `HL_WND_SELECT: read_data_reg <= {{(DATA_WIDTH - SELECT_WIDTH) {1'b0}}, select_reg};
        `HL_WND_SAMPLES_LO: read_data_reg <= snap_samples_reg[31:0];
        `HL_WND_SAMPLES_HI: read_data_reg <= {24'd0, snap_samples_reg[39:32]};
        `HL_WND_MISSING_LO: read_data_reg <= snap_missing_reg[31:0];
        `HL_WND_MISSING_HI: read_data_reg <= {24'd0, snap_missing_reg[39:32]};
        `HL_WND_TE_LO: read_data_reg <= snap_te_reg[31:0];
        `HL_WND_TE_HI: read_data_reg <= {{16{snap_te_reg[47]}}, snap_te_reg[47:32]};
        `HL_WND_TIE_SUM_LO: read_data_reg <= snap_tie_sum_reg[31:0];
        `HL_WND_TIE_SUM_HI: read_data_reg <= snap_tie_sum_reg[63:32];
        `HL_WND_TIE_SQUARES_0: read_data_reg <= snap_squares_reg[31:0];
        8'h44: read_data_reg <= snap_squares_reg[63:32];
        8'h48: read_data_reg <= snap_squares_reg[95:64];
        `HL_WND_TIE_SQUARES_3: read_data_reg <= snap_squares_reg[127:96];
        `HL_WND_N: read_data_reg <= {16'd0, selected_n_reg};
        `HL_WND_MTIE_LO: read_data_reg <= selected_mtie_reg[31:0];
        `HL_WND_MTIE_HI: read_data_reg <= {16'd0, selected_mtie_reg[47:32]};
        `HL_WND_TDEV_COUNT_LO: read_data_reg <= selected_terms[31:0];
        `HL_WND_TDEV_COUNT_HI: read_data_reg <= {24'd0, selected_terms[39:32]};
        `HL_WND_TDEV_SUM_0: read_data_reg <= selected_tdev_reg[31:0];
        8'h68: read_data_reg <= selected_tdev_reg[63:32];
        8'h6C: read_data_reg <= selected_tdev_reg[95:64];
        8'h70: read_data_reg <= selected_tdev_reg[127:96];
        `HL_WND_TDEV_SUM_4: read_data_reg <= selected_tdev_reg[159:128];
        default: read_data_reg <= {DATA_WIDTH{1'b0}};
      endcase
    end
  end

  assign unit_done = done_reg;
  assign unit_read_data = done_reg ? read_data_reg : {DATA_WIDTH{1'b0}};
  assign unit_error = error_reg;
  assign reset_busy = reset_busy_reg;
  assign irq_event = irq_reg;
  assign status_idle = !ctrl_reg[`HL_WND_CTRL_ENABLE] && !snapshot_busy_reg && !engine_busy;
  assign clear = reset_active;
  assign start = start_reg;
  assign stop = stop_reg;
  assign tested_channel = run_tested_reg;
  assign tested_falling = run_tested_falling_reg;
  assign reference_channel = run_reference_reg;
  assign reference_falling = run_reference_falling_reg;
  assign tau0 = tau0_effective;
  assign period = run_period_reg;

  wire unused_address = ^unit_address[`HL_AXIL_ADDR_WIDTH-1:8];

endmodule
