// Histogram and coincidence buffer checker

module hl_hst_fifo_checker #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 59,
  parameter int POINTER_WIDTH = 3
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     flush,
  input logic                     push,
  input logic [WIDTH-1:0]         push_data,
  input logic                     pop,
  input logic [DEPTH-1:0]         valid,
  input logic                     pending,
  input logic [POINTER_WIDTH-1:0] read_pointer,
  input logic [POINTER_WIDTH-1:0] write_pointer,
  input logic                     head_valid,
  input logic [WIDTH-1:0]         head_data,
  input logic                     next_valid,
  input logic [WIDTH-1:0]         next_data,
  input logic                     full,
  input logic                     drop
);

  localparam int SLOTS = DEPTH - 2;

  logic [WIDTH-1:0] model_queue[$];
  int               model_size;
  logic [WIDTH-1:0] model_head;
  logic [WIDTH-1:0] model_next;
  int               slot_count;
  int               held_count;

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

  // The slots hold every entry past the third, counting a popped head that
  // has not moved out yet, between the two pointers
  always_comb begin
    held_count = $countones(valid) + int'(pending);
    slot_count = int'(write_pointer) - int'(read_pointer);
    if (slot_count < 0) slot_count += SLOTS;
  end

  a_pointers_in_range: assert property (@(posedge clk) disable iff (!rst_n)
    int'(read_pointer) < SLOTS && int'(write_pointer) < SLOTS)
  else $error("hl_hst_fifo: pointers %0d and %0d past the last slot", read_pointer, write_pointer);

  a_slot_count: assert property (@(posedge clk) disable iff (!rst_n)
    slot_count == (held_count > 3 ? held_count - 3 : 0) % SLOTS)
  else $error("hl_hst_fifo: %0d entries between the pointers for %0d held entries",
              $sampled(slot_count), $sampled(held_count));

  a_pending_popped: assert property (@(posedge clk) disable iff (!rst_n)
    pending == $past(pop && head_valid && rst_n && !flush))
  else $error("hl_hst_fifo: pending pop without a pop");

  // Follow the entries in a queue and compare the first two
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      model_queue.delete();
    end else begin
      if (pop && model_queue.size() > 0) void'(model_queue.pop_front());
      if (push && !drop) model_queue.push_back(push_data);
    end
  end

  always_comb begin
    model_size = model_queue.size();
    model_head = (model_size > 0) ? model_queue[0] : '0;
    model_next = (model_size > 1) ? model_queue[1] : '0;
  end

  a_model_count: assert property (@(posedge clk) disable iff (!rst_n)
    $countones(valid) == model_size)
  else $error("hl_hst_fifo: %0d valid entries where %0d are held", $sampled($countones(valid)), $sampled(model_size));

  a_model_head: assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> head_data == model_head)
  else $error("hl_hst_fifo: head %0h where %0h is first", $sampled(head_data), $sampled(model_head));

  a_model_next: assert property (@(posedge clk) disable iff (!rst_n)
    next_valid |-> next_data == model_next)
  else $error("hl_hst_fifo: next entry %0h where %0h is second", $sampled(next_data), $sampled(model_next));

endmodule
