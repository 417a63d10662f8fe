// Unit register port

`include "hl_defs.vh"

module hl_reg_unit #(
    parameter integer HAS_HST = 1,
    parameter integer HAS_WND = 1
) (
    input clk,
    input rst_n,

    // Address decode of the write path
    input  [`HL_AXIL_ADDR_WIDTH-1:0] write_address,
    output                           write_hit,
    output                           write_built,

    // Address decode of the read path
    input  [`HL_AXIL_ADDR_WIDTH-1:0] read_address,
    output                           read_hit,
    output                           read_built,

    // Requests, held until done
    input                              write_request,
    input  [  `HL_AXIL_DATA_WIDTH-1:0] write_data,
    input  [`HL_AXIL_DATA_WIDTH/8-1:0] write_strobe,
    output                             write_done,
    output                             write_error,
    input                              read_request,
    output                             read_done,
    output [  `HL_AXIL_DATA_WIDTH-1:0] read_data,
    output                             read_error,

    // Unit register port
    output [                  `HL_UNITS-1:0] unit_request,
    output                                   unit_write,
    output [        `HL_AXIL_ADDR_WIDTH-1:0] unit_address,
    output [        `HL_AXIL_DATA_WIDTH-1:0] unit_write_data,
    output [      `HL_AXIL_DATA_WIDTH/8-1:0] unit_write_strobe,
    input  [                  `HL_UNITS-1:0] unit_done,
    input  [`HL_UNITS*`HL_AXIL_DATA_WIDTH-1:0] unit_read_data,
    input  [                  `HL_UNITS-1:0] unit_error
);

  localparam integer ADDR_WIDTH = `HL_AXIL_ADDR_WIDTH;
  localparam integer DATA_WIDTH = `HL_AXIL_DATA_WIDTH;
  localparam integer STROBE_WIDTH = DATA_WIDTH / 8;
  localparam integer UNITS = `HL_UNITS;

  localparam [ADDR_WIDTH-1:0] CDT_BASE = `HL_REG_CDT_BASE;
  localparam [ADDR_WIDTH-1:0] MSR_BASE = `HL_REG_MSR_BASE;
  localparam [ADDR_WIDTH-1:0] HST_BASE = `HL_REG_HST_BASE;
  localparam [ADDR_WIDTH-1:0] WND_BASE = `HL_REG_WND_BASE;
  localparam [ADDR_WIDTH-1:0] BIN_BASE = `HL_REG_BIN_BASE;
  localparam integer SPAN_MIN = `HL_REG_CDT_SPAN;

  localparam [UNITS-1:0] BUILT = ({{(UNITS - 1) {1'b0}}, 1'b1} << `HL_UNIT_CDT) |
                                 ({{(UNITS - 1) {1'b0}}, 1'b1} << `HL_UNIT_MSR) |
                                 ({{(UNITS - 1) {1'b0}}, HAS_HST != 0} << `HL_UNIT_HST) |
                                 ({{(UNITS - 1) {1'b0}}, HAS_WND != 0} << `HL_UNIT_WND);

  reg                     busy_reg;
  reg                     request_reg;
  reg                     write_reg;
  reg  [       UNITS-1:0] select_reg;
  reg  [  ADDR_WIDTH-1:0] address_reg;
  reg  [  DATA_WIDTH-1:0] data_reg;
  reg  [STROBE_WIDTH-1:0] strobe_reg;
  reg  [  DATA_WIDTH-1:0] answer_data;
  reg                     answer_error;

  wire [       UNITS-1:0] write_select;
  wire [       UNITS-1:0] read_select;
  wire                    start_write;
  wire                    start_read;
  wire                    answered;

  integer unit;

  // Select the unit whose range holds an address, from the bits above the smallest range
  function automatic [UNITS-1:0] unit_of;
    input [ADDR_WIDTH-1:SPAN_MIN] address;
    begin
      unit_of = {UNITS{1'b0}};
      unit_of[`HL_UNIT_CDT] = (address[ADDR_WIDTH-1:`HL_REG_CDT_SPAN] ==
                               CDT_BASE[ADDR_WIDTH-1:`HL_REG_CDT_SPAN]);
      unit_of[`HL_UNIT_MSR] = (address[ADDR_WIDTH-1:`HL_REG_MSR_SPAN] ==
                               MSR_BASE[ADDR_WIDTH-1:`HL_REG_MSR_SPAN]);
      unit_of[`HL_UNIT_HST] = (address[ADDR_WIDTH-1:`HL_REG_HST_SPAN] ==
                               HST_BASE[ADDR_WIDTH-1:`HL_REG_HST_SPAN]) ||
                              (address[ADDR_WIDTH-1:`HL_REG_BIN_SPAN] ==
                               BIN_BASE[ADDR_WIDTH-1:`HL_REG_BIN_SPAN]);
      unit_of[`HL_UNIT_WND] = (address[ADDR_WIDTH-1:`HL_REG_WND_SPAN] ==
                               WND_BASE[ADDR_WIDTH-1:`HL_REG_WND_SPAN]);
    end
  endfunction

  // Decode both paths
  assign write_select = unit_of(write_address[ADDR_WIDTH-1:SPAN_MIN]);
  assign read_select = unit_of(read_address[ADDR_WIDTH-1:SPAN_MIN]);
  assign write_hit = |write_select;
  assign write_built = |(write_select & BUILT);
  assign read_hit = |read_select;
  assign read_built = |(read_select & BUILT);

  // Take one request at a time, the write first
  assign start_write = ~busy_reg & write_request;
  assign start_read = ~busy_reg & ~write_request & read_request;
  assign answered = busy_reg & ~request_reg & (|(unit_done & select_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      request_reg <= 1'b0;
      write_reg <= 1'b0;
      select_reg <= {UNITS{1'b0}};
    end else begin
      request_reg <= start_write | start_read;
      if (start_write) begin
        busy_reg <= 1'b1;
        write_reg <= 1'b1;
        select_reg <= write_select & BUILT;
      end else if (start_read) begin
        busy_reg <= 1'b1;
        write_reg <= 1'b0;
        select_reg <= read_select & BUILT;
      end else if (answered) begin
        busy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_write) begin
      address_reg <= {write_address[ADDR_WIDTH-1:2], 2'b00};
      data_reg <= write_data;
      strobe_reg <= write_strobe;
    end else if (start_read) begin
      address_reg <= {read_address[ADDR_WIDTH-1:2], 2'b00};
      data_reg <= {DATA_WIDTH{1'b0}};
      strobe_reg <= {STROBE_WIDTH{1'b0}};
    end
  end

  // Pick the answer of the selected unit
  always @* begin
    answer_data = {DATA_WIDTH{1'b0}};
    answer_error = 1'b0;
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      if (select_reg[unit]) begin
        answer_data = unit_read_data[unit*DATA_WIDTH+:DATA_WIDTH];
        answer_error = unit_error[unit];
      end
    end
  end

  assign write_done = answered & write_reg;
  assign write_error = answer_error;
  assign read_done = answered & ~write_reg;
  assign read_data = answer_data;
  assign read_error = answer_error;

  assign unit_request = request_reg ? select_reg : {UNITS{1'b0}};
  assign unit_write = write_reg;
  assign unit_address = address_reg;
  assign unit_write_data = data_reg;
  assign unit_write_strobe = strobe_reg;

  wire unused_address_bits = ^{write_address[1:0], read_address[1:0]};

endmodule
