// Table swap checker

`include "hl_defs.vh"

module hl_swap_checker (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  edge_valid,
  input logic                  edge_held,
  input logic                  edge_version,
  input logic [`HL_LINES-1:0]  read_version,
  input logic [`HL_LINES-1:0]  write_landing,
  input logic                  write_landing_version,
  input logic [1:0]            version_busy
);

  // Clocks from the latch of an edge's version in capture to its lookup here,
  // one more for a held edge
  localparam int LATCH = `HL_CAP_LATENCY;

  logic [1:0]       landing;
  logic [LATCH:1]   landed0_history;
  logic [LATCH:1]   landed1_history;
  logic [LATCH:1]   recent_landings;

  // Every write counts, those of the table reset sequence included, since the
  // sequence starts only once the edges that latched the old tables have left
  assign landing[0] = |write_landing && !write_landing_version;
  assign landing[1] = |write_landing && write_landing_version;

  // Keep the landings of the last clocks per version, bit i for the clock i back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landed0_history <= '0;
      landed1_history <= '0;
    end else begin
      landed0_history <= {landed0_history[LATCH-1:1], landing[0]};
      landed1_history <= {landed1_history[LATCH-1:1], landing[1]};
    end
  end

  assign recent_landings = edge_version ? landed1_history : landed0_history;

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Every line looks up the version latched with the edge
  a_lookup_version: assert property (edge_valid |-> read_version == {`HL_LINES{edge_version}})
    else $error("hl_swap_checker: lookup of version %b for an edge of version %b",
                $sampled(read_version), $sampled(edge_version));

  // No write lands in the edge's version after its latch and before its
  // lookup. A landing in the latch clock is in place when the version is taken.
  a_latch_to_lookup: assert property (edge_valid && !edge_held |-> recent_landings[LATCH-1:1] == '0)
    else $error("hl_swap_checker: write landed in version %b before the lookup of an edge that latched it",
                $sampled(edge_version));

  a_latch_to_lookup_held: assert property (edge_valid && edge_held |-> recent_landings == '0)
    else $error("hl_swap_checker: write landed in version %b before the lookup of a held edge that latched it",
                $sampled(edge_version));

  // No write lands in a version that an edge inside hl_fin latched
  a_inside: assert property (
    |landing |-> !(edge_valid && landing[edge_version]) && (version_busy & landing) == 2'b00)
    else $error("hl_swap_checker: write landed in version %b under an edge inside hl_fin",
                $sampled(write_landing_version));

endmodule

bind hl_fin hl_swap_checker u_hl_swap_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .edge_valid           (edge_valid),
  .edge_held            (edge_held),
  .edge_version         (edge_version),
  .read_version         ({g_line[3].u_table.read_address[`HL_TABLE_ADDR_WIDTH-1],
                          g_line[2].u_table.read_address[`HL_TABLE_ADDR_WIDTH-1],
                          g_line[1].u_table.read_address[`HL_TABLE_ADDR_WIDTH-1],
                          g_line[0].u_table.read_address[`HL_TABLE_ADDR_WIDTH-1]}),
  .write_landing        (u_hl_fin_table_checker.landing),
  .write_landing_version(u_hl_fin_table_checker.landing_version),
  .version_busy         (version_busy)
);
