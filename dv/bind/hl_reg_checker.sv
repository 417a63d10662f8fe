// Register block handshake checker

module hl_reg_checker #(
  parameter int CHANNELS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic                s_axil_awvalid,
  input logic                s_axil_awready,
  input logic [19:0]         s_axil_awaddr,
  input logic                s_axil_wvalid,
  input logic                s_axil_wready,
  input logic [31:0]         s_axil_wdata,
  input logic [3:0]          s_axil_wstrb,
  input logic                s_axil_bvalid,
  input logic                s_axil_bready,
  input logic [1:0]          s_axil_bresp,
  input logic                s_axil_arvalid,
  input logic                s_axil_arready,
  input logic [19:0]         s_axil_araddr,
  input logic                s_axil_rvalid,
  input logic                s_axil_rready,
  input logic [31:0]         s_axil_rdata,
  input logic [1:0]          s_axil_rresp,
  input logic                apply_token,
  input logic                flush,
  input logic                load_valid,
  input logic                table_reset,
  input logic                dma_soft_reset,
  input logic [CHANNELS-1:0] table_write_valid,
  input logic [CHANNELS-1:0] window_write_valid,
  input logic [CHANNELS-1:0] table_write_ready,
  input logic [1:0]          table_write_line,
  input logic [7:0]          table_write_code,
  input logic [12:0]         table_write_value,
  input logic [7:0]          window_write_window,
  input logic [4:0]          window_write_guard
);

  // Track accepted requests against responses
  logic address_taken;
  logic data_taken;
  logic read_taken;
  logic past_reset = 1'b0;
  int failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("hl_reg_checker: %s failed", name);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_taken <= 1'b0;
      data_taken <= 1'b0;
      read_taken <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        address_taken <= 1'b0;
        data_taken <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) address_taken <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) data_taken <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        read_taken <= 1'b0;
      end else if (s_axil_arvalid && s_axil_arready) begin
        read_taken <= 1'b1;
      end
    end
    past_reset <= !rst_n;
  end

  // No ready in the clock after one with rst_n low
  no_ready_in_reset :
  assert property (@(posedge clk) past_reset |-> !s_axil_awready && !s_axil_wready && !s_axil_arready) else fail("no_ready_in_reset");
  no_response_in_reset :
  assert property (@(posedge clk) past_reset |-> !s_axil_bvalid && !s_axil_rvalid) else fail("no_response_in_reset");

  // Manager holds valid and payload until ready
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr)) else fail("aw_held");
  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb)) else fail("w_held");
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr)) else fail("ar_held");

  // Subordinate holds its responses until ready
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp)) else fail("b_held");
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp)) else fail("r_held");

  // One write and one read at a time
  one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) address_taken |-> !s_axil_awready) else fail("one_write_address");
  one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_taken |-> !s_axil_wready) else fail("one_write_data");
  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> !s_axil_arready) else fail("one_read");

  // Responses only after their requests
  write_response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> address_taken && data_taken) else fail("write_response_after_request");
  read_response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_taken) else fail("read_response_after_request");
  response_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10}) and
                   (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10})) else fail("response_codes");

  // Command pulses last one clock
  single_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (apply_token |=> !apply_token) and (flush |=> !flush) and (load_valid |=> !load_valid) and
                   (table_reset |=> !table_reset) and (dma_soft_reset |=> !dma_soft_reset)) else fail("single_pulses");

  // Table writes go to one channel and hold until taken
  table_write_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(table_write_valid | window_write_valid) &&
                   !(|table_write_valid && |window_write_valid)) else fail("table_write_one_hot");
  table_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |(table_write_valid | window_write_valid) && !(|((table_write_valid | window_write_valid) &
                                                                    table_write_ready))
                   |=> $stable(table_write_valid) && $stable(window_write_valid) && $stable(table_write_line) &&
                       $stable(table_write_code) && $stable(table_write_value) &&
                       $stable(window_write_window) && $stable(window_write_guard)) else fail("table_write_held");

endmodule
