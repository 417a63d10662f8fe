// Time-ordered merge

`include "hl_defs.vh"

module hl_mrg #(
    parameter integer CHANNELS = `HL_MAX_CHANNELS
) (
    input                                    clk,
    input                                    rst_n,
    input                                    flush,
    input  [                     CHANNELS:0] in_valid,
    output [                     CHANNELS:0] in_ready,
    input  [(CHANNELS+1)*`HL_MREC_WIDTH-1:0] in_record,
    input  [(CHANNELS+1)*`HL_TIME_WIDTH-1:0] in_watermark,
    output                                   out_valid,
    input                                    out_ready,
    output [             `HL_MREC_WIDTH-1:0] out_record,
    output                                   empty
);

  localparam integer INPUTS = CHANNELS + 1;
  localparam integer NODES = INPUTS - 1;
  localparam integer POSITIONS = NODES + INPUTS;
  localparam integer MREC_WIDTH = `HL_MREC_WIDTH;
  localparam integer SOURCE_WIDTH = `HL_SOURCE_WIDTH;
  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam [1:0] COUNT_EMPTY = 2'd0;
  localparam [1:0] COUNT_ONE = 2'd1;
  localparam [1:0] COUNT_FULL = 2'd2;

  // Tree positions in heap order: node p has children 2p+1 and 2p+2, the root
  // is position 0 and input i sits at position NODES + i.
  wire [             POSITIONS-1:0] position_valid;
  wire [             POSITIONS-1:0] position_ready;
  wire [  POSITIONS*MREC_WIDTH-1:0] position_record;
  wire [POSITIONS*SOURCE_WIDTH-1:0] position_source;
  wire [  POSITIONS*TIME_WIDTH-1:0] position_time;
  wire                              unused_root_key;

  genvar node;
  genvar input_index;

  // Nodes
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      localparam integer A = 2 * node + 1;
      localparam integer B = 2 * node + 2;

      hl_mrg_node u_node (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (flush),
          .s_a_valid (position_valid[A]),
          .s_a_ready (position_ready[A]),
          .s_a_record(position_record[A*MREC_WIDTH+:MREC_WIDTH]),
          .s_a_source(position_source[A*SOURCE_WIDTH+:SOURCE_WIDTH]),
          .s_a_time  (position_time[A*TIME_WIDTH+:TIME_WIDTH]),
          .s_b_valid (position_valid[B]),
          .s_b_ready (position_ready[B]),
          .s_b_record(position_record[B*MREC_WIDTH+:MREC_WIDTH]),
          .s_b_source(position_source[B*SOURCE_WIDTH+:SOURCE_WIDTH]),
          .s_b_time  (position_time[B*TIME_WIDTH+:TIME_WIDTH]),
          .m_valid   (position_valid[node]),
          .m_ready   (position_ready[node]),
          .m_record  (position_record[node*MREC_WIDTH+:MREC_WIDTH]),
          .m_source  (position_source[node*SOURCE_WIDTH+:SOURCE_WIDTH]),
          .m_time    (position_time[node*TIME_WIDTH+:TIME_WIDTH])
      );
    end
  endgenerate

  // Input buffers, two entries each, so in_ready comes from a register and an
  // input still moves one record per clock
  generate
    for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin : g_input
      localparam integer P = NODES + input_index;
      localparam [SOURCE_WIDTH-1:0] SOURCE = input_index;

      reg  [           1:0] count_reg;
      reg  [           1:0] count_next;
      reg  [MREC_WIDTH-1:0] head_record_reg;
      reg  [MREC_WIDTH-1:0] tail_record_reg;
      reg  [TIME_WIDTH-1:0] key_time_reg;
      wire [MREC_WIDTH-1:0] record;
      wire [MREC_WIDTH-1:0] stamped;
      wire [TIME_WIDTH-1:0] record_time;
      wire [TIME_WIDTH-1:0] incoming_time;
      wire [TIME_WIDTH-1:0] tail_time;
      wire                  space;
      wire                  push;
      wire                  take;
      wire                  hold;
      wire                  shift;

      assign record = in_record[input_index*MREC_WIDTH+:MREC_WIDTH];

      // Stamp the channel into channel records, leave the rollover source alone
      if (input_index == 0) begin : g_rollover
        assign stamped = record;
      end else begin : g_channel
        localparam integer CHANNEL_NUMBER = input_index - 1;
        localparam [CHANNEL_WIDTH-1:0] CHANNEL = CHANNEL_NUMBER[CHANNEL_WIDTH-1:0];
        wire unused_queue_channel;

        assign unused_queue_channel = ^record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB];
        assign stamped = {record[MREC_WIDTH-1:`HL_REC_CHANNEL_MSB+1], CHANNEL, record[`HL_REC_CHANNEL_LSB-1:0]};
      end

      // Present the head key, or the watermark while the buffer is empty
      assign record_time = stamped[`HL_REC_SPECIAL_BIT] ? {TIME_WIDTH{1'b0}} : stamped[`HL_REC_TIME_MSB:0];
      assign incoming_time = in_valid[input_index] ? record_time : in_watermark[input_index*TIME_WIDTH+:TIME_WIDTH];
      assign tail_time = tail_record_reg[`HL_REC_SPECIAL_BIT] ? {TIME_WIDTH{1'b0}} :
          tail_record_reg[`HL_REC_TIME_MSB:0];

      assign space = (count_reg != COUNT_FULL);
      assign push = in_valid[input_index] && space;
      assign take = position_ready[P] && position_valid[P];
      assign hold = (count_reg != COUNT_EMPTY) && !take;
      assign shift = (count_reg == COUNT_FULL) && take;

      always @(*) begin
        count_next = count_reg;
        if (flush) begin
          count_next = COUNT_EMPTY;
        end else if (push && !take) begin
          count_next = count_reg + COUNT_ONE;
        end else if (take && !push) begin
          count_next = count_reg - COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= COUNT_EMPTY;
        end else begin
          count_reg <= count_next;
        end
      end

      // Keys taken during reset or a flush are no bound, but they are replaced
      // one level per clock and no record can reach a level before that.
      always @(posedge clk) begin
        if (shift) begin
          head_record_reg <= tail_record_reg;
          key_time_reg <= tail_time;
        end else if (!hold) begin
          head_record_reg <= stamped;
          key_time_reg <= incoming_time;
        end
      end

      always @(posedge clk) begin
        if (space) begin
          tail_record_reg <= stamped;
        end
      end

      assign in_ready[input_index] = space;
      assign position_valid[P] = (count_reg != COUNT_EMPTY);
      assign position_record[P*MREC_WIDTH+:MREC_WIDTH] = head_record_reg;
      assign position_source[P*SOURCE_WIDTH+:SOURCE_WIDTH] = SOURCE;
      assign position_time[P*TIME_WIDTH+:TIME_WIDTH] = key_time_reg;
    end
  endgenerate

  // Root
  assign position_ready[0] = out_ready;
  assign out_valid = position_valid[0];
  assign out_record = position_record[0+:MREC_WIDTH];
  assign empty = !(|position_valid);
  assign unused_root_key = ^{position_source[0+:SOURCE_WIDTH], position_time[0+:TIME_WIDTH]};

endmodule
