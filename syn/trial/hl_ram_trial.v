// Layout trial of one memory macro

module hl_ram_trial #(
    parameter integer KIND = 0
) (
    input        clk,
    input        rst_n,
    input        write_request,
    input        read_request,
    input  [7:0] address,
    input  [7:0] data_in,
    output [7:0] data_out
);

  // Macro kinds
  localparam integer KIND_REGFILE_128X64 = 0;
  localparam integer KIND_RAM_256X256 = 1;
  localparam integer KIND_RAM_256X32 = 2;
  localparam integer KIND_RAM_128X64 = 3;
  localparam integer KIND_RAM_2048X39 = 4;

  localparam integer WIDTH = (KIND == KIND_RAM_256X256) ? 256 :
                             (KIND == KIND_RAM_256X32) ? 32 :
                             (KIND == KIND_RAM_2048X39) ? 39 : 64;
  localparam integer ADDR_WIDTH = (KIND == KIND_RAM_2048X39) ? 11 :
                                  (KIND == KIND_REGFILE_128X64 || KIND == KIND_RAM_128X64) ? 7 : 8;
  localparam integer DATA_STEP = 8;
  localparam integer SHIFT_WIDTH = WIDTH + DATA_STEP;

  reg                  write_request_reg;
  reg                  read_request_reg;
  reg [ADDR_WIDTH-1:0] write_address_reg;
  reg [ADDR_WIDTH-1:0] read_address_reg;
  reg [     WIDTH-1:0] write_data_reg;
  reg [     WIDTH-1:0] write_mask_reg;
  reg [     WIDTH-1:0] read_data_reg;
  reg [           7:0] data_out_reg;

  wire [SHIFT_WIDTH-1:0] write_data_shift;
  wire [SHIFT_WIDTH-1:0] write_mask_shift;
  wire [      WIDTH-1:0] macro_read_data;
  wire [            7:0] read_fold;

  // Register the requests and addresses
  always @(posedge clk) begin
    if (!rst_n) begin
      write_request_reg <= 1'b0;
      read_request_reg  <= 1'b0;
      write_address_reg <= {ADDR_WIDTH{1'b0}};
      read_address_reg  <= {ADDR_WIDTH{1'b0}};
    end else begin
      write_request_reg <= write_request;
      read_request_reg  <= read_request;
      write_address_reg <= {read_address_reg, address};
      read_address_reg  <= {address, write_address_reg};
    end
  end

  // Shift the write data and mask in a byte at a time
  assign write_data_shift = {write_data_reg, data_in};
  assign write_mask_shift = {write_mask_reg, ~data_in};

  always @(posedge clk) begin
    write_data_reg <= write_data_shift[WIDTH-1:0];
    write_mask_reg <= write_mask_shift[WIDTH-1:0];
  end

  // Fold the read word into the output byte
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin : g_fold
      wire [WIDTH-1:0] lane_bits;
      assign lane_bits = read_data_reg >> bit_index;
      assign read_fold[bit_index] = ^(lane_bits & {(WIDTH / 8 + 1) {8'h01}});
    end
  endgenerate

  always @(posedge clk) begin
    read_data_reg <= macro_read_data;
    data_out_reg  <= read_fold;
  end

  assign data_out = data_out_reg;

  // Macro under trial
  generate
    if (KIND == KIND_REGFILE_128X64) begin : g_regfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_request_reg),
          .wen_in   (write_request_reg),
          .raddr_in (read_address_reg),
          .waddr_in (write_address_reg),
          .wdata_in (write_data_reg),
          .wmask_in (write_mask_reg),
          .rdata_out(macro_read_data)
      );
    end else if (KIND == KIND_RAM_256X256) begin : g_ram_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (read_request_reg | write_request_reg),
          .we_in  (write_request_reg),
          .addr_in(write_request_reg ? write_address_reg : read_address_reg),
          .wd_in  (write_data_reg),
          .rd_out (macro_read_data)
      );
    end else if (KIND == KIND_RAM_256X32) begin : g_ram_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (read_request_reg | write_request_reg),
          .we_in  (write_request_reg),
          .addr_in(write_request_reg ? write_address_reg : read_address_reg),
          .wd_in  (write_data_reg),
          .rd_out (macro_read_data)
      );
    end else if (KIND == KIND_RAM_128X64) begin : g_ram_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (read_request_reg | write_request_reg),
          .we_in  (write_request_reg),
          .addr_in(write_request_reg ? write_address_reg : read_address_reg),
          .wd_in  (write_data_reg),
          .rd_out (macro_read_data)
      );
    end else begin : g_ram_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (read_request_reg | write_request_reg),
          .we_in  (write_request_reg),
          .addr_in(write_request_reg ? write_address_reg : read_address_reg),
          .wd_in  (write_data_reg),
          .rd_out (macro_read_data)
      );
    end
  endgenerate

endmodule
