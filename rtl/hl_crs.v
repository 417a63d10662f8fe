// Coarse counter

`include "hl_defs.vh"

module hl_crs (
    input                                           clk,
    input                                           rst_n,
    input                                           load_valid,
    input  [                  `HL_COARSE_WIDTH-1:0] load_value,
    output [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
    output [                    `HL_TIME_WIDTH-1:0] wm_base,
    output [                  `HL_COARSE_WIDTH-1:0] coarse_count,
    output [                   `HL_EPOCH_WIDTH-1:0] epoch,
    output                                          rollover_valid,
    input                                           rollover_ready,
    output [                    `HL_MREC_WIDTH-1:0] rollover_record,
    output [                    `HL_TIME_WIDTH-1:0] rollover_watermark,
    output                                          rollover_event
);

  localparam integer COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam integer LOW_WIDTH = `HL_COARSE_WIDTH / 2;
  localparam integer HIGH_WIDTH = COUNT_WIDTH - LOW_WIDTH;
  localparam integer EPOCH_WIDTH = `HL_EPOCH_WIDTH;
  localparam integer COPIES = `HL_CHOICE_COPIES;
  localparam integer CHOICE_LAG = `HL_CAP_LATENCY + `HL_FIN_CHOICE_STAGE;
  localparam integer HISTORY = CHOICE_LAG + COPIES - 1;
  localparam [COUNT_WIDTH-1:0] WM_RESET = {COUNT_WIDTH{1'b0}} - `HL_WM_LAG;
  localparam [LOW_WIDTH:0] WM_LAG_LOW = `HL_WM_LAG;
  localparam [HIGH_WIDTH-1:0] HIGH_ONE = {{(HIGH_WIDTH - 1) {1'b0}}, 1'b1};
  localparam [EPOCH_WIDTH-1:0] EPOCH_ONE = {{(EPOCH_WIDTH - 1) {1'b0}}, 1'b1};
  localparam integer MARKER_PAD = `HL_RECORD_WIDTH - 4 - EPOCH_WIDTH;
  localparam integer MREC_HIGH = `HL_MREC_WIDTH - `HL_RECORD_WIDTH;

  reg                    running_reg;

  reg                    load1_valid_reg;
  reg  [COUNT_WIDTH-1:0] load1_value_reg;
  reg  [    LOW_WIDTH:0] load1_watermark_low_reg;
  reg                    load2_valid_reg;
  reg  [COUNT_WIDTH-1:0] load2_value_reg;
  reg  [COUNT_WIDTH-1:0] load2_watermark_reg;

  wire [COUNT_WIDTH-1:0] count;
  wire                   count_last;
  wire [COUNT_WIDTH-1:0] watermark_count;
  wire                   unused_watermark_last;
  wire                   wrap;

  reg  [EPOCH_WIDTH-1:0] epoch_reg;
  wire [EPOCH_WIDTH-1:0] epoch_next;
  reg                    rollover_event_reg;

  reg                    marker_head_valid_reg;
  reg  [EPOCH_WIDTH-1:0] marker_head_epoch_reg;
  reg                    marker_tail_valid_reg;
  reg  [EPOCH_WIDTH-1:0] marker_tail_epoch_reg;
  wire                   marker_pop;

  // Start counting at edge 0
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  // Delay the load and form the watermark value beside it
  always @(posedge clk) begin
    if (!rst_n) begin
      load1_valid_reg <= 1'b0;
      load2_valid_reg <= 1'b0;
    end else begin
      load1_valid_reg <= load_valid;
      load2_valid_reg <= load1_valid_reg;
    end
  end

  always @(posedge clk) begin
    load1_value_reg <= load_value;
    load1_watermark_low_reg <= {1'b0, load_value[LOW_WIDTH-1:0]} - WM_LAG_LOW;
    load2_value_reg <= load1_value_reg;
    load2_watermark_reg[LOW_WIDTH-1:0] <= load1_watermark_low_reg[LOW_WIDTH-1:0];
    if (load1_watermark_low_reg[LOW_WIDTH]) begin
      load2_watermark_reg[COUNT_WIDTH-1:LOW_WIDTH] <= load1_value_reg[COUNT_WIDTH-1:LOW_WIDTH] - HIGH_ONE;
    end else begin
      load2_watermark_reg[COUNT_WIDTH-1:LOW_WIDTH] <= load1_value_reg[COUNT_WIDTH-1:LOW_WIDTH];
    end
  end

  // Count of the current sample
  hl_crs_counter #(
      .WIDTH      (COUNT_WIDTH),
      .LOW_WIDTH  (LOW_WIDTH),
      .RESET_VALUE({COUNT_WIDTH{1'b0}})
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (running_reg),
      .load      (load2_valid_reg),
      .load_value(load2_value_reg),
      .value     (count),
      .last      (count_last)
  );

  // Count less the watermark lag
  hl_crs_counter #(
      .WIDTH      (COUNT_WIDTH),
      .LOW_WIDTH  (LOW_WIDTH),
      .RESET_VALUE(WM_RESET)
  ) u_watermark (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (running_reg),
      .load      (load2_valid_reg),
      .load_value(load2_watermark_reg),
      .value     (watermark_count),
      .last      (unused_watermark_last)
  );

  assign coarse_count = count;
  assign wm_base = {watermark_count, {`HL_FRAC_WIDTH{1'b0}}};
  assign rollover_watermark = wm_base;

  // Keep the counts of earlier samples for the period choice. The history
  // resets to the counts before edge 0 (minus one, minus two and so on), so
  // the earliest edges see the same modular counts as later ones.
  genvar stage;
  generate
    for (stage = 1; stage <= HISTORY; stage = stage + 1) begin : g_history
      localparam [COUNT_WIDTH-1:0] STAGE_RESET = {COUNT_WIDTH{1'b0}} - stage;

      reg  [COUNT_WIDTH-1:0] count_reg;
      wire [COUNT_WIDTH-1:0] previous;

      if (stage == 1) begin : g_first
        assign previous = count;
      end else begin : g_next
        assign previous = g_history[stage-1].count_reg;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= STAGE_RESET;
        end else if (running_reg) begin
          count_reg <= previous;
        end
      end
    end

    for (stage = 0; stage < COPIES; stage = stage + 1) begin : g_choice
      assign choice_count[stage*COUNT_WIDTH+:COUNT_WIDTH] = g_history[CHOICE_LAG+stage].count_reg;
    end
  endgenerate

  // Detect the wrap one clock ahead
  assign wrap = running_reg && !load2_valid_reg && count_last;
  assign epoch_next = epoch_reg + EPOCH_ONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= {EPOCH_WIDTH{1'b0}};
      rollover_event_reg <= 1'b0;
    end else begin
      rollover_event_reg <= wrap;
      if (wrap) begin
        epoch_reg <= epoch_next;
      end
    end
  end

  assign epoch = epoch_reg;
  assign rollover_event = rollover_event_reg;

  // Hold markers until the merge pops them. A wrap that finds both entries
  // full updates the newer one, because wraps that close together can only
  // come from repeated loads and the newest epoch is the one that counts.
  assign marker_pop = marker_head_valid_reg && rollover_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_head_valid_reg <= 1'b0;
      marker_tail_valid_reg <= 1'b0;
    end else begin
      if (marker_pop) begin
        marker_head_valid_reg <= marker_tail_valid_reg || wrap;
        marker_tail_valid_reg <= marker_tail_valid_reg && wrap;
      end else if (wrap) begin
        marker_head_valid_reg <= 1'b1;
        marker_tail_valid_reg <= marker_head_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (marker_pop) begin
      marker_head_epoch_reg <= marker_tail_valid_reg ? marker_tail_epoch_reg : epoch_next;
      marker_tail_epoch_reg <= epoch_next;
    end else if (wrap) begin
      if (marker_head_valid_reg) begin
        marker_tail_epoch_reg <= epoch_next;
      end else begin
        marker_head_epoch_reg <= epoch_next;
      end
    end
  end

  assign rollover_valid = marker_head_valid_reg;
  assign rollover_record = {
    {MREC_HIGH{1'b0}}, 1'b1, `HL_KIND_ROLLOVER, {MARKER_PAD{1'b0}}, marker_head_epoch_reg
  };

endmodule
