// Coincidence event buffers and time-ordered steps

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_step #(
    parameter integer CHANNELS = 16
) (
    input                                      clk,
    input                                      rst_n,
    input                                      flush,
    input  [                   CHANNELS-1:0]   take,
    input  [                   CHANNELS-1:0]   event_falling,
    input  [    CHANNELS*`HL_TIME_WIDTH-1:0]   event_time,
    input  [             `HL_TIME_WIDTH-1:0]   horizon,
    input  [         `HL_HST_NEAR_WIDTH-1:0]   window_limit,
    output [                   CHANNELS-1:0]   step_valid,
    output [                   CHANNELS-1:0]   step_falling,
    output [CHANNELS*`HL_HST_NEAR_WIDTH-1:0]   step_time,
    output [CHANNELS*`HL_HST_NEAR_WIDTH-1:0]   step_floor,
    output [                            4:0]   lost_step,
    output                                     empty
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR_WIDTH = `HL_HST_NEAR_WIDTH;
  localparam integer ENTRY_WIDTH = NEAR_WIDTH + 1;
  localparam integer SIGN_WIDTH = NEAR_WIDTH;
  localparam integer SIGN_PART_WIDTH = 8;
  localparam integer SIGN_LOW_PARTS = 2;

  `include "hl_sign.vh"

  wire [             CHANNELS-1:0] head_valid;
  wire [             CHANNELS-1:0] head_falling;
  wire [CHANNELS*NEAR_WIDTH-1:0]   head_time;
  wire [             CHANNELS-1:0] next_valid;
  wire [CHANNELS*NEAR_WIDTH-1:0]   next_time;
  wire [             CHANNELS-1:0] chosen;
  wire [             CHANNELS-1:0] drop;
  wire [             CHANNELS-1:0] lane_empty;
  reg  [             CHANNELS-1:0] step_valid_reg;
  reg  [             CHANNELS-1:0] step_falling_reg;
  reg  [CHANNELS*NEAR_WIDTH-1:0]   step_time_reg;
  reg  [CHANNELS*NEAR_WIDTH-1:0]   step_floor_reg;
  reg  [             CHANNELS-1:0] drop_reg;
  reg  [                      4:0] lost_count;
  integer                          lane;

  genvar channel;
  genvar other;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_lane
      wire [ENTRY_WIDTH-1:0] head_entry;
      wire [ENTRY_WIDTH-1:0] next_entry;
      wire                   unused_full;
      wire [ENTRY_WIDTH-1:0] unused_last_head;
      wire                   unused_next_falling;
      wire                   before_horizon;
      wire [   CHANNELS-1:0] before_next;

      // Keep only the low time bits, which order every buffered event
      hl_hst_fifo #(
          .DEPTH          (`HL_HST_LANE_DEPTH),
          .WIDTH          (ENTRY_WIDTH),
          .REGISTERED_HEAD(1)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (flush),
          .push      (take[channel]),
          .push_data ({event_falling[channel], event_time[channel*TIME_WIDTH+:NEAR_WIDTH]}),
          .pop       (chosen[channel]),
          .head_valid(head_valid[channel]),
          .head_data (head_entry),
          .next_valid(next_valid[channel]),
          .next_data (next_entry),
          .last_head_data(unused_last_head),
          .full      (unused_full),
          .drop      (drop[channel]),
          .empty     (lane_empty[channel])
      );

      assign head_falling[channel] = head_entry[NEAR_WIDTH];
      assign head_time[channel*NEAR_WIDTH+:NEAR_WIDTH] = head_entry[NEAR_WIDTH-1:0];
      assign next_time[channel*NEAR_WIDTH+:NEAR_WIDTH] = next_entry[NEAR_WIDTH-1:0];
      assign unused_next_falling = next_entry[NEAR_WIDTH];

      // A head joins the step when the horizon has passed it and it comes
      // before every second entry; equal times go by channel number
      for (other = 0; other < CHANNELS; other = other + 1) begin : g_other
        if (other == channel) begin : g_self
          assign before_next[other] = 1'b1;
        end else begin : g_compare
          wire head_first;
          assign head_first = sign_negative(head_time[channel*NEAR_WIDTH+:NEAR_WIDTH],
                                            next_time[other*NEAR_WIDTH+:NEAR_WIDTH], (channel < other));
          assign before_next[other] = !next_valid[other] || head_first;
        end
      end

      assign before_horizon = sign_negative(head_time[channel*NEAR_WIDTH+:NEAR_WIDTH],
                                            horizon[NEAR_WIDTH-1:0], 1'b0);
      assign chosen[channel] = head_valid[channel] && before_horizon && (&before_next);

      // Take the window off the head time here, so the coincidence compare
      // of the next clock is a two-operand compare
      always @(posedge clk) begin
        step_floor_reg[channel*NEAR_WIDTH+:NEAR_WIDTH] <= head_time[channel*NEAR_WIDTH+:NEAR_WIDTH] - window_limit;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      step_valid_reg <= {CHANNELS{1'b0}};
    end else begin
      step_valid_reg <= chosen;
    end
  end

  always @(posedge clk) begin
    step_falling_reg <= head_falling;
    step_time_reg    <= head_time;
  end

  // Register the drops ahead of their count, because a drop follows the
  // late pop of its own clock
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drop_reg <= {CHANNELS{1'b0}};
    end else begin
      drop_reg <= drop;
    end
  end

  // Count the drops of the clock before
  always @(*) begin
    lost_count = 5'd0;
    for (lane = 0; lane < CHANNELS; lane = lane + 1) begin
      lost_count = lost_count + {4'd0, drop_reg[lane]};
    end
  end

  assign step_valid   = step_valid_reg;
  assign step_falling = step_falling_reg;
  assign step_time    = step_time_reg;
  assign step_floor   = step_floor_reg;
  assign lost_step    = lost_count;
  assign empty        = (&lane_empty) && !(|step_valid_reg) && !(|drop_reg);

  wire unused_step = ^{horizon[TIME_WIDTH-1:NEAR_WIDTH], event_time};

endmodule
