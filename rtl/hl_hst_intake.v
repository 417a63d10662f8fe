// Run interval and event intake

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_intake #(
    parameter integer CHANNELS = 16
) (
    input                                clk,
    input                                rst_n,
    input                                flush,
    input                                run_set,
    input                                run_clear,
    input  [   `HL_HST_NEAR_WIDTH-1:0]   open_near,
    input  [   `HL_HST_NEAR_WIDTH-1:0]   close_near,
    input  [             CHANNELS-1:0]   event_valid,
    input  [CHANNELS*`HL_TIME_WIDTH-1:0] event_time,
    output [             CHANNELS-1:0]   take,
    output                               running,
    output                               active
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR_WIDTH = `HL_HST_NEAR_WIDTH;

  reg        running_reg;
  reg  [3:0] open_left_reg;
  reg  [3:0] close_left_reg;
  wire       open_check;
  wire       close_check;

  // Count the arrivals that still need an interval compare. Arrivals after
  // these lie inside the interval (after the open) or outside it (after the
  // close) by the horizon guarantees.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      running_reg    <= 1'b0;
      open_left_reg  <= 4'd0;
      close_left_reg <= 4'd0;
    end else if (run_set) begin
      running_reg    <= 1'b1;
      open_left_reg  <= `HL_HST_CHECK_CLOCKS;
      close_left_reg <= 4'd0;
    end else if (run_clear) begin
      running_reg    <= 1'b0;
      open_left_reg  <= open_check ? open_left_reg - 4'd1 : 4'd0;
      close_left_reg <= `HL_HST_CHECK_CLOCKS;
    end else begin
      if (open_check) begin
        open_left_reg <= open_left_reg - 4'd1;
      end
      if (close_check) begin
        close_left_reg <= close_left_reg - 4'd1;
      end
    end
  end

  assign open_check  = (open_left_reg != 4'd0);
  assign close_check = (close_left_reg != 4'd0);

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_lane
      wire [NEAR_WIDTH-1:0] near_time;
      wire [NEAR_WIDTH-1:0] from_open;
      wire [NEAR_WIDTH-1:0] from_close;
      wire                  unused_far_time;

      // Compare with the interval edges over the low bits only
      assign near_time  = event_time[channel*TIME_WIDTH+:NEAR_WIDTH];
      assign from_open  = near_time - open_near;
      assign from_close = near_time - close_near;
      assign take[channel] = event_valid[channel] && (running_reg || close_check) &&
                             (!open_check || !from_open[NEAR_WIDTH-1]) &&
                             (!close_check || from_close[NEAR_WIDTH-1]);
      assign unused_far_time = ^event_time[channel*TIME_WIDTH+NEAR_WIDTH+:TIME_WIDTH-NEAR_WIDTH];
    end
  endgenerate

  assign running = running_reg;
  assign active  = running_reg || close_check;

endmodule
