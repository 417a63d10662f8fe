// Calibration unit checker

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_checker #(
  parameter int CHANNELS = 16
) (
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          unit_request,
  input logic                                          unit_done,
  input logic                                          unit_error,
  input logic                                          soft_reset,
  input logic                                          reset_busy,
  input logic [CHANNELS-1:0]                           cal_enable,
  input logic [CHANNELS-1:0]                           host_table_write_valid,
  input logic [CHANNELS-1:0]                           host_window_write_valid,
  input logic [CHANNELS-1:0]                           host_table_write_ready,
  input logic [CHANNELS-1:0]                           table_write_valid,
  input logic [CHANNELS-1:0]                           window_write_valid,
  input logic [CHANNELS-1:0]                           table_write_ready,
  input logic [1:0]                                    table_write_line,
  input logic [`HL_CODE_WIDTH-1:0]                     table_write_code,
  input logic [`HL_TABLE_WIDTH-1:0]                    table_write_value,
  input logic [CHANNELS-1:0]                           host_table_swap,
  input logic [CHANNELS-1:0]                           table_swap,
  input logic [CHANNELS-1:0]                           table_busy,
  input logic [CHANNELS-1:0]                           active_version,
  input logic                                          own_port,
  input logic [CHANNELS-1:0]                           run_mask,
  input logic [`HL_LINES*`HL_CDT_BIN_WIDTH-1:0]        line_count,
  input logic [`HL_CDT_BIN_WIDTH-1:0]                  count_last,
  input logic [`HL_LINES-1:0]                          bin_write,
  input logic [`HL_LINES*`HL_CDT_BIN_WIDTH-1:0]        bin_value,
  input logic                                          offset_run,
  input logic                                          error_event,
  input logic                                          offset_load,
  input logic                                          command_load,
  input logic [CHANNELS-1:0]                           offset_complete,
  input logic [CHANNELS-1:0]                           offset_failed
);

  localparam int BIN_WIDTH = `HL_CDT_BIN_WIDTH;

  // Register port and soft reset
  hl_unit_port_checker #(
    .UNIT("hl_cdt")
  ) u_port (
    .clk         (clk),
    .rst_n       (rst_n),
    .unit_request(unit_request),
    .unit_done   (unit_done),
    .unit_error  (unit_error),
    .soft_reset  (soft_reset),
    .reset_busy  (reset_busy)
  );

  a_enable_one_hot: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(cal_enable))
    else $error("hl_cdt: cal_enable not one-hot");

  // Histograms never pass N
  for (genvar line = 0; line < `HL_LINES; line++) begin : g_line
    a_count_bound: assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, line_count[line*BIN_WIDTH+:BIN_WIDTH]} <= {1'b0, count_last} + 1'b1)
      else $error("hl_cdt: line %0d counted past N", line);

    a_bin_bound: assert property (@(posedge clk) disable iff (!rst_n)
      bin_write[line] |-> ({1'b0, bin_value[line*BIN_WIDTH+:BIN_WIDTH]} <= {1'b0, count_last} + 1'b1))
      else $error("hl_cdt: line %0d bin past N", line);
  end

  // Table port
  a_no_write_busy: assert property (@(posedge clk) disable iff (!rst_n)
    ((table_write_valid | window_write_valid) & table_write_ready & table_busy) == '0)
    else $error("hl_cdt: table write taken while the freed version is in use");

  a_own_one_channel: assert property (@(posedge clk) disable iff (!rst_n)
    own_port |-> (((table_write_valid | window_write_valid) & ~run_mask) == '0))
    else $error("hl_cdt: calibration write to another channel");

  a_host_waits: assert property (@(posedge clk) disable iff (!rst_n)
    own_port |-> (host_table_write_ready == '0))
    else $error("hl_cdt: host write taken during a calibration write phase");

  a_own_held: assert property (@(posedge clk) disable iff (!rst_n)
    own_port && |(table_write_valid & ~table_write_ready) && !soft_reset
    |=> own_port && $stable(table_write_valid) && $stable(table_write_line) && $stable(table_write_code)
        && $stable(table_write_value))
    else $error("hl_cdt: calibration table write dropped or changed before it was taken");

  a_inactive_version: assert property (@(posedge clk) disable iff (!rst_n)
    own_port && $past(own_port) |-> ((active_version & run_mask) == ($past(active_version) & run_mask)))
    else $error("hl_cdt: version changed under a calibration write phase");

  a_pass_through: assert property (@(posedge clk) disable iff (!rst_n)
    !own_port |-> (table_write_valid == host_table_write_valid) && (window_write_valid == host_window_write_valid)
                  && (host_table_write_ready == table_write_ready))
    else $error("hl_cdt: host table port not passed through");

  // Host swaps of the channel being written wait for the calibration swap. An
  // odd number of them passes on as one swap in the clock after it, where a
  // new host swap of the channel cancels it. A stop drops them.
  logic held_odd;
  logic after_own;

  always_ff @(posedge clk) begin
    if (!rst_n || soft_reset || !own_port) begin
      held_odd <= 1'b0;
    end else if ((host_table_swap & run_mask) != '0) begin
      held_odd <= !held_odd;
    end
    after_own <= rst_n && own_port && !soft_reset;
  end

  a_swap_others: assert property (@(posedge clk) disable iff (!rst_n)
    own_port |-> ((table_swap & ~run_mask) == (host_table_swap & ~run_mask)))
    else $error("hl_cdt: host swap of another channel not passed at once during a write phase");

  a_swap_held: assert property (@(posedge clk) disable iff (!rst_n)
    own_port && ((table_swap & run_mask) != '0) |-> !soft_reset ##1 !own_port)
    else $error("hl_cdt: channel being written swapped before the end of its write phase");

  a_swap_release: assert property (@(posedge clk) disable iff (!rst_n)
    after_own && !own_port |-> (table_swap == (host_table_swap ^ (run_mask & {CHANNELS{held_odd}}))))
    else $error("hl_cdt: held host swaps not passed on in the clock after the calibration swap");

  a_swap_pass: assert property (@(posedge clk) disable iff (!rst_n)
    !own_port && !after_own |-> (table_swap == host_table_swap))
    else $error("hl_cdt: swap that no host swap asked for outside a write phase");

  // Close tags fail a channel only inside an offset run, and a failed channel
  // never completes
  a_error_in_run: assert property (@(posedge clk) disable iff (!rst_n)
    error_event |-> offset_run)
    else $error("hl_cdt: CAL_ERROR outside an offset run");

  a_failed_or_complete: assert property (@(posedge clk) disable iff (!rst_n)
    (offset_complete & offset_failed) == '0)
    else $error("hl_cdt: a channel both completed and failed");

  a_no_load_after_failure: assert property (@(posedge clk) disable iff (!rst_n)
    offset_load && (offset_failed != '0) |-> $past(command_load))
    else $error("hl_cdt: proposals loaded automatically after a failed channel");

endmodule
