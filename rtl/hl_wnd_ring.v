// Wander prefix ring

`include "hl_wnd_defs.vh"

module hl_wnd_ring (
    input                                clk,
    input                                rst_n,
    input                                clear,
    input                                append,
    input  [      `HL_WND_TE_WIDTH-1:0]  value,
    input  [   `HL_WND_INDEX_WIDTH-1:0]  position,
    input                                fetch,
    input  [                      3:0]   select,
    output                               fetch_done,
    output [  `HL_WND_PREFIX_WIDTH-1:0]  magnitude
);

  localparam integer TE_WIDTH = `HL_WND_TE_WIDTH;
  localparam integer PREFIX_WIDTH = `HL_WND_PREFIX_WIDTH;
  localparam integer INDEX_WIDTH = `HL_WND_INDEX_WIDTH;
  localparam integer STEPS = 10;

  reg                      clear_write_reg;
  reg                      append_write_reg;
  reg  [  INDEX_WIDTH-1:0] append_position_reg;
  reg  [  INDEX_WIDTH-1:0] fetch_position_reg;
  reg  [ PREFIX_WIDTH-1:0] prefix_reg;

  // Fetch pipeline, one state bit per clock
  reg  [        STEPS-1:0] step_reg;
  reg  [              3:0] select_reg;
  reg  [  INDEX_WIDTH-1:0] span;
  reg  [  INDEX_WIDTH-1:0] address_one_reg;
  reg  [  INDEX_WIDTH-1:0] address_two_reg;
  reg  [  INDEX_WIDTH-1:0] address_three_reg;
  reg  [ PREFIX_WIDTH-1:0] back_one_reg;
  reg  [ PREFIX_WIDTH-1:0] back_two_reg;
  reg  [ PREFIX_WIDTH-1:0] back_three_reg;
  reg  [ PREFIX_WIDTH-1:0] outer_reg;
  reg  [ PREFIX_WIDTH-1:0] inner_reg;
  reg  [ PREFIX_WIDTH-1:0] inner_three_reg;
  reg  [ PREFIX_WIDTH-1:0] difference_reg;
  reg  [ PREFIX_WIDTH-1:0] magnitude_reg;

  // RAM port
  reg                      write_enable;
  reg  [  INDEX_WIDTH-1:0] write_address;
  reg  [ PREFIX_WIDTH-1:0] write_data;
  reg                      read_enable;
  reg  [  INDEX_WIDTH-1:0] read_address;
  wire [ PREFIX_WIDTH-1:0] read_data;

  // Span n of each selection
  always @(*) begin
    case (select_reg)
      4'd0: span = 12'd1;
      4'd1: span = 12'd2;
      4'd2: span = 12'd5;
      4'd3: span = 12'd10;
      4'd4: span = 12'd20;
      4'd5: span = 12'd50;
      4'd6: span = 12'd100;
      4'd7: span = 12'd200;
      4'd8: span = 12'd500;
      default: span = 12'd1000;
    endcase
  end

  // Add each TE to the running prefix sum and store it a clock later. A run
  // starts by storing X_0 = 0 at position 0.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prefix_reg <= {PREFIX_WIDTH{1'b0}};
      append_write_reg <= 1'b0;
      clear_write_reg <= rst_n;
    end else begin
      clear_write_reg <= 1'b0;
      append_write_reg <= append;
      if (append) begin
        prefix_reg <= prefix_reg + {{(PREFIX_WIDTH - TE_WIDTH) {value[TE_WIDTH-1]}}, value};
      end
    end
  end

  always @(posedge clk) begin
    if (append) begin
      append_position_reg <= position;
    end
  end

  always @(*) begin
    write_enable = append_write_reg || clear_write_reg;
    write_address = clear_write_reg ? {INDEX_WIDTH{1'b0}} : append_position_reg;
    write_data = clear_write_reg ? {PREFIX_WIDTH{1'b0}} : prefix_reg;
  end

  // Step the fetch: addresses, three reads, then d and its magnitude
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_reg <= {STEPS{1'b0}};
    end else begin
      step_reg <= {step_reg[STEPS-2:0], fetch};
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      select_reg <= select;
      fetch_position_reg <= position;
    end
  end

  always @(posedge clk) begin
    if (step_reg[0]) begin
      address_one_reg <= fetch_position_reg - span;
      address_two_reg <= fetch_position_reg - {span[INDEX_WIDTH-2:0], 1'b0};
      address_three_reg <= fetch_position_reg - span - {span[INDEX_WIDTH-2:0], 1'b0};
    end
  end

  always @(*) begin
    read_enable = step_reg[1] || step_reg[2] || step_reg[3];
    if (step_reg[1]) begin
      read_address = address_one_reg;
    end else if (step_reg[2]) begin
      read_address = address_two_reg;
    end else begin
      read_address = address_three_reg;
    end
  end

  always @(posedge clk) begin
    if (step_reg[2]) begin
      back_one_reg <= read_data;
    end
    if (step_reg[3]) begin
      back_two_reg <= read_data;
    end
    if (step_reg[4]) begin
      back_three_reg <= read_data;
    end
    if (step_reg[5]) begin
      outer_reg <= prefix_reg - back_three_reg;
      inner_reg <= back_one_reg - back_two_reg;
    end
    if (step_reg[6]) begin
      inner_three_reg <= inner_reg + {inner_reg[PREFIX_WIDTH-2:0], 1'b0};
    end
    if (step_reg[7]) begin
      difference_reg <= outer_reg - inner_three_reg;
    end
    if (step_reg[8]) begin
      magnitude_reg <= difference_reg[PREFIX_WIDTH-1] ? {PREFIX_WIDTH{1'b0}} - difference_reg :
                                                        difference_reg;
    end
  end

  hl_ram_1r1w #(
      .DEPTH(`HL_WND_RING_DEPTH),
      .WIDTH(PREFIX_WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_address),
      .wr_data(write_data),
      .wr_mask({PREFIX_WIDTH{1'b1}}),
      .rd_en  (read_enable),
      .rd_addr(read_address),
      .rd_data(read_data)
  );

  assign fetch_done = step_reg[STEPS-1];
  assign magnitude = magnitude_reg;

endmodule
