// Host table write port

`include "hl_defs.vh"

module hl_reg_table #(
    parameter integer CHANNELS = 16
) (
    input clk,
    input rst_n,

    // Captured write
    input                              write_execute,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] write_data,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0] write_strobe,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] write_bits,
    input                              write_table_select,
    input                              write_table_data,
    input                              write_window_data,
    input                              table_request,
    input                              table_writing,
    output                             table_target_valid,
    output                             table_taken,

    // Selection, read back by the host
    output [`HL_CHANNEL_WIDTH-1:0] table_channel,
    output [                  1:0] table_line,
    output [   `HL_CODE_WIDTH-1:0] table_code,

    // Table port
    output [       CHANNELS-1:0] table_write_valid,
    output [       CHANNELS-1:0] window_write_valid,
    input  [       CHANNELS-1:0] table_write_ready,
    output [`HL_TABLE_WIDTH-1:0] table_write_value,
    output [ `HL_CODE_WIDTH-1:0] window_write_window,
    output [`HL_GUARD_WIDTH-1:0] window_write_guard
);

  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer STROBE_WIDTH = DATA_WIDTH / 8;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer TABLE_SELECT_LINE_LSB = 4;
  localparam integer TABLE_SELECT_CODE_LSB = 8;
  localparam integer WINDOW_GUARD_LSB = 8;
  localparam [`HL_CODE_WIDTH-1:0] LAST_TABLE_CODE = `HL_CODES - 1;
  localparam [`HL_CODE_WIDTH-1:0] WINDOW_MAX = `HL_TAPS;
  localparam [CHANNEL_WIDTH:0] TABLE_CHANNEL_LIMIT = CHANNELS[CHANNEL_WIDTH:0];

  reg  [    CHANNEL_WIDTH-1:0] table_channel_reg;
  reg  [                  1:0] table_line_reg;
  reg  [   `HL_CODE_WIDTH-1:0] table_code_reg;
  reg  [  `HL_TABLE_WIDTH-1:0] table_value_reg;
  reg  [   `HL_CODE_WIDTH-1:0] window_reg;
  reg  [  `HL_GUARD_WIDTH-1:0] guard_reg;
  reg  [         CHANNELS-1:0] table_write_valid_reg;
  reg  [         CHANNELS-1:0] window_write_valid_reg;
  wire [         CHANNELS-1:0] table_channel_select;

  reg data_rst_n_reg;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Check the selection of an entry or window write
  assign table_target_valid = ({1'b0, table_channel_reg} < TABLE_CHANNEL_LIMIT) &&
                              (write_window_data || (table_code_reg <= LAST_TABLE_CODE));
  assign table_taken = |((table_write_valid_reg | window_write_valid_reg) & table_write_ready);

  // Select, and step the code after each entry
  always @(posedge clk) begin
    if (!rst_n) begin
      table_channel_reg <= {CHANNEL_WIDTH{1'b0}};
      table_line_reg <= 2'd0;
      table_code_reg <= {`HL_CODE_WIDTH{1'b0}};
    end else if (write_execute && write_table_select) begin
      if (write_strobe[0]) begin
        table_channel_reg <= write_data[CHANNEL_WIDTH-1:0];
        table_line_reg <= write_data[TABLE_SELECT_LINE_LSB+:2];
      end
      if (write_strobe[1]) begin
        table_code_reg <= write_data[TABLE_SELECT_CODE_LSB+:`HL_CODE_WIDTH];
      end
    end else if (table_writing && table_taken && (|table_write_valid_reg)) begin
      table_code_reg <= (table_code_reg == LAST_TABLE_CODE) ? {`HL_CODE_WIDTH{1'b0}} : table_code_reg + 1'b1;
    end
  end

  assign table_channel_select = {{(CHANNELS - 1) {1'b0}}, 1'b1} << table_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_write_valid_reg <= {CHANNELS{1'b0}};
      window_write_valid_reg <= {CHANNELS{1'b0}};
    end else if (table_request) begin
      table_write_valid_reg <= write_table_data ? table_channel_select : {CHANNELS{1'b0}};
      window_write_valid_reg <= write_window_data ? table_channel_select : {CHANNELS{1'b0}};
    end else if (table_taken) begin
      table_write_valid_reg <= {CHANNELS{1'b0}};
      window_write_valid_reg <= {CHANNELS{1'b0}};
    end
  end

  // Hold the entry or window pair while the channel takes it. A channel
  // reads them only with a write valid, which is low after reset.
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      table_value_reg <= {`HL_TABLE_WIDTH{1'b0}};
      window_reg <= WINDOW_MAX;
      guard_reg <= {`HL_GUARD_WIDTH{1'b0}};
    end else if (table_request) begin
      table_value_reg <= write_bits[`HL_TABLE_WIDTH-1:0];
      if (write_bits[`HL_CODE_WIDTH-1:0] == {`HL_CODE_WIDTH{1'b0}} ||
          write_bits[`HL_CODE_WIDTH-1:0] > WINDOW_MAX) begin
        window_reg <= WINDOW_MAX;
      end else begin
        window_reg <= write_bits[`HL_CODE_WIDTH-1:0];
      end
      guard_reg <= write_bits[WINDOW_GUARD_LSB+:`HL_GUARD_WIDTH];
    end
  end

  assign table_channel = table_channel_reg;
  assign table_line = table_line_reg;
  assign table_code = table_code_reg;
  assign table_write_valid = table_write_valid_reg;
  assign window_write_valid = window_write_valid_reg;
  assign table_write_value = table_value_reg;
  assign window_write_window = window_reg;
  assign window_write_guard = guard_reg;

  wire unused_write_bits = ^{write_data[DATA_WIDTH-1:TABLE_SELECT_CODE_LSB+`HL_CODE_WIDTH],
                             write_data[TABLE_SELECT_CODE_LSB-1:TABLE_SELECT_LINE_LSB+2],
                             write_strobe[STROBE_WIDTH-1:2], write_bits[DATA_WIDTH-1:`HL_TABLE_WIDTH]};

endmodule
