// Event buffer head proof harness

module head_harness #(
  parameter int DEPTH = 8,
  parameter int WIDTH = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             flush,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop
);

  logic             select_head_valid;
  logic             select_next_valid;
  logic             select_full;
  logic             select_drop;
  logic             select_empty;
  logic [WIDTH-1:0] select_head;
  logic [WIDTH-1:0] select_next;
  logic [WIDTH-1:0] select_last_head;
  logic             register_head_valid;
  logic             register_next_valid;
  logic             register_full;
  logic             register_drop;
  logic             register_empty;
  logic [WIDTH-1:0] register_head;
  logic [WIDTH-1:0] register_next;
  logic [WIDTH-1:0] register_last_head;
  logic             started = 1'b0;
  logic             head_before = 1'b0;

  hl_hst_fifo #(
    .DEPTH          (DEPTH),
    .WIDTH          (WIDTH),
    .REGISTERED_HEAD(0)
  ) u_select (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .push          (push),
    .push_data     (push_data),
    .pop           (pop),
    .head_valid    (select_head_valid),
    .head_data     (select_head),
    .next_valid    (select_next_valid),
    .next_data     (select_next),
    .last_head_data(select_last_head),
    .full          (select_full),
    .drop          (select_drop),
    .empty         (select_empty)
  );

  hl_hst_fifo #(
    .DEPTH          (DEPTH),
    .WIDTH          (WIDTH),
    .REGISTERED_HEAD(1)
  ) u_register (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .push          (push),
    .push_data     (push_data),
    .pop           (pop),
    .head_valid    (register_head_valid),
    .head_data     (register_head),
    .next_valid    (register_next_valid),
    .next_data     (register_next),
    .last_head_data(register_last_head),
    .full          (register_full),
    .drop          (register_drop),
    .empty         (register_empty)
  );

  // Start from reset. The entries of the two buffers start from unrelated
  // values, so data are compared only where they are shown.
  always_ff @(posedge clk) begin
    started     <= 1'b1;
    head_before <= started && select_head_valid;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Both forms show the same entries in every clock
  always_comb begin
    if (started) begin
      assert (select_head_valid == register_head_valid);
      assert (select_next_valid == register_next_valid);
      assert (select_full == register_full);
      assert (select_drop == register_drop);
      assert (select_empty == register_empty);
      assert (!select_head_valid || select_head == register_head);
      assert (!select_next_valid || select_next == register_next);
      assert (!head_before || select_last_head == register_last_head);
    end
  end

endmodule
