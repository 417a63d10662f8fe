// Measurement context checker

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

module hl_msr_context_checker (
  input logic                               clk,
  input logic                               rst_n,
  input logic                               start_push,
  input logic                               start_full,
  input logic                               start_pop,
  input logic                               start_head_valid,
  input logic                               stop_push,
  input logic                               stop_full,
  input logic                               stop_pop,
  input logic                               stop_head_valid,
  input logic                               ready_push,
  input logic                               ready_full,
  input logic                               ready_pop,
  input logic                               ready_head_valid,
  input logic                               lost,
  input logic                               order_valid,
  input logic [`HL_TIME_WIDTH-1:0]          order_time,
  input logic                               acc_clear,
  input logic                               acc_valid,
  input logic                               accepting,
  input logic [`HL_MSR_COUNT_WIDTH-1:0]     live_count,
  input logic [`HL_MSR_COUNT_WIDTH-1:0]     limit,
  input logic                               run_end,
  input logic                               snapshot,
  input logic                               snapshot_pending,
  input logic [`HL_MSR_COUNT_WIDTH-1:0]     acc_count,
  input logic                               idle
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int LATENCY = `HL_MSR_ACC_LATENCY;

  logic                  ordered_reg;
  logic [TIME_WIDTH-1:0] ordered_time_reg;
  logic [TIME_WIDTH-1:0] step;
  int                    since_result_reg;

  // Remember the last ordered time and how long ago the last result went in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ordered_reg <= 1'b0;
      since_result_reg <= LATENCY;
    end else begin
      // Forget the order while the context holds nothing. A counter load is
      // accepted only then, and the times after a load may lie before it.
      if (order_valid) begin
        ordered_reg <= 1'b1;
        ordered_time_reg <= order_time;
      end else if (idle) begin
        ordered_reg <= 1'b0;
      end
      if (acc_valid || acc_clear) begin
        since_result_reg <= 0;
      end else if (since_result_reg < LATENCY) begin
        since_result_reg <= since_result_reg + 1;
      end
    end
  end

  assign step = order_time - ordered_time_reg;

  // Buffers: pop only a head, and every drop counted
  a_start_pop_head: assert property (@(posedge clk) disable iff (!rst_n)
    start_pop |-> start_head_valid)
  else $error("hl_msr_context: start buffer popped empty");

  a_stop_pop_head: assert property (@(posedge clk) disable iff (!rst_n)
    stop_pop |-> stop_head_valid)
  else $error("hl_msr_context: stop buffer popped empty");

  a_ready_pop_head: assert property (@(posedge clk) disable iff (!rst_n)
    ready_pop |-> ready_head_valid)
  else $error("hl_msr_context: ready buffer popped empty");

  a_one_pop: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({start_pop, stop_pop, ready_pop}))
  else $error("hl_msr_context: two roles taken in one clock");

  a_drop_counted: assert property (@(posedge clk) disable iff (!rst_n)
    (start_push && start_full) || (stop_push && stop_full) || (ready_push && ready_full) |-> lost)
  else $error("hl_msr_context: event dropped without a count");

  // Events leave the order in time order
  a_time_order: assert property (@(posedge clk) disable iff (!rst_n)
    order_valid && ordered_reg |-> !step[TIME_WIDTH-1])
  else $error("hl_msr_context: event at %h after %h", order_time, ordered_time_reg);

  // The count never passes the limit
  a_count_limit: assert property (@(posedge clk) disable iff (!rst_n)
    live_count <= limit)
  else $error("hl_msr_context: %0d results against a limit of %0d", live_count, limit);

  a_no_result_after_end: assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid |-> $past(accepting))
  else $error("hl_msr_context: result taken outside a run");

  // The snapshot sees every result of the run and nothing in flight
  a_snapshot_settled: assert property (@(posedge clk) disable iff (!rst_n)
    snapshot |-> since_result_reg >= LATENCY - 1 && !accepting)
  else $error("hl_msr_context: snapshot with a result in flight");

  a_snapshot_count: assert property (@(posedge clk) disable iff (!rst_n)
    snapshot |-> acc_count == live_count)
  else $error("hl_msr_context: snapshot count %0d, %0d results admitted", acc_count, live_count);

  a_snapshot_after_end: assert property (@(posedge clk) disable iff (!rst_n)
    snapshot |-> $past(snapshot_pending))
  else $error("hl_msr_context: snapshot without a run end");

  a_end_once: assert property (@(posedge clk) disable iff (!rst_n)
    run_end |-> !snapshot_pending)
  else $error("hl_msr_context: run ended twice");

endmodule
