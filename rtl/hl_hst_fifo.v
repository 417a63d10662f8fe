// Shift buffer with the first two entries in view

module hl_hst_fifo #(
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 59
) (
    input              clk,
    input              rst_n,
    input              flush,
    input              push,
    input  [WIDTH-1:0] push_data,
    input              pop,
    output             head_valid,
    output [WIDTH-1:0] head_data,
    output             next_valid,
    output [WIDTH-1:0] next_data,
    output             full,
    output             drop,
    output             empty
);

  reg  [DEPTH-1:0] valid_reg;
  reg  [WIDTH-1:0] entry_reg [0:DEPTH-1];
  wire             take;
  wire             shift;
  integer          index;

  // Pop shifts every entry down by one, and a push fills the first free place
  // after the shift. A push into a full buffer is refused unless the same
  // clock pops.
  assign shift = pop && valid_reg[0];
  assign take  = push && (!valid_reg[DEPTH-1] || shift);
  assign drop  = push && !take;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        if (shift) begin
          if (index == DEPTH - 1) begin
            valid_reg[index] <= take && valid_reg[index];
          end else begin
            valid_reg[index] <= valid_reg[index+1] || (take && valid_reg[index]);
          end
        end else begin
          if (index == 0) begin
            valid_reg[index] <= valid_reg[index] || take;
          end else begin
            valid_reg[index] <= valid_reg[index] || (take && valid_reg[index-1]);
          end
        end
      end
    end
  end

  // Move the data without reset
  always @(posedge clk) begin
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (shift) begin
        if (index == DEPTH - 1) begin
          if (take && valid_reg[index]) begin
            entry_reg[index] <= push_data;
          end
        end else if (take && valid_reg[index] && !valid_reg[index+1]) begin
          entry_reg[index] <= push_data;
        end else if (valid_reg[index+1]) begin
          entry_reg[index] <= entry_reg[index+1];
        end
      end else begin
        if (index == 0) begin
          if (take && !valid_reg[index]) begin
            entry_reg[index] <= push_data;
          end
        end else if (take && valid_reg[index-1] && !valid_reg[index]) begin
          entry_reg[index] <= push_data;
        end
      end
    end
  end

  assign head_valid = valid_reg[0];
  assign head_data  = entry_reg[0];
  assign next_valid = valid_reg[1];
  assign next_data  = entry_reg[1];
  assign full       = valid_reg[DEPTH-1];
  assign empty      = !valid_reg[0];

endmodule
