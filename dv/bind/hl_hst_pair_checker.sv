// Histogram pairing checker

module hl_hst_pair_checker #(
  parameter int CHANNELS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic                flush,
  input logic [CHANNELS-1:0] request,
  input logic [CHANNELS-1:0] grant,
  input logic                retire,
  input logic                start_settled,
  input logic                pair_valid,
  input logic [57:0]         pair_stop,
  input logic [57:0]         pair_start,
  input logic                pair_no_start
);

  logic [57:0] difference;

  assign difference = pair_stop - pair_start;

  a_grant_one: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(grant))
  else $error("hl_hst_pair: grants %b", grant);

  a_grant_requested: assert property (@(posedge clk) disable iff (!rst_n)
    (grant & ~request) == '0)
  else $error("hl_hst_pair: grant %b without a request %b", grant, request);

  a_grant_served: assert property (@(posedge clk) disable iff (!rst_n)
    request != '0 |-> grant != '0)
  else $error("hl_hst_pair: requests %b left without a grant", request);

  a_retire_settled: assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> start_settled)
  else $error("hl_hst_pair: start retired before the horizon passed it");

  // A stop is never binned against a later start
  a_start_not_after_stop: assert property (@(posedge clk) disable iff (!rst_n || flush)
    pair_valid && !pair_no_start |-> !difference[57])
  else $error("hl_hst_pair: stop %0h binned against the later start %0h", pair_stop, pair_start);

endmodule
