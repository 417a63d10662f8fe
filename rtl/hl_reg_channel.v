// Channel shadow and pending registers

`include "hl_defs.vh"

module hl_reg_channel (
    input                               clk,
    input                               rst_n,
    input                               write_enable,
    input  [                       5:0] write_offset,
    input  [   `HL_AXIL_DATA_WIDTH-1:0] write_data,
    input  [ `HL_AXIL_DATA_WIDTH/8-1:0] write_strobe,
    input                               apply,
    input                               offset_load,
    input  [     `HL_OFFSET_WIDTH-1:0]  offset_load_value,
    output [                      15:0] shadow_ctrl,
    output [     `HL_OFFSET_WIDTH-1:0]  shadow_offset,
    output [  `HL_DEAD_TIME_WIDTH-1:0]  shadow_dead_time,
    output [   `HL_DIVIDER_WIDTH-1:0]   shadow_divider,
    output [                      15:0] pending_ctrl,
    output [     `HL_OFFSET_WIDTH-1:0]  pending_offset,
    output [  `HL_DEAD_TIME_WIDTH-1:0]  pending_dead_time,
    output [   `HL_DIVIDER_WIDTH-1:0]   pending_divider
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CTRL_WIDTH = 16;

  // Writable control fields, the others read as zero
  localparam [CTRL_WIDTH-1:0] CTRL_MASK = (1 << `HL_CTRL_ENABLE) |
                                          (1 << `HL_CTRL_STREAM) |
                                          (1 << `HL_CTRL_RISING) |
                                          (1 << `HL_CTRL_FALLING) |
                                          (1 << `HL_CTRL_GATE_ENABLE) |
                                          (1 << `HL_CTRL_GATE_LEVEL) |
                                          (((1 << (`HL_CTRL_GATE_MSB - `HL_CTRL_GATE_LSB + 1)) - 1)
                                           << `HL_CTRL_GATE_LSB);
  localparam [CTRL_WIDTH-1:0] CTRL_RESET = (1 << `HL_CTRL_RISING) | (1 << `HL_CTRL_FALLING);

  reg  [           CTRL_WIDTH-1:0] shadow_ctrl_reg;
  reg  [     `HL_OFFSET_WIDTH-1:0] shadow_offset_reg;
  reg  [  `HL_DEAD_TIME_WIDTH-1:0] shadow_dead_time_reg;
  reg  [   `HL_DIVIDER_WIDTH-1:0]  shadow_divider_reg;
  reg  [           CTRL_WIDTH-1:0] pending_ctrl_reg;
  reg  [     `HL_OFFSET_WIDTH-1:0] pending_offset_reg;
  reg  [  `HL_DEAD_TIME_WIDTH-1:0] pending_dead_time_reg;
  reg  [   `HL_DIVIDER_WIDTH-1:0]  pending_divider_reg;

  wire [           DATA_WIDTH-1:0] write_mask;
  wire [           DATA_WIDTH-1:0] ctrl_merged;
  wire [           DATA_WIDTH-1:0] offset_merged;
  wire [           DATA_WIDTH-1:0] dead_time_merged;
  wire [           DATA_WIDTH-1:0] divider_merged;

  // Expand byte strobes to a bit mask
  assign write_mask = {{8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}};

  // Merge written bytes into the old values
  assign ctrl_merged = ({{(DATA_WIDTH - CTRL_WIDTH) {1'b0}}, shadow_ctrl_reg} & ~write_mask) |
                       (write_data & write_mask);
  assign offset_merged = ({{(DATA_WIDTH - `HL_OFFSET_WIDTH) {1'b0}}, shadow_offset_reg} & ~write_mask) |
                         (write_data & write_mask);
  assign dead_time_merged = ({{(DATA_WIDTH - `HL_DEAD_TIME_WIDTH) {1'b0}}, shadow_dead_time_reg} & ~write_mask) |
                            (write_data & write_mask);
  assign divider_merged = ({{(DATA_WIDTH - `HL_DIVIDER_WIDTH) {1'b0}}, shadow_divider_reg} & ~write_mask) |
                          (write_data & write_mask);

  // Update the shadow set
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_ctrl_reg <= CTRL_RESET;
      shadow_offset_reg <= {`HL_OFFSET_WIDTH{1'b0}};
      shadow_dead_time_reg <= {`HL_DEAD_TIME_WIDTH{1'b0}};
      shadow_divider_reg <= {`HL_DIVIDER_WIDTH{1'b0}};
    end else if (write_enable) begin
      case (write_offset)
        `HL_CH_CTRL: shadow_ctrl_reg <= ctrl_merged[CTRL_WIDTH-1:0] & CTRL_MASK;
        `HL_CH_OFFSET: shadow_offset_reg <= offset_merged[`HL_OFFSET_WIDTH-1:0];
        `HL_CH_DEAD_TIME: shadow_dead_time_reg <= dead_time_merged[`HL_DEAD_TIME_WIDTH-1:0];
        `HL_CH_DIVIDER: shadow_divider_reg <= divider_merged[`HL_DIVIDER_WIDTH-1:0];
        default: ;
      endcase
    end else if (offset_load) begin
      shadow_offset_reg <= offset_load_value;
    end
  end

  // Copy the shadow set on apply
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_ctrl_reg <= CTRL_RESET;
      pending_offset_reg <= {`HL_OFFSET_WIDTH{1'b0}};
      pending_dead_time_reg <= {`HL_DEAD_TIME_WIDTH{1'b0}};
      pending_divider_reg <= {`HL_DIVIDER_WIDTH{1'b0}};
    end else if (apply) begin
      pending_ctrl_reg <= shadow_ctrl_reg;
      pending_offset_reg <= shadow_offset_reg;
      pending_dead_time_reg <= shadow_dead_time_reg;
      pending_divider_reg <= shadow_divider_reg;
    end
  end

  assign shadow_ctrl = shadow_ctrl_reg;
  assign shadow_offset = shadow_offset_reg;
  assign shadow_dead_time = shadow_dead_time_reg;
  assign shadow_divider = shadow_divider_reg;
  assign pending_ctrl = pending_ctrl_reg;
  assign pending_offset = pending_offset_reg;
  assign pending_dead_time = pending_dead_time_reg;
  assign pending_divider = pending_divider_reg;

  wire unused_write_bits = ^{ctrl_merged[DATA_WIDTH-1:CTRL_WIDTH],
                             offset_merged[DATA_WIDTH-1:`HL_OFFSET_WIDTH],
                             dead_time_merged[DATA_WIDTH-1:`HL_DEAD_TIME_WIDTH],
                             divider_merged[DATA_WIDTH-1:`HL_DIVIDER_WIDTH]};

endmodule
