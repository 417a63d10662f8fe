// Register file with free read data, for proofs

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

  // Return any word on a read, so every table value is covered
  (* anyseq *) wire [63:0] free_data;

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= free_data;
    end
  end

endmodule
