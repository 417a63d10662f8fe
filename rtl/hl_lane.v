// Analysis lane delays

`include "hl_defs.vh"

module hl_lane #(
    parameter integer CHANNELS = 16
) (
    input                                  clk,
    input                                  rst_n,
    input                                  flush,
    input  [                 CHANNELS-1:0] lane_valid,
    input  [                 CHANNELS-1:0] lane_falling,
    input  [  CHANNELS*`HL_TIME_WIDTH-1:0] lane_time,
    input  [CHANNELS*`HL_OFFSET_WIDTH-1:0] active_offset,
    input  [           `HL_TIME_WIDTH-1:0] wm_base,
    output [                 CHANNELS-1:0] bus_valid,
    output [                 CHANNELS-1:0] bus_falling,
    output [  CHANNELS*`HL_TIME_WIDTH-1:0] bus_time,
    output [           `HL_TIME_WIDTH-1:0] bus_horizon,
    output                                 idle
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer FRAC_WIDTH = `HL_FRAC_WIDTH;
  localparam integer COUNT_WIDTH = TIME_WIDTH - FRAC_WIDTH;
  localparam integer OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam integer SLOT_WIDTH = 4;
  localparam integer SLOTS = 1 << SLOT_WIDTH;
  localparam integer ENTRY_WIDTH = TIME_WIDTH + 1;
  localparam [SLOT_WIDTH-1:0] SLOT_ONE = 1;
  localparam [SLOT_WIDTH-1:0] WRITE_LEAD = 2;
  localparam [ENTRY_WIDTH-1:0] FULL_MASK = {ENTRY_WIDTH{1'b1}};

  localparam [COUNT_WIDTH-1:0] HORIZON_RESET_COUNT = {COUNT_WIDTH{1'b0}} - `HL_WM_LAG;
  localparam [FRAC_WIDTH-1:0] HORIZON_FRACTION = 1;

  reg  [     SLOT_WIDTH-1:0] cycle_reg;
  wire [     SLOT_WIDTH-1:0] read_slot;
  reg  [    COUNT_WIDTH-1:0] horizon_count_reg;
  wire [     FRAC_WIDTH-1:0] unused_wm_fraction;
  wire [       CHANNELS-1:0] lane_busy;
  reg                        idle_reg;

  // Count clocks modulo the buffer depth
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= {SLOT_WIDTH{1'b0}};
    end else begin
      cycle_reg <= cycle_reg + SLOT_ONE;
    end
  end

  // Read the slot due in the next clock
  assign read_slot = cycle_reg + SLOT_ONE;

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_lane
      reg                    in_valid_reg;
      reg                    in_falling_reg;
      reg [TIME_WIDTH-1:0]   in_time_reg;
      reg [SLOT_WIDTH-1:0]   delay_reg;
      wire [SLOT_WIDTH-1:0]  write_slot;
      reg [SLOTS-1:0]        slot_valid_reg;
      wire                   read_valid;
      reg                    read_valid_reg;
      wire [ENTRY_WIDTH-1:0] read_entry;
      reg                    bus_valid_reg;
      reg                    bus_falling_reg;
      reg [TIME_WIDTH-1:0]   bus_time_reg;
      wire [OFFSET_WIDTH-1:0] offset;

      assign offset = active_offset[channel*OFFSET_WIDTH+:OFFSET_WIDTH];

      // Register the lane and its delay. Adding 32768 and keeping the top four
      // bits only inverts the sign bit.
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          in_valid_reg <= 1'b0;
        end else begin
          in_valid_reg <= lane_valid[channel];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          delay_reg <= {SLOT_WIDTH{1'b0}};
        end else begin
          delay_reg <= {!offset[OFFSET_WIDTH-1], offset[OFFSET_WIDTH-2:OFFSET_WIDTH-SLOT_WIDTH]};
        end
      end

      always @(posedge clk) begin
        if (lane_valid[channel]) begin
          in_falling_reg <= lane_falling[channel];
          in_time_reg    <= lane_time[channel*TIME_WIDTH+:TIME_WIDTH];
        end
      end

      // Place each event in the slot of the clock it is due. The delay is
      // fixed when the event is written, so an offset change never moves an
      // event already waiting. With a delay of 15 the write meets the read of
      // the same slot, which returns the older event first.
      assign write_slot = cycle_reg + delay_reg + WRITE_LEAD;
      assign read_valid = slot_valid_reg[read_slot];

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          slot_valid_reg <= {SLOTS{1'b0}};
        end else begin
          slot_valid_reg <= (slot_valid_reg & ~({{(SLOTS - 1) {1'b0}}, 1'b1} << read_slot))
                            | ({{(SLOTS - 1) {1'b0}}, in_valid_reg} << write_slot);
        end
      end

      hl_ram_1r1w #(
          .DEPTH(SLOTS),
          .WIDTH(ENTRY_WIDTH)
      ) u_buffer (
          .clk    (clk),
          .wr_en  (in_valid_reg),
          .wr_addr(write_slot),
          .wr_data({in_falling_reg, in_time_reg}),
          .wr_mask(FULL_MASK),
          .rd_en  (read_valid),
          .rd_addr(read_slot),
          .rd_data(read_entry)
      );

      // Drive the bus from registers
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          read_valid_reg <= 1'b0;
          bus_valid_reg  <= 1'b0;
        end else begin
          read_valid_reg <= read_valid;
          bus_valid_reg  <= read_valid_reg;
        end
      end

      always @(posedge clk) begin
        if (read_valid_reg) begin
          bus_falling_reg <= read_entry[TIME_WIDTH];
          bus_time_reg    <= read_entry[TIME_WIDTH-1:0];
        end
      end

      // Count the lane's own input, so an edge that its channel has just
      // passed on is never missed while the channel already reads idle
      assign lane_busy[channel] = lane_valid[channel] || in_valid_reg || (|slot_valid_reg) ||
                                  read_valid_reg || bus_valid_reg;

      assign bus_valid[channel] = bus_valid_reg;
      assign bus_falling[channel] = bus_falling_reg;
      assign bus_time[channel*TIME_WIDTH+:TIME_WIDTH] = bus_time_reg;
    end
  endgenerate

  // Take the horizon from the watermark base one clock late. The lane
  // latency of four clocks absorbs that clock, so no adder is needed.
  always @(posedge clk) begin
    if (!rst_n) begin
      horizon_count_reg <= HORIZON_RESET_COUNT;
    end else begin
      horizon_count_reg <= wm_base[TIME_WIDTH-1:FRAC_WIDTH];
    end
  end

  // Report empty lanes to the counter load guard
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= ~|lane_busy;
    end
  end

  assign idle = idle_reg;

  assign unused_wm_fraction = wm_base[FRAC_WIDTH-1:0];
  assign bus_horizon = {horizon_count_reg, HORIZON_FRACTION};

endmodule
