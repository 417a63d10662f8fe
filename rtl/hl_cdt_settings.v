// Calibration settings

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_settings (
    input                             clk,
    input                             rst_n,
    input                             write,
    input  [                     7:0] register_offset,
    input  [ `HL_AXIL_DATA_WIDTH-1:0] write_mask,
    input  [ `HL_AXIL_DATA_WIDTH-1:0] write_bits,
    input                             take,
    output [ `HL_AXIL_DATA_WIDTH-1:0] config_value,
    output [`HL_CDT_SETTLE_WIDTH-1:0] settle_value,
    output [ `HL_CDT_LIMIT_WIDTH-1:0] limit_value,
    output [ `HL_AXIL_DATA_WIDTH-1:0] offset_config_value,
    output [     `HL_CDT_K_WIDTH-1:0] config_k,
    output                            run_falling,
    output                            run_source,
    output                            run_background,
    output [     `HL_CDT_K_WIDTH-1:0] run_k,
    output [     `HL_GUARD_WIDTH-1:0] run_guard,
    output [`HL_CDT_SETTLE_WIDTH-1:0] run_settle,
    output [ `HL_CDT_LIMIT_WIDTH-1:0] run_limit,
    output [   `HL_CHANNEL_WIDTH-1:0] run_reference,
    output [     `HL_CDT_M_WIDTH-1:0] run_m,
    output                            run_auto_load,
    output [   `HL_CDT_LIMIT_WIDTH:0] timeout_at
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer K_WIDTH = `HL_CDT_K_WIDTH;
  localparam integer M_WIDTH = `HL_CDT_M_WIDTH;
  localparam integer SETTLE_WIDTH = `HL_CDT_SETTLE_WIDTH;
  localparam integer LIMIT_WIDTH = `HL_CDT_LIMIT_WIDTH;

  // The hits of sample b + LIMIT - 1 are counted by b + LIMIT + 9
  localparam [LIMIT_WIDTH:0] TIMEOUT_MARGIN = 16;

  reg  [      DATA_WIDTH-1:0] config_reg;
  reg  [    SETTLE_WIDTH-1:0] settle_reg;
  reg  [     LIMIT_WIDTH-1:0] limit_reg;
  reg  [      DATA_WIDTH-1:0] offset_config_reg;
  wire [         M_WIDTH-1:0] config_m;

  reg                         run_falling_reg;
  reg                         run_source_reg;
  reg                         run_background_reg;
  reg  [         K_WIDTH-1:0] run_k_reg;
  reg  [ `HL_GUARD_WIDTH-1:0] run_guard_reg;
  reg  [    SETTLE_WIDTH-1:0] run_settle_reg;
  reg  [     LIMIT_WIDTH-1:0] run_limit_reg;
  reg  [   CHANNEL_WIDTH-1:0] run_reference_reg;
  reg  [         M_WIDTH-1:0] run_m_reg;
  reg                         run_auto_load_reg;
  reg  [       LIMIT_WIDTH:0] timeout_at_reg;

  // Write the settings
  always @(posedge clk) begin
    if (!rst_n) begin
      config_reg <= `HL_CDT_CONFIG_RESET;
      settle_reg <= `HL_CDT_SETTLE_RESET;
      limit_reg <= {LIMIT_WIDTH{1'b0}};
      offset_config_reg <= `HL_CDT_OFFSET_CONFIG_RESET;
    end else if (write) begin
      case (register_offset)
        `HL_CDT_REG_CONFIG: config_reg <= ((config_reg & ~write_mask) | write_bits) & `HL_CDT_CONFIG_MASK;
        `HL_CDT_REG_SETTLE: settle_reg <= (settle_reg & ~write_mask[SETTLE_WIDTH-1:0]) | write_bits[SETTLE_WIDTH-1:0];
        `HL_CDT_REG_TIME_LIMIT: limit_reg <= (limit_reg & ~write_mask) | write_bits;
        `HL_CDT_REG_OFFSET_CONFIG:
        offset_config_reg <= ((offset_config_reg & ~write_mask) | write_bits) & `HL_CDT_OFFSET_CONFIG_MASK;
        default: begin
        end
      endcase
    end
  end

  // Clamp K and M to their ranges
  assign config_k = (config_reg[`HL_CDT_CONFIG_K_MSB:`HL_CDT_CONFIG_K_LSB] < `HL_CDT_K_MIN) ? `HL_CDT_K_MIN
                    : (config_reg[`HL_CDT_CONFIG_K_MSB:`HL_CDT_CONFIG_K_LSB] > `HL_CDT_K_MAX) ? `HL_CDT_K_MAX
                    : config_reg[`HL_CDT_CONFIG_K_MSB:`HL_CDT_CONFIG_K_LSB];
  assign config_m = (offset_config_reg[`HL_CDT_OFFSET_M_MSB:`HL_CDT_OFFSET_M_LSB] > `HL_CDT_M_MAX) ? `HL_CDT_M_MAX
                    : offset_config_reg[`HL_CDT_OFFSET_M_MSB:`HL_CDT_OFFSET_M_LSB];

  // Take the settings with a start command
  always @(posedge clk) begin
    if (!rst_n) begin
      run_falling_reg <= 1'b0;
      run_source_reg <= 1'b0;
      run_background_reg <= 1'b0;
      run_k_reg <= `HL_CDT_K_MIN;
      run_guard_reg <= `HL_GUARD_DEFAULT;
      run_settle_reg <= `HL_CDT_SETTLE_RESET;
      run_limit_reg <= {LIMIT_WIDTH{1'b0}};
      run_reference_reg <= {CHANNEL_WIDTH{1'b0}};
      run_m_reg <= {M_WIDTH{1'b0}};
      run_auto_load_reg <= 1'b0;
      timeout_at_reg <= {(LIMIT_WIDTH + 1) {1'b0}};
    end else if (take) begin
      run_falling_reg <= config_reg[`HL_CDT_CONFIG_FALLING];
      run_source_reg <= config_reg[`HL_CDT_CONFIG_SOURCE];
      run_background_reg <= config_reg[`HL_CDT_CONFIG_BACKGROUND];
      run_k_reg <= config_k;
      run_guard_reg <= config_reg[`HL_CDT_CONFIG_GUARD_MSB:`HL_CDT_CONFIG_GUARD_LSB];
      run_settle_reg <= settle_reg;
      run_limit_reg <= limit_reg;
      run_reference_reg <= offset_config_reg[`HL_CDT_OFFSET_REFERENCE_MSB:0];
      run_m_reg <= config_m;
      run_auto_load_reg <= offset_config_reg[`HL_CDT_OFFSET_AUTO_LOAD];
      timeout_at_reg <= {1'b0, limit_reg} + TIMEOUT_MARGIN;
    end
  end

  assign config_value = config_reg;
  assign settle_value = settle_reg;
  assign limit_value = limit_reg;
  assign offset_config_value = offset_config_reg;
  assign run_falling = run_falling_reg;
  assign run_source = run_source_reg;
  assign run_background = run_background_reg;
  assign run_k = run_k_reg;
  assign run_guard = run_guard_reg;
  assign run_settle = run_settle_reg;
  assign run_limit = run_limit_reg;
  assign run_reference = run_reference_reg;
  assign run_m = run_m_reg;
  assign run_auto_load = run_auto_load_reg;
  assign timeout_at = timeout_at_reg;

endmodule
