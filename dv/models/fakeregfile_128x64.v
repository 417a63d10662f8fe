// Simulation model of the fakeregfile_128x64 register file

module fakeregfile_128x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input             wen_in,
    input      [ 6:0] raddr_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  reg [63:0] memory[0:127];
  integer bit_index;

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) begin
          memory[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  // Register the read word, which holds while ren_in is low
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
