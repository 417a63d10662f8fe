// Merge checker

`include "hl_defs.vh"

module hl_mrg_checker #(
    parameter int CHANNELS = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush,
    input logic [                     CHANNELS:0] in_valid,
    input logic [                     CHANNELS:0] in_ready,
    input logic [(CHANNELS+1)*`HL_MREC_WIDTH-1:0] in_record,
    input logic                                   out_valid,
    input logic                                   out_ready,
    input logic [             `HL_MREC_WIDTH-1:0] out_record,
    input logic                                   empty,
    input logic                                   count_load
);

  localparam int INPUTS = CHANNELS + 1;
  localparam int MREC_WIDTH = `HL_MREC_WIDTH;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int SOURCE_WIDTH = `HL_SOURCE_WIDTH;
  localparam int TREE_DEPTH = $clog2(INPUTS);

  // Two entries in the input buffer and in every node on the way to the root
  localparam int SOURCE_CAPACITY = 2 * (TREE_DEPTH + 1);

  typedef logic [TIME_WIDTH-1:0] time_t;
  typedef logic [SOURCE_WIDTH-1:0] source_t;

  function automatic time_t record_time(logic [MREC_WIDTH-1:0] record);
    return record[`HL_REC_SPECIAL_BIT] ? '0 : record[`HL_REC_TIME_MSB:0];
  endfunction

  function automatic source_t record_source(logic [MREC_WIDTH-1:0] record);
    return record[`HL_REC_SPECIAL_BIT] ? `HL_SOURCE_ROLLOVER :
        source_t'(record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB]) + source_t'(1);
  endfunction

  function automatic logic key_before(time_t a_time, source_t a_source, time_t b_time, source_t b_source);
    time_t difference;
    difference = a_time - b_time;
    return difference[TIME_WIDTH-1] || (a_time == b_time && a_source < b_source);
  endfunction

  logic    out_fire;
  time_t   out_time;
  source_t out_source;
  logic    last_valid;
  time_t   last_time;
  source_t last_source;
  int      outstanding [INPUTS];
  int      total;

  assign out_fire   = out_valid && out_ready;
  assign out_time   = record_time(out_record);
  assign out_source = record_source(out_record);

  // Track the last key out and the records inside, per source. An accepted
  // counter load finds the merge empty and restarts time, so it forgets the
  // last key.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_valid <= 1'b0;
      for (int source = 0; source < INPUTS; source++) begin
        outstanding[source] <= 0;
      end
    end else begin
      if (count_load) begin
        last_valid <= 1'b0;
      end else if (out_fire) begin
        last_valid  <= 1'b1;
        last_time   <= out_time;
        last_source <= out_source;
      end
      for (int source = 0; source < INPUTS; source++) begin
        outstanding[source] <= outstanding[source] + int'(in_valid[source] && in_ready[source]) -
            int'(out_fire && out_source == source_t'(source));
      end
    end
  end

  always_comb begin
    total = 0;
    for (int source = 0; source < INPUTS; source++) begin
      total += outstanding[source];
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshake
  a_out_hold :
  assert property (out_valid && !out_ready && !flush |=> out_valid && $stable(out_record))
  else $error("hl_mrg_checker: output record dropped or changed while stalled");

  a_out_known :
  assert property (out_valid |-> !$isunknown(out_record))
  else $error("hl_mrg_checker: output record has unknown bits");

  a_in_ready_known :
  assert property (!$isunknown(in_ready) && !$isunknown(out_valid) && !$isunknown(empty))
  else $error("hl_mrg_checker: control output unknown");

  // Order
  a_order :
  assert property (out_fire && last_valid |-> !key_before(out_time, out_source, last_time, last_source))
  else
    $error(
        "hl_mrg_checker: output key %h/%0d before the previous %h/%0d", out_time, out_source, last_time, last_source
    );

  for (genvar source = 0; source < INPUTS; source++) begin : g_source
    time_t head_time;

    assign head_time = record_time(in_record[source*MREC_WIDTH+:MREC_WIDTH]);

    // A record leaves only when it is not after any input's head
    a_head_bound :
    assert property (out_valid && in_valid[source] && !flush |-> !key_before(
        head_time, source_t'(source), out_time, out_source
    ))
    else
      $error(
          "hl_mrg_checker: output %h/%0d is after the head %h of input %0d", out_time, out_source, head_time, source
      );

    // Every record out was queued and is still inside
    a_scoreboard :
    assert property (out_fire && out_source == source_t'(source) |-> outstanding[source] > 0)
    else $error("hl_mrg_checker: record of source %0d left the merge without entering it", source);

    a_capacity :
    assert property (outstanding[source] <= SOURCE_CAPACITY)
    else
      $error("hl_mrg_checker: source %0d holds %0d records, above %0d", source, outstanding[source], SOURCE_CAPACITY);
  end

  a_empty :
  assert property (empty == (total == 0))
  else $error("hl_mrg_checker: empty %0b with %0d records inside", empty, total);

  a_valid_inside :
  assert property (out_valid |-> total > 0)
  else $error("hl_mrg_checker: output valid with no record inside");

endmodule


// Merge node compare checker
module hl_mrg_node_checker (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         a_valid,
    input logic [`HL_SOURCE_WIDTH-1:0]  a_source,
    input logic [  `HL_TIME_WIDTH-1:0]  a_time,
    input logic                         b_valid,
    input logic [`HL_SOURCE_WIDTH-1:0]  b_source,
    input logic [  `HL_TIME_WIDTH-1:0]  b_time,
    input logic                         a_first,
    input logic                         b_ahead
);

  localparam int TIME_WIDTH = `HL_TIME_WIDTH;

  logic [TIME_WIDTH-1:0] difference;
  logic                  comparable;
  logic                  a_before;
  logic                  b_before;

  // Order of the specification, for two sources less than 2^57 LSB apart
  assign difference = a_time - b_time;
  assign comparable = a_source != b_source && difference != (TIME_WIDTH'(1) << (TIME_WIDTH - 1));
  assign a_before = difference[TIME_WIDTH-1] || (a_time == b_time && a_source < b_source);
  assign b_before = (!difference[TIME_WIDTH-1] && difference != '0) || (a_time == b_time && b_source < a_source);

  a_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && b_valid && comparable |-> a_first == a_before && b_ahead == b_before)
  else $error("hl_mrg_node_checker: keys %h/%0d and %h/%0d compared out of order", a_time, a_source, b_time, b_source);

endmodule

bind hl_mrg_node hl_mrg_node_checker u_hl_mrg_node_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .a_valid (s_a_valid),
    .a_source(s_a_source),
    .a_time  (s_a_time),
    .b_valid (s_b_valid),
    .b_source(s_b_source),
    .b_time  (s_b_time),
    .a_first (a_first),
    .b_ahead (b_ahead)
);
