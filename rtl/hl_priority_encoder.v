// Pipelined priority encoder

`include "hl_defs.vh"

module hl_priority_encoder #(
    parameter integer LOWEST = 0
) (
    input                       clk,
    input  [      `HL_TAPS-1:0] request,
    output                      found,
    output [`HL_CODE_WIDTH-1:0] code
);

  localparam integer INDEX_WIDTH = 4;
  localparam integer GROUP_WIDTH = 1 << INDEX_WIDTH;
  localparam integer GROUPS = `HL_TAPS / GROUP_WIDTH;
  localparam integer GROUP_SELECT_WIDTH = `HL_CODE_WIDTH - INDEX_WIDTH;

  // Keep only the first set bit in search order
  function [GROUP_WIDTH-1:0] first_onehot;
    input [GROUP_WIDTH-1:0] bits;
    reg [GROUP_WIDTH-1:0] beyond;
    integer i;
    begin
      first_onehot = {GROUP_WIDTH{1'b0}};
      for (i = 0; i < GROUP_WIDTH; i = i + 1) begin
        if (LOWEST != 0) begin
          beyond = ~({GROUP_WIDTH{1'b1}} << i);
        end else begin
          beyond = {GROUP_WIDTH{1'b1}} << (i + 1);
        end
        first_onehot[i] = bits[i] & ~|(bits & beyond);
      end
    end
  endfunction

  // Encode a one-hot vector
  function [INDEX_WIDTH-1:0] onehot_index;
    input [GROUP_WIDTH-1:0] onehot;
    reg [GROUP_WIDTH-1:0] select;
    integer i;
    integer b;
    begin
      onehot_index = {INDEX_WIDTH{1'b0}};
      for (b = 0; b < INDEX_WIDTH; b = b + 1) begin
        for (i = 0; i < GROUP_WIDTH; i = i + 1) begin
          select[i] = ((i >> b) & 1) != 0;
        end
        onehot_index[b] = |(onehot & select);
      end
    end
  endfunction

  reg     [            GROUPS-1:0] group_found_reg;
  reg     [GROUPS*INDEX_WIDTH-1:0] group_index_reg;
  reg                              found_reg;
  reg     [    `HL_CODE_WIDTH-1:0] code_reg;

  wire    [            GROUPS-1:0] group_found_next;
  wire    [GROUPS*INDEX_WIDTH-1:0] group_index_next;
  wire    [       GROUP_WIDTH-1:0] group_onehot;
  wire    [GROUP_WIDTH-GROUPS-1:0] group_padding;
  wire    [       INDEX_WIDTH-1:0] group_selected;
  reg     [       INDEX_WIDTH-1:0] index_selected;
  integer                          g;

  // Encode each group of sixteen
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_WIDTH-1:0] bits = request[group*GROUP_WIDTH+:GROUP_WIDTH];

      assign group_found_next[group] = |bits;
      assign group_index_next[group*INDEX_WIDTH+:INDEX_WIDTH] = onehot_index(first_onehot(bits));
    end
  endgenerate

  always @(posedge clk) begin
    group_found_reg <= group_found_next;
    group_index_reg <= group_index_next;
  end

  // Pick the first group and its index
  assign group_padding  = {(GROUP_WIDTH - GROUPS) {1'b0}};
  assign group_onehot   = first_onehot({group_padding, group_found_reg});
  assign group_selected = onehot_index(group_onehot);

  always @(*) begin
    index_selected = {INDEX_WIDTH{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      index_selected = index_selected | ({INDEX_WIDTH{group_onehot[g]}} & group_index_reg[g*INDEX_WIDTH+:INDEX_WIDTH]);
    end
  end

  always @(posedge clk) begin
    found_reg <= |group_found_reg;
    code_reg  <= {group_selected[GROUP_SELECT_WIDTH-1:0], index_selected};
  end

  assign found = found_reg;
  assign code  = code_reg;

endmodule
