// Measurement role buffer

`include "hl_msr_defs.vh"

module hl_msr_buffer #(
    parameter integer WIDTH = 22
) (
    input              clk,
    input              rst_n,
    input              push,
    input  [WIDTH-1:0] push_data,
    output             full,
    output             empty,
    output             head_valid,
    output [WIDTH-1:0] head_data,
    input              pop
);

  localparam integer DEPTH_LOG2 = `HL_MSR_BUFFER_DEPTH_LOG2;
  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam [DEPTH_LOG2-1:0] POINTER_ONE = 1;
  localparam [DEPTH_LOG2:0] LEVEL_ONE = 1;
  localparam [DEPTH_LOG2:0] LEVEL_FULL = {1'b1, {DEPTH_LOG2{1'b0}}};

  reg  [     WIDTH-1:0] entry_reg      [0:DEPTH-1];
  reg  [DEPTH_LOG2-1:0] write_pointer_reg;
  reg  [DEPTH_LOG2-1:0] read_pointer_reg;
  reg  [  DEPTH_LOG2:0] level_reg;
  reg                   head_valid_reg;
  reg  [     WIDTH-1:0] head_reg;

  wire                  write_entry;
  wire                  load_head;
  wire                  stored;

  assign full = (level_reg == LEVEL_FULL);
  assign stored = (level_reg != {(DEPTH_LOG2 + 1) {1'b0}});
  assign write_entry = push && !full;
  assign load_head = stored && (!head_valid_reg || pop);

  // Store the entries
  always @(posedge clk) begin
    if (write_entry) begin
      entry_reg[write_pointer_reg] <= push_data;
    end
  end

  // Move the pointers and the level
  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {DEPTH_LOG2{1'b0}};
      read_pointer_reg <= {DEPTH_LOG2{1'b0}};
      level_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (write_entry) begin
        write_pointer_reg <= write_pointer_reg + POINTER_ONE;
      end
      if (load_head) begin
        read_pointer_reg <= read_pointer_reg + POINTER_ONE;
      end
      if (write_entry && !load_head) begin
        level_reg <= level_reg + LEVEL_ONE;
      end else if (!write_entry && load_head) begin
        level_reg <= level_reg - LEVEL_ONE;
      end
    end
  end

  // Keep the oldest entry in a register for the order decision
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      head_reg <= {WIDTH{1'b0}};
    end else if (load_head) begin
      head_valid_reg <= 1'b1;
      head_reg <= entry_reg[read_pointer_reg];
    end else if (pop) begin
      head_valid_reg <= 1'b0;
    end
  end

  assign empty = !stored && !head_valid_reg;
  assign head_valid = head_valid_reg;
  assign head_data = head_reg;

endmodule
