// Lookup rate checker for the one-port table storage

`include "hl_defs.vh"

module hl_fin_lookup_checker (
  input logic clk,
  input logic rst_n,
  input logic edge_valid,
  input logic entry_ready
);

  // Clocks a stalled entry waits at most: up to three for a fill, one for its
  // data, up to three for the write, one to empty the holding register
  localparam int STALL_LIMIT = 8;

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Capture hands over at most two edges in a row, because each polarity is
  // dead for two samples after an edge and a held edge takes only the next
  // clock. The table writes rely on this for a free port clock.
  a_lookup_gap: assert property (edge_valid ##1 edge_valid |=> !edge_valid)
    else $error("hl_fin_lookup_checker: three lookups in a row, no free clock for a table write");

  a_stall_limit: assert property (!entry_ready [*STALL_LIMIT] |=> entry_ready)
    else $error("hl_fin_lookup_checker: table write stalled for more than %0d clocks", STALL_LIMIT);

endmodule

bind hl_fin hl_fin_lookup_checker u_hl_fin_lookup_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .edge_valid (edge_valid),
  .entry_ready(entry_ready)
);
