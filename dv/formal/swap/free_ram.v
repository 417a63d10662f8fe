// One-port RAM with free read data, for proofs

module fakeram7_128x64 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 6:0] addr_in,
    input      [63:0] wd_in,
    output reg [63:0] rd_out
);

  // Return any word on a read, so every table value is covered
  (* anyseq *) wire [63:0] free_data;

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= free_data;
    end
  end

endmodule
