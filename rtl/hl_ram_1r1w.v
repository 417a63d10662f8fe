// One-read one-write flip-flop array

module hl_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 16,
    parameter integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input                   clk,
    input                   wr_en,
    input  [ADDR_WIDTH-1:0] wr_addr,
    input  [     WIDTH-1:0] wr_data,
    input  [     WIDTH-1:0] wr_mask,
    input                   rd_en,
    input  [ADDR_WIDTH-1:0] rd_addr,
    output [     WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;
  integer bit_index;

  // Write under the bit mask
  always @(posedge clk) begin
    if (wr_en) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        if (wr_mask[bit_index]) begin
          memory[wr_addr][bit_index] <= wr_data[bit_index];
        end
      end
    end
  end

  // Read one clock late, old data on a colliding write
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= memory[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
