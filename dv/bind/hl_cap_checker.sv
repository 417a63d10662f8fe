// Capture checker

`include "hl_defs.vh"

module hl_cap_checker (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                flush,
    input logic                                apply_token,
    input logic                                pending_enable,
    input logic                                edge_valid,
    input logic                                edge_falling,
    input logic                                edge_held,
    input logic                                edge_version,
    input logic [`HL_LINES*`HL_CODE_WIDTH-1:0] edge_code,
    input logic [               `HL_LINES-1:0] edge_late,
    input logic [             2*`HL_LINES-1:0] edge_source,
    input logic                                edge_missing,
    input logic                                token_out,
    input logic                                active_enable,
    input logic [                         1:0] miss_count,
    input logic [               `HL_LINES-1:0] cal_hit_valid,
    input logic [`HL_LINES*`HL_CODE_WIDTH-1:0] cal_hit_code,
    input logic                                busy,
    input logic                                tap_live,
    input logic                                hold_valid,
    input logic [                         1:0] assembled
);

  localparam int LATENCY = `HL_CAP_LATENCY;
  localparam int LINES = `HL_LINES;
  localparam int CODE_WIDTH = `HL_CODE_WIDTH;

  logic [LINES-1:0] self_served;
  logic [LINES-1:0] source_present;
  logic [LINES-1:0] code_in_range;
  logic [LINES-1:0] cal_in_range;
  int               edge_key;
  int               previous_key;
  logic             previous_falling;
  logic             previous_valid;
  logic             previous_held;

  // Order key of the edge on the outputs
  always_comb begin
    edge_key = 0;
    for (int line = 0; line < LINES; line++) begin
      edge_key += (edge_late[line] ? 0 : 256) + int'(edge_code[line*CODE_WIDTH+:CODE_WIDTH]);
      self_served[line] = edge_source[2*line+:2] == line[1:0];
      source_present[line] = edge_source[2*edge_source[2*line+:2]+:2] == edge_source[2*line+:2];
      code_in_range[line] = edge_code[line*CODE_WIDTH+:CODE_WIDTH] <= `HL_LAST_CODE;
      cal_in_range[line] = !cal_hit_valid[line]
          || cal_hit_code[line*CODE_WIDTH+:CODE_WIDTH] <= `HL_LAST_CODE;
    end
  end

  always_ff @(posedge clk) begin
    previous_key <= edge_key;
    previous_falling <= edge_falling;
    previous_valid <= rst_n && edge_valid;
    previous_held <= edge_held;
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Known outputs
  a_control_known: assert property (
    !$isunknown({edge_valid, token_out, active_enable, miss_count, cal_hit_valid, busy}))
    else $error("hl_cap_checker: control output unknown");

  a_edge_known: assert property (
    edge_valid |-> !$isunknown({edge_falling, edge_held, edge_version, edge_code, edge_late,
                                edge_source, edge_missing}))
    else $error("hl_cap_checker: edge field unknown");

  // Codes and substitution
  a_code_range: assert property (edge_valid |-> &code_in_range)
    else $error("hl_cap_checker: edge code above the last code");

  a_cal_range: assert property (&cal_in_range)
    else $error("hl_cap_checker: calibration code above the last code");

  a_missing: assert property (edge_valid |-> edge_missing == !(&self_served))
    else $error("hl_cap_checker: missing flag disagrees with the sources");

  a_source_present: assert property (edge_valid |-> &source_present)
    else $error("hl_cap_checker: a serving line is itself missing");

  a_miss_count: assert property (miss_count <= 2)
    else $error("hl_cap_checker: more than two misses in one cycle");

  // Two edges of one sample
  a_held_follows: assert property (
    edge_valid && edge_held |-> previous_valid && !previous_held && previous_falling != edge_falling)
    else $error("hl_cap_checker: held edge without its first edge");

  a_held_order: assert property (
    edge_valid && edge_held |->
      previous_key > edge_key || (previous_key == edge_key && !previous_falling))
    else $error("hl_cap_checker: edges of one sample out of key order");

  a_hold_alone: assert property (hold_valid |-> !(|assembled))
    else $error("hl_cap_checker: held edge meets a new edge");

  // Tokens
  a_token_spacing: assert property (apply_token |=> !apply_token)
    else $error("hl_cap_checker: apply tokens in consecutive clocks");

  a_token_after_held: assert property (!(token_out && edge_valid && edge_held))
    else $error("hl_cap_checker: token beside a held edge of the old settings");

  a_token_latency: assert property (
    apply_token && !flush ##1 !flush [* LATENCY - 1] |=> token_out == !(edge_valid && edge_held))
    else $error("hl_cap_checker: token not on the outputs after the latency");

  a_token_deferred: assert property (
    apply_token && !flush ##1 !flush [* LATENCY - 1] ##1 edge_valid && edge_held && !flush
      |=> token_out)
    else $error("hl_cap_checker: token not behind the held edge");

  a_enable: assert property (##1 active_enable == $past(apply_token ? pending_enable : active_enable))
    else $error("hl_cap_checker: enable not taken from the token");

  // Nothing leaves within the latency of busy being low
  a_busy_ahead: assert property (!busy |=> (!edge_valid && !token_out) [* LATENCY - 1])
    else $error("hl_cap_checker: output without busy before it");

  // A live sample in the tap stage is counted as busy and was taken under the enable in force
  a_live_busy: assert property (tap_live |-> busy)
    else $error("hl_cap_checker: live sample in the tap stage without busy");

  a_live_enabled: assert property (tap_live |-> active_enable)
    else $error("hl_cap_checker: live sample in the tap stage while disabled");

endmodule

bind hl_cap hl_cap_checker u_hl_cap_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .apply_token   (apply_token),
    .pending_enable(pending_enable),
    .edge_valid    (edge_valid),
    .edge_falling  (edge_falling),
    .edge_held     (edge_held),
    .edge_version  (edge_version),
    .edge_code     (edge_code),
    .edge_late     (edge_late),
    .edge_source   (edge_source),
    .edge_missing  (edge_missing),
    .token_out     (token_out),
    .active_enable (active_enable),
    .miss_count    (miss_count),
    .cal_hit_valid (cal_hit_valid),
    .cal_hit_code  (cal_hit_code),
    .busy          (busy),
    .tap_live      (live_reg[0]),
    .hold_valid    (hold_valid_reg),
    .assembled     (assembled_reg)
);
