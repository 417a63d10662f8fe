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

  // Parts of a 64-bit sum: bits 21:0, 42:22 and 63:43
  localparam integer LOW_WIDTH = 22;
  localparam integer MIDDLE_WIDTH = 21;
  localparam integer HIGH_WIDTH = PREFIX_WIDTH - LOW_WIDTH - MIDDLE_WIDTH;
  localparam integer MIDDLE_LSB = LOW_WIDTH;
  localparam integer HIGH_LSB = LOW_WIDTH + MIDDLE_WIDTH;

  // Parts of the append sum, 11 bits each but the top one
  localparam integer SUM_PART = 11;
  localparam integer SUM_PARTS = (PREFIX_WIDTH + SUM_PART - 1) / SUM_PART;

  reg                      append_write_reg;
  reg  [ PREFIX_WIDTH-1:0] prefix_reg;

  // Append sum by parts, each part for either carry
  wire [ PREFIX_WIDTH-1:0] value_wide;
  wire [ PREFIX_WIDTH-1:0] part_sum;
  wire [ PREFIX_WIDTH-1:0] part_sum_carry;
  wire [    SUM_PARTS-2:0] part_carry;
  wire [    SUM_PARTS-2:0] part_propagate;
  reg  [ PREFIX_WIDTH-1:0] sum_reg;
  reg  [ PREFIX_WIDTH-1:0] sum_carry_reg;
  reg  [    SUM_PARTS-2:0] carry_reg;
  reg  [    SUM_PARTS-2:0] propagate_reg;
  wire [    SUM_PARTS-1:0] carry_in;
  wire [ PREFIX_WIDTH-1:0] sum;
  wire [ PREFIX_WIDTH-1:0] prefix_next;

  // Fetch pipeline, one state bit per clock
  reg  [        STEPS-1:0] step_reg;
  reg  [              3:0] select_reg;
  reg  [  INDEX_WIDTH-1:0] span;
  reg  [  INDEX_WIDTH-1:0] fetch_position_reg;
  reg  [  INDEX_WIDTH-1:0] address_two_reg;
  reg  [  INDEX_WIDTH-1:0] address_three_reg;
  reg  [ PREFIX_WIDTH-1:0] back_one_reg;
  reg  [ PREFIX_WIDTH-1:0] back_two_reg;
  reg  [ PREFIX_WIDTH-1:0] back_three_reg;

  // Fetch arithmetic by parts, each part a clock after the one below
  wire [    LOW_WIDTH:0]   inner_low;
  wire [ MIDDLE_WIDTH:0]   inner_middle;
  wire [    LOW_WIDTH:0]   outer_low;
  wire [ MIDDLE_WIDTH:0]   outer_middle;
  wire [    LOW_WIDTH:0]   inner_three_low;
  wire [ MIDDLE_WIDTH:0]   inner_three_middle;
  wire [    LOW_WIDTH:0]   difference_low;
  wire [ MIDDLE_WIDTH:0]   difference_middle;
  wire [    LOW_WIDTH:0]   negated_low;
  wire [ MIDDLE_WIDTH:0]   negated_middle;
  reg  [ PREFIX_WIDTH-1:0] outer_reg;
  reg  [ PREFIX_WIDTH-1:0] inner_reg;
  reg  [ PREFIX_WIDTH-1:0] inner_three_reg;
  reg  [ PREFIX_WIDTH-1:0] difference_reg;
  reg  [ PREFIX_WIDTH-1:0] negated_reg;
  reg  [ PREFIX_WIDTH-1:0] magnitude_reg;
  reg  [              1:0] inner_borrow_reg;
  reg  [              1:0] outer_borrow_reg;
  reg  [              1:0] inner_three_carry_reg;
  reg  [              1:0] difference_borrow_reg;
  reg  [              1:0] negated_borrow_reg;

  // RAM port, every pin driven from a register
  reg                      port_write_reg;
  reg                      port_read_reg;
  reg  [  INDEX_WIDTH-1:0] port_address_reg;
  wire                     write_enable;
  wire                     read_enable;
  wire                     ram_enable;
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
  // starts by storing X_0 = 0 at position 0, which the cleared sum gives.
  // The append clock adds the parts apart, each for either carry, and the
  // write clock finds the carries into the parts from each part's carry and
  // propagate and picks the parts, so that no long carry chain ends in a
  // register or at the macros. The prefix register takes the parts through
  // incrementers of its own, so that it does not hang on the write data,
  // which drives every macro.
  assign value_wide = {{(PREFIX_WIDTH - TE_WIDTH) {value[TE_WIDTH-1]}}, value};

  generate
    genvar part;
    for (part = 0; part < SUM_PARTS; part = part + 1) begin : g_sum_part
      localparam integer LSB = part * SUM_PART;
      localparam integer WIDTH = (PREFIX_WIDTH - LSB < SUM_PART) ? PREFIX_WIDTH - LSB : SUM_PART;

      // Add the part for a carry in of zero and of one
      if (part < SUM_PARTS - 1) begin : g_carrying

        wire [WIDTH:0] total;

        assign total = {1'b0, prefix_reg[LSB+:WIDTH]} + {1'b0, value_wide[LSB+:WIDTH]};
        assign part_sum[LSB+:WIDTH] = total[WIDTH-1:0];
        assign part_carry[part] = total[WIDTH];
        assign part_propagate[part] = &(prefix_reg[LSB+:WIDTH] ^ value_wide[LSB+:WIDTH]);

      end else begin : g_top

        assign part_sum[LSB+:WIDTH] = prefix_reg[LSB+:WIDTH] + value_wide[LSB+:WIDTH];

      end

      assign part_sum_carry[LSB+:WIDTH] = prefix_reg[LSB+:WIDTH] + value_wide[LSB+:WIDTH] +
                                          {{(WIDTH - 1) {1'b0}}, 1'b1};

      // Pass each carry to the part above
      if (part == 0) begin : g_first
        assign carry_in[part] = 1'b0;
      end else begin : g_next
        assign carry_in[part] = carry_reg[part-1] || (propagate_reg[part-1] && carry_in[part-1]);
      end

      // Pick the part, and count it up for the prefix
      assign sum[LSB+:WIDTH] = carry_in[part] ? sum_carry_reg[LSB+:WIDTH] : sum_reg[LSB+:WIDTH];
      assign prefix_next[LSB+:WIDTH] = sum_reg[LSB+:WIDTH] + {{(WIDTH - 1) {1'b0}}, carry_in[part]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_reg <= {PREFIX_WIDTH{1'b0}};
      carry_reg <= {(SUM_PARTS - 1) {1'b0}};
      propagate_reg <= {(SUM_PARTS - 1) {1'b0}};
    end else if (append) begin
      sum_reg <= part_sum;
      carry_reg <= part_carry;
      propagate_reg <= part_propagate;
    end
  end

  always @(posedge clk) begin
    if (append) begin
      sum_carry_reg <= part_sum_carry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      prefix_reg <= {PREFIX_WIDTH{1'b0}};
      append_write_reg <= 1'b0;
    end else begin
      append_write_reg <= append;
      if (append_write_reg) begin
        prefix_reg <= prefix_next;
      end
    end
  end

  // Step the fetch: first address, two more addresses and three reads, then
  // d and its magnitude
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
      address_two_reg <= fetch_position_reg - {span[INDEX_WIDTH-2:0], 1'b0};
      address_three_reg <= fetch_position_reg - span - {span[INDEX_WIDTH-2:0], 1'b0};
    end
  end

  // Load the port a clock ahead: the write after an append or a clear, the
  // reads in steps 1 to 3
  always @(posedge clk) begin
    if (!rst_n) begin
      port_write_reg <= 1'b0;
      port_read_reg <= 1'b0;
    end else begin
      port_write_reg <= append || clear;
      port_read_reg <= !clear && (step_reg[0] || step_reg[1] || step_reg[2]);
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      port_address_reg <= {INDEX_WIDTH{1'b0}};
    end else if (append) begin
      port_address_reg <= position;
    end else if (step_reg[0]) begin
      port_address_reg <= fetch_position_reg - span;
    end else if (step_reg[1]) begin
      port_address_reg <= address_two_reg;
    end else if (step_reg[2]) begin
      port_address_reg <= address_three_reg;
    end
  end

  assign write_enable = port_write_reg;
  assign read_enable = port_read_reg;
  assign ram_enable = write_enable || read_enable;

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
  end

  // Form d = (X3 - X0) - 3 (X2 - X1) and -d by parts. Each part ripples
  // through at most 22 bits.
  assign inner_low = {1'b0, back_one_reg[LOW_WIDTH-1:0]} - {1'b0, back_two_reg[LOW_WIDTH-1:0]};
  assign inner_middle = {1'b0, back_one_reg[HIGH_LSB-1:MIDDLE_LSB]} - {1'b0, back_two_reg[HIGH_LSB-1:MIDDLE_LSB]} -
                        {{MIDDLE_WIDTH{1'b0}}, inner_borrow_reg[0]};
  assign outer_low = {1'b0, prefix_reg[LOW_WIDTH-1:0]} - {1'b0, back_three_reg[LOW_WIDTH-1:0]};
  assign outer_middle = {1'b0, prefix_reg[HIGH_LSB-1:MIDDLE_LSB]} - {1'b0, back_three_reg[HIGH_LSB-1:MIDDLE_LSB]} -
                        {{MIDDLE_WIDTH{1'b0}}, outer_borrow_reg[0]};
  assign inner_three_low = {1'b0, inner_reg[LOW_WIDTH-1:0]} + {1'b0, inner_reg[LOW_WIDTH-2:0], 1'b0};
  assign inner_three_middle = {1'b0, inner_reg[HIGH_LSB-1:MIDDLE_LSB]} + {1'b0, inner_reg[HIGH_LSB-2:MIDDLE_LSB-1]} +
                              {{MIDDLE_WIDTH{1'b0}}, inner_three_carry_reg[0]};
  assign difference_low = {1'b0, outer_reg[LOW_WIDTH-1:0]} - {1'b0, inner_three_reg[LOW_WIDTH-1:0]};
  assign difference_middle = {1'b0, outer_reg[HIGH_LSB-1:MIDDLE_LSB]} - {1'b0, inner_three_reg[HIGH_LSB-1:MIDDLE_LSB]} -
                             {{MIDDLE_WIDTH{1'b0}}, difference_borrow_reg[0]};
  assign negated_low = {1'b0, inner_three_reg[LOW_WIDTH-1:0]} - {1'b0, outer_reg[LOW_WIDTH-1:0]};
  assign negated_middle = {1'b0, inner_three_reg[HIGH_LSB-1:MIDDLE_LSB]} - {1'b0, outer_reg[HIGH_LSB-1:MIDDLE_LSB]} -
                          {{MIDDLE_WIDTH{1'b0}}, negated_borrow_reg[0]};

  always @(posedge clk) begin
    if (step_reg[4]) begin
      inner_reg[LOW_WIDTH-1:0] <= inner_low[LOW_WIDTH-1:0];
      inner_borrow_reg[0] <= inner_low[LOW_WIDTH];
    end
    if (step_reg[5]) begin
      inner_reg[HIGH_LSB-1:MIDDLE_LSB] <= inner_middle[MIDDLE_WIDTH-1:0];
      inner_borrow_reg[1] <= inner_middle[MIDDLE_WIDTH];
      outer_reg[LOW_WIDTH-1:0] <= outer_low[LOW_WIDTH-1:0];
      outer_borrow_reg[0] <= outer_low[LOW_WIDTH];
      inner_three_reg[LOW_WIDTH-1:0] <= inner_three_low[LOW_WIDTH-1:0];
      inner_three_carry_reg[0] <= inner_three_low[LOW_WIDTH];
    end
    if (step_reg[6]) begin
      inner_reg[PREFIX_WIDTH-1:HIGH_LSB] <= back_one_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                            back_two_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                            {{(HIGH_WIDTH - 1) {1'b0}}, inner_borrow_reg[1]};
      outer_reg[HIGH_LSB-1:MIDDLE_LSB] <= outer_middle[MIDDLE_WIDTH-1:0];
      outer_borrow_reg[1] <= outer_middle[MIDDLE_WIDTH];
      inner_three_reg[HIGH_LSB-1:MIDDLE_LSB] <= inner_three_middle[MIDDLE_WIDTH-1:0];
      inner_three_carry_reg[1] <= inner_three_middle[MIDDLE_WIDTH];
      difference_reg[LOW_WIDTH-1:0] <= difference_low[LOW_WIDTH-1:0];
      difference_borrow_reg[0] <= difference_low[LOW_WIDTH];
      negated_reg[LOW_WIDTH-1:0] <= negated_low[LOW_WIDTH-1:0];
      negated_borrow_reg[0] <= negated_low[LOW_WIDTH];
    end
    if (step_reg[7]) begin
      outer_reg[PREFIX_WIDTH-1:HIGH_LSB] <= prefix_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                            back_three_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                            {{(HIGH_WIDTH - 1) {1'b0}}, outer_borrow_reg[1]};
      inner_three_reg[PREFIX_WIDTH-1:HIGH_LSB] <= inner_reg[PREFIX_WIDTH-1:HIGH_LSB] +
                                                  inner_reg[PREFIX_WIDTH-2:HIGH_LSB-1] +
                                                  {{(HIGH_WIDTH - 1) {1'b0}}, inner_three_carry_reg[1]};
      difference_reg[HIGH_LSB-1:MIDDLE_LSB] <= difference_middle[MIDDLE_WIDTH-1:0];
      difference_borrow_reg[1] <= difference_middle[MIDDLE_WIDTH];
      negated_reg[HIGH_LSB-1:MIDDLE_LSB] <= negated_middle[MIDDLE_WIDTH-1:0];
      negated_borrow_reg[1] <= negated_middle[MIDDLE_WIDTH];
    end
    if (step_reg[8]) begin
      difference_reg[PREFIX_WIDTH-1:HIGH_LSB] <= outer_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                                 inner_three_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                                 {{(HIGH_WIDTH - 1) {1'b0}}, difference_borrow_reg[1]};
      negated_reg[PREFIX_WIDTH-1:HIGH_LSB] <= inner_three_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                              outer_reg[PREFIX_WIDTH-1:HIGH_LSB] -
                                              {{(HIGH_WIDTH - 1) {1'b0}}, negated_borrow_reg[1]};
    end
  end

  // Take the magnitude with the done pulse. The square unit reads it a clock
  // later.
  always @(posedge clk) begin
    if (step_reg[9]) begin
      magnitude_reg <= difference_reg[PREFIX_WIDTH-1] ? negated_reg : difference_reg;
    end
  end

  hl_ram_1p #(
      .DEPTH(`HL_WND_RING_DEPTH),
      .WIDTH(PREFIX_WIDTH)
  ) u_ram (
      .clk    (clk),
      .enable (ram_enable),
      .write  (write_enable),
      .addr   (port_address_reg),
      .wr_data(sum),
      .rd_data(read_data)
  );

  assign fetch_done = step_reg[STEPS-1];
  assign magnitude = magnitude_reg;

endmodule
