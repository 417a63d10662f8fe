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

  // Write the masked bits as one word, so that a simulator keeps one
  // statement per write instead of one per bit
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register the read word, which holds while ren_in is low
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
