// One-read one-write RAM wrapper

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

  // Arrays up to this size stay in flip-flops, larger ones use macros
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer MACRO_DEPTH = 128;
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_ADDR_WIDTH = 7;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam integer WIDE_ADDR_WIDTH = ADDR_WIDTH + MACRO_ADDR_WIDTH;
  localparam integer ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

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

    end else begin : g_macros

      wire [WIDE_ADDR_WIDTH-1:0] wr_addr_wide;
      wire [WIDE_ADDR_WIDTH-1:0] rd_addr_wide;
      wire [     ADDR_WIDTH-1:0] wr_row;
      wire [     ADDR_WIDTH-1:0] rd_row;
      wire [   PADDED_WIDTH-1:0] row_data     [0:ROWS-1];

      // Split addresses into row and macro word
      assign wr_addr_wide = {{MACRO_ADDR_WIDTH{1'b0}}, wr_addr};
      assign rd_addr_wide = {{MACRO_ADDR_WIDTH{1'b0}}, rd_addr};
      assign wr_row = wr_addr_wide[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign rd_row = rd_addr_wide[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row

        localparam [ADDR_WIDTH-1:0] ROW_INDEX = row;

        wire row_wr_en;
        wire row_rd_en;

        assign row_wr_en = wr_en && (wr_row == ROW_INDEX);
        assign row_rd_en = rd_en && (rd_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column

          localparam integer LOW = column * MACRO_WIDTH;
          localparam integer SLICE_WIDTH = (WIDTH - LOW < MACRO_WIDTH) ? WIDTH - LOW : MACRO_WIDTH;

          wire [MACRO_WIDTH-1:0] macro_wr_data;
          wire [MACRO_WIDTH-1:0] macro_wr_mask;

          // Pad the last column with masked-off zero bits
          if (SLICE_WIDTH == MACRO_WIDTH) begin : g_full
            assign macro_wr_data = wr_data[LOW+:MACRO_WIDTH];
            assign macro_wr_mask = wr_mask[LOW+:MACRO_WIDTH];
          end else begin : g_partial
            assign macro_wr_data = {{(MACRO_WIDTH - SLICE_WIDTH) {1'b0}}, wr_data[WIDTH-1:LOW]};
            assign macro_wr_mask = {{(MACRO_WIDTH - SLICE_WIDTH) {1'b0}}, wr_mask[WIDTH-1:LOW]};
          end

          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_addr_wide[MACRO_ADDR_WIDTH-1:0]),
              .waddr_in (wr_addr_wide[MACRO_ADDR_WIDTH-1:0]),
              .wdata_in (macro_wr_data),
              .wmask_in (macro_wr_mask),
              .rdata_out(row_data[row][LOW+:MACRO_WIDTH])
          );

        end
      end

      // Select the row of the last read, whose macros alone updated their output
      if (ROWS == 1) begin : g_one_row
        assign rd_data = row_data[0][WIDTH-1:0];
      end else begin : g_row_mux
        reg [ROW_WIDTH-1:0] rd_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_row[ROW_WIDTH-1:0];
          end
        end

        assign rd_data = row_data[rd_row_reg][WIDTH-1:0];
      end

    end
  endgenerate

endmodule
