// Histogram and coincidence buffer checker

module hl_hst_fifo_checker #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 59
) (
  input logic             clk,
  input logic             rst_n,
  input logic             flush,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop,
  input logic [DEPTH-1:0] valid,
  input logic             head_valid,
  input logic [WIDTH-1:0] head_data,
  input logic             full,
  input logic             drop
);

  // The valid entries fill the buffer from its head
  a_contiguous: assert property (@(posedge clk) disable iff (!rst_n)
    ((valid + 1'b1) & valid) == '0)
  else $error("hl_hst_fifo: valid entries %b with a gap", valid);

  a_drop_full: assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> full && !(pop && head_valid))
  else $error("hl_hst_fifo: push refused below full");

  a_drop_push: assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> push)
  else $error("hl_hst_fifo: drop without a push");

  // The head stays until it is popped
  a_head_held: assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && !pop && !flush |=> head_valid && $stable(head_data))
  else $error("hl_hst_fifo: head changed without a pop");

  a_push_lands: assert property (@(posedge clk) disable iff (!rst_n)
    push && !drop && !head_valid && !flush |=> head_valid && head_data == $past(push_data))
  else $error("hl_hst_fifo: push into an empty buffer did not reach the head");

  a_flush_empties: assert property (@(posedge clk) disable iff (!rst_n)
    flush |=> valid == '0)
  else $error("hl_hst_fifo: flush left entries behind");

endmodule
