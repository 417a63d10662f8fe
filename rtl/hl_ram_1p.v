// One-port RAM wrapper

module hl_ram_1p #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 16,
    parameter integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input                   clk,
    input                   enable,
    input                   write,
    input  [ADDR_WIDTH-1:0] addr,
    input  [     WIDTH-1:0] wr_data,
    output [     WIDTH-1:0] rd_data
);

  // Arrays up to this size stay in flip-flops, larger ones use macros
  localparam integer FLOP_MAX_BITS = 4096;

  // Macro shapes
  localparam integer SHAPE_256X256 = 0;
  localparam integer SHAPE_64X256 = 1;
  localparam integer SHAPE_128X64 = 2;
  localparam integer SHAPE_256X32 = 3;
  localparam integer SHAPE_2048X39 = 4;

  // Pick the shape by width, then by depth. Deep arrays take the 2,048-word
  // part, so that their address and enable reach few macros.
  localparam integer SHAPE = (WIDTH > 64) ? ((DEPTH <= 64) ? SHAPE_64X256 : SHAPE_256X256) :
                             (DEPTH > 256) ? SHAPE_2048X39 :
                             (WIDTH > 32) ? SHAPE_128X64 : SHAPE_256X32;
  localparam integer MACRO_DEPTH = (SHAPE == SHAPE_256X256) ? 256 :
                                   (SHAPE == SHAPE_64X256) ? 64 :
                                   (SHAPE == SHAPE_128X64) ? 128 :
                                   (SHAPE == SHAPE_256X32) ? 256 : 2048;
  localparam integer MACRO_WIDTH = (SHAPE == SHAPE_256X256 || SHAPE == SHAPE_64X256) ? 256 :
                                   (SHAPE == SHAPE_128X64) ? 64 :
                                   (SHAPE == SHAPE_256X32) ? 32 : 39;
  localparam integer MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam integer WIDE_ADDR_WIDTH = ADDR_WIDTH + MACRO_ADDR_WIDTH;
  localparam integer ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write or read, one per clock
      always @(posedge clk) begin
        if (enable && write) begin
          memory[addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (enable && !write) begin
          rd_data_reg <= memory[addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      wire [WIDE_ADDR_WIDTH-1:0] addr_wide;
      wire [     ADDR_WIDTH-1:0] row_select;
      wire [   PADDED_WIDTH-1:0] padded_data;
      wire [   PADDED_WIDTH-1:0] row_data     [0:ROWS-1];

      // Split the address into row and macro word
      assign addr_wide = {{MACRO_ADDR_WIDTH{1'b0}}, addr};
      assign row_select = addr_wide[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign padded_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row

        localparam [ADDR_WIDTH-1:0] ROW_INDEX = row;

        wire row_enable;

        assign row_enable = enable && (row_select == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column

          localparam integer LOW = column * MACRO_WIDTH;

          wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
          wire [     MACRO_WIDTH-1:0] macro_wr_data;
          wire [     MACRO_WIDTH-1:0] macro_rd_data;

          assign macro_addr = addr_wide[MACRO_ADDR_WIDTH-1:0];
          assign macro_wr_data = padded_data[LOW+:MACRO_WIDTH];
          assign row_data[row][LOW+:MACRO_WIDTH] = macro_rd_data;

          if (SHAPE == SHAPE_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wr_data),
                .rd_out (macro_rd_data)
            );
          end else if (SHAPE == SHAPE_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wr_data),
                .rd_out (macro_rd_data)
            );
          end else if (SHAPE == SHAPE_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wr_data),
                .rd_out (macro_rd_data)
            );
          end else if (SHAPE == SHAPE_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wr_data),
                .rd_out (macro_rd_data)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (write),
                .addr_in(macro_addr),
                .wd_in  (macro_wr_data),
                .rd_out (macro_rd_data)
            );
          end

        end
      end

      // Select the row of the last read, whose macros alone updated their output
      if (ROWS == 1) begin : g_one_row
        assign rd_data = row_data[0][WIDTH-1:0];
      end else begin : g_row_mux
        reg [ROW_WIDTH-1:0] rd_row_reg;

        always @(posedge clk) begin
          if (enable && !write) begin
            rd_row_reg <= row_select[ROW_WIDTH-1:0];
          end
        end

        assign rd_data = row_data[rd_row_reg][WIDTH-1:0];
      end

    end
  endgenerate

endmodule
