// Calibration histogram of one line

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_histogram (
    input                               clk,
    input                               rst_n,
    input                               hit_valid,
    input  [`HL_CDT_BIN_ADDR_WIDTH-1:0] hit_code,
    input                               walk_read,
    input  [`HL_CDT_BIN_ADDR_WIDTH-1:0] walk_code,
    input                               clear_write,
    input  [`HL_CDT_BIN_ADDR_WIDTH-1:0] clear_code,
    output [     `HL_CDT_BIN_WIDTH-1:0] walk_data,
    output                              busy
);

  localparam integer BIN_WIDTH = `HL_CDT_BIN_WIDTH;
  localparam integer ADDR_WIDTH = `HL_CDT_BIN_ADDR_WIDTH;
  localparam [BIN_WIDTH-1:0] BIN_ONE = 1;

  reg                   read_valid_reg;
  reg  [ADDR_WIDTH-1:0] read_code_reg;
  reg                   write_valid_reg;
  reg  [ADDR_WIDTH-1:0] write_code_reg;
  reg  [ BIN_WIDTH-1:0] write_value_reg;
  reg                   written_valid_reg;
  reg  [ADDR_WIDTH-1:0] written_code_reg;
  reg  [ BIN_WIDTH-1:0] written_value_reg;
  wire [ BIN_WIDTH-1:0] read_data;
  reg  [ BIN_WIDTH-1:0] bin_value;

  wire                  ram_write;
  wire [ADDR_WIDTH-1:0] ram_write_code;
  wire [ BIN_WIDTH-1:0] ram_write_data;
  wire                  ram_read;
  wire [ADDR_WIDTH-1:0] ram_read_code;

  // Read the bin of a hit, or of the walk
  assign ram_read = hit_valid || walk_read;
  assign ram_read_code = hit_valid ? hit_code : walk_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= hit_valid;
    end
  end

  always @(posedge clk) begin
    read_code_reg <= hit_code;
  end

  // Take the newest value of the bin. The write in this clock and the one
  // before it are not yet in the read data, because the RAM returns old data
  // on a collision.
  always @* begin
    if (write_valid_reg && (write_code_reg == read_code_reg)) begin
      bin_value = write_value_reg;
    end else if (written_valid_reg && (written_code_reg == read_code_reg)) begin
      bin_value = written_value_reg;
    end else begin
      bin_value = read_data;
    end
  end

  // Increment and write back
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg   <= 1'b0;
      written_valid_reg <= 1'b0;
    end else begin
      write_valid_reg   <= read_valid_reg;
      written_valid_reg <= write_valid_reg;
    end
  end

  always @(posedge clk) begin
    write_code_reg    <= read_code_reg;
    write_value_reg   <= bin_value + BIN_ONE;
    written_code_reg  <= write_code_reg;
    written_value_reg <= write_value_reg;
  end

  // Clear bins behind the walk and during a clear pass
  assign ram_write = write_valid_reg || clear_write;
  assign ram_write_code = write_valid_reg ? write_code_reg : clear_code;
  assign ram_write_data = write_valid_reg ? write_value_reg : {BIN_WIDTH{1'b0}};

  // The walk reads a bin and clears it in the same clock, which the two
  // copies take as a read of one copy and a write of the other
  hl_ram_count #(
      .BINS     (`HL_CODES),
      .WIDTH    (BIN_WIDTH),
      .LOOKAHEAD(0)
  ) u_bins (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_bin  (ram_read_code),
      .read_enable (ram_read),
      .read_both   (1'b0),
      .read_bin    (ram_read_code),
      .write_enable(ram_write),
      .write_bin   (ram_write_code),
      .write_data  (ram_write_data),
      .clear_enable(1'b0),
      .clear_pair  ({(ADDR_WIDTH - 1) {1'b0}}),
      .rd_data     (read_data)
  );

  assign walk_data = read_data;
  assign busy = read_valid_reg || write_valid_reg;

endmodule
