// Bank start and stop pairing

`include "hl_defs.vh"
`include "hl_hst_defs.vh"

module hl_hst_pair #(
    parameter integer CHANNELS = 16
) (
    input                                clk,
    input                                rst_n,
    input                                flush,
    input                                restart,
    input  [  `HL_CHANNEL_WIDTH-1:0]     start_channel,
    input                                start_falling,
    input                                stop_rising,
    input                                stop_falling,
    input  [           CHANNELS-1:0]     stop_mask,
    input  [           CHANNELS-1:0]     take,
    input  [           CHANNELS-1:0]     event_falling,
    input  [CHANNELS*`HL_TIME_WIDTH-1:0] event_time,
    input  [     `HL_TIME_WIDTH-1:0]     horizon,
    output                               pair_valid,
    output [     `HL_TIME_WIDTH-1:0]     pair_stop,
    output [     `HL_TIME_WIDTH-1:0]     pair_start,
    output                               pair_no_start,
    output                               pair_tainted,
    output [                    4:0]     lost_step,
    output                               empty
);

  localparam integer TIME_WIDTH = `HL_TIME_WIDTH;
  localparam integer NEAR_WIDTH = `HL_HST_NEAR_WIDTH;
  localparam integer START_DEPTH = `HL_HST_START_DEPTH;
  localparam integer STOP_DEPTH = `HL_HST_STOP_DEPTH;
  localparam integer START_ENTRY_WIDTH = TIME_WIDTH + 3;
  localparam integer ENTRY_DROPPED = TIME_WIDTH + 2;
  localparam integer ENTRY_START = TIME_WIDTH + 1;
  localparam integer ENTRY_STOP = TIME_WIDTH;
  localparam integer STOP_LOW_WIDTH = TIME_WIDTH / 2;
  localparam [CHANNELS-1:0] LANE_ONE = 1;

  // Sign of a - b over NEAR_WIDTH bits. The borrow into the top bit comes
  // from a tree of bit compares, because synthesis builds a compare operator
  // as a ripple chain, which is too slow on the path from the heads to the
  // pops.
  function earlier;
    input [NEAR_WIDTH-1:0] a;
    input [NEAR_WIDTH-1:0] b;
    reg   [NEAR_WIDTH-2:0] less;
    reg   [NEAR_WIDTH-2:0] equal;
    integer                span;
    integer                position;
    begin
      less  = ~a[NEAR_WIDTH-2:0] & b[NEAR_WIDTH-2:0];
      equal = ~(a[NEAR_WIDTH-2:0] ^ b[NEAR_WIDTH-2:0]);
      for (span = 1; span < NEAR_WIDTH - 1; span = span * 2) begin
        for (position = NEAR_WIDTH - 2; position >= span; position = position - 1) begin
          less[position]  = less[position] || (equal[position] && less[position-span]);
          equal[position] = equal[position] && equal[position-span];
        end
      end
      earlier = a[NEAR_WIDTH-1] ^ b[NEAR_WIDTH-1] ^ less[NEAR_WIDTH-2];
    end
  endfunction

  // Start channel buffer
  wire                         start_lane_start;
  wire                         start_lane_stop;
  wire                         start_push;
  wire [START_ENTRY_WIDTH-1:0] start_push_data;
  wire                         start_pop;
  wire                         start_head_valid;
  wire [START_ENTRY_WIDTH-1:0] start_head;
  wire                         start_full;
  wire                         start_drop;
  wire                         start_empty;
  wire                         start_next_valid;
  wire [START_ENTRY_WIDTH-1:0] start_next;
  wire [START_ENTRY_WIDTH-1:0] start_last_head;
  wire [       TIME_WIDTH-1:0] head_time;
  wire                         head_start;
  wire                         head_stop;
  wire                         head_dropped;
  reg                          head_stop_done_reg;
  reg                          drop_pending_reg;

  // Latest start taken
  reg                          base_valid_reg;
  reg                          base_tainted_reg;
  reg  [       TIME_WIDTH-1:0] base_time_reg;
  wire                         base_tainted;

  // Order against the first unretired start
  wire [         CHANNELS-1:0] later_request;
  wire                         later_tainted;
  wire                         head_settled;
  wire                         retire;

  // Arbitration
  wire [         CHANNELS-1:0] request;
  wire [         CHANNELS-1:0] stop_request;
  wire [         CHANNELS-1:0] head_request;
  wire [         CHANNELS-1:0] stop_head_valid;
  wire [ CHANNELS*TIME_WIDTH-1:0] stop_head_time;
  wire [ CHANNELS*TIME_WIDTH-1:0] stop_last_head;
  wire [         CHANNELS-1:0] stop_drop;
  wire [         CHANNELS-1:0] stop_empty;
  reg  [         CHANNELS-1:0] above_reg;
  wire [         CHANNELS-1:0] request_now;
  wire [         CHANNELS-1:0] masked_now;
  wire [         CHANNELS-1:0] masked_later;
  wire [         CHANNELS-1:0] first_masked_now;
  wire [         CHANNELS-1:0] first_masked_later;
  wire [         CHANNELS-1:0] first_now;
  wire [         CHANNELS-1:0] first_later;
  wire [         CHANNELS-1:0] grant_now;
  wire [         CHANNELS-1:0] grant_later;
  wire [         CHANNELS-1:0] grant;
  wire [         CHANNELS-1:0] above_now;
  wire [         CHANNELS-1:0] above_later;
  wire                         any_grant;
  wire                         any_now;
  wire                         any_later;
  wire                         other_request;
  wire [         CHANNELS-1:0] below_start;
  wire                         start_wins;
  wire                         start_granted;
  reg  [   STOP_LOW_WIDTH-1:0] grant_time_now;
  reg  [   STOP_LOW_WIDTH-1:0] grant_time_later;
  reg  [         CHANNELS-1:0] stop_grant_reg;
  reg                          start_grant_reg;
  reg  [TIME_WIDTH-STOP_LOW_WIDTH-1:0] granted_high;
  wire [         CHANNELS-1:0] start_lane;
  integer                      lane;

  // Output
  reg                          pair_valid_reg;
  reg  [   STOP_LOW_WIDTH-1:0] pair_stop_reg;
  reg  [       TIME_WIDTH-1:0] pair_start_reg;
  reg                          pair_no_start_reg;
  reg                          pair_tainted_reg;
  reg  [           CHANNELS:0] drop_reg;
  reg  [                  4:0] lost_count;
  reg  [       TIME_WIDTH-1:0] start_time;
  wire                         start_take;
  wire                         start_edge_falling;

  assign start_lane = {{(CHANNELS - 1) {1'b0}}, 1'b1} << start_channel;

  // Sort the start channel's events into one buffer, in bus order
  always @(*) begin
    start_time = {TIME_WIDTH{1'b0}};
    for (lane = 0; lane < CHANNELS; lane = lane + 1) begin
      if (start_lane[lane]) begin
        start_time = event_time[lane*TIME_WIDTH+:TIME_WIDTH];
      end
    end
  end

  assign start_take = |(take & start_lane);
  assign start_edge_falling = |(event_falling & start_lane);
  assign start_lane_start = start_take && (start_edge_falling == start_falling);
  assign start_lane_stop = start_take && (|(stop_mask & start_lane)) &&
                           (start_edge_falling ? stop_falling : stop_rising);
  assign start_push = start_lane_start || start_lane_stop;
  assign start_push_data = {drop_pending_reg, start_lane_start, start_lane_stop, start_time};

  hl_hst_fifo #(
      .DEPTH          (START_DEPTH),
      .WIDTH          (START_ENTRY_WIDTH),
      .REGISTERED_HEAD(1)
  ) u_start_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (start_push),
      .push_data (start_push_data),
      .pop       (start_pop),
      .head_valid(start_head_valid),
      .head_data (start_head),
      .next_valid(start_next_valid),
      .next_data (start_next),
      .last_head_data(start_last_head),
      .full      (start_full),
      .drop      (start_drop),
      .empty     (start_empty)
  );

  assign head_time = start_head[TIME_WIDTH-1:0];
  assign head_start = start_head[ENTRY_START];
  assign head_stop = start_head[ENTRY_STOP] && !head_stop_done_reg;
  assign head_dropped = start_head[ENTRY_DROPPED];

  // Stop buffers of the other channels
  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_stop
      wire                  push;
      wire                  head_valid;
      wire [TIME_WIDTH-1:0] head_data;
      wire                  unused_next_valid;
      wire [TIME_WIDTH-1:0] unused_next_data;
      wire [TIME_WIDTH-1:0] last_head_data;
      wire                  unused_full;
      wire                  before_head;
      wire                  before_next;
      wire                  before_horizon;
      wire                  before_limit;
      wire                  before_later_limit;

      assign push = take[channel] && stop_mask[channel] && !start_lane[channel] &&
                    (event_falling[channel] ? stop_falling : stop_rising);

      hl_hst_fifo #(
          .DEPTH          (STOP_DEPTH),
          .WIDTH          (TIME_WIDTH),
          .REGISTERED_HEAD(1)
      ) u_stop_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (flush),
          .push      (push),
          .push_data (event_time[channel*TIME_WIDTH+:TIME_WIDTH]),
          .pop       (grant[channel] && !start_lane[channel]),
          .head_valid(head_valid),
          .head_data (head_data),
          .next_valid(unused_next_valid),
          .next_data (unused_next_data),
          .last_head_data(last_head_data),
          .full      (unused_full),
          .drop      (stop_drop[channel]),
          .empty     (stop_empty[channel])
      );

      // A stop before the first unretired start, or before the horizon when
      // no start waits, has every start it needs already retired. Compare
      // with each limit and pick the result, so the start counts select one
      // bit per lane and not the limits that feed every lane's compares. A
      // clock that retires the first start also drains a stop that lies
      // before the second one, so a start costs no drain clock.
      assign before_head = earlier(head_data[NEAR_WIDTH-1:0], head_time[NEAR_WIDTH-1:0]);
      assign before_next = earlier(head_data[NEAR_WIDTH-1:0], start_next[NEAR_WIDTH-1:0]);
      assign before_horizon = earlier(head_data[NEAR_WIDTH-1:0], horizon[NEAR_WIDTH-1:0]);
      assign before_limit = start_head_valid ? before_head : before_horizon;
      assign before_later_limit = start_next_valid ? before_next : before_horizon;
      assign stop_head_valid[channel] = head_valid;
      assign stop_head_time[channel*TIME_WIDTH+:TIME_WIDTH] = head_data;
      assign stop_last_head[channel*TIME_WIDTH+:TIME_WIDTH] = last_head_data;
      assign stop_request[channel] = head_valid && before_limit && !start_lane[channel];
      assign head_request[channel] = head_valid && before_head && !start_lane[channel];
      assign later_request[channel] = head_valid && before_later_limit && !start_lane[channel];

      // A clock that retires has no stop request, so the two terms never meet
      assign request_now[channel] = start_lane[channel] ? (start_head_valid && head_stop) : stop_request[channel];
      assign request[channel] = request_now[channel] || (retire && later_request[channel]);
    end
  endgenerate

  // Flag any stop before the first start. The retire and the start channel's
  // grant both need a valid first start, so they use the compare with it
  // directly and the valid flag's select stays off the path to the pop.
  assign other_request = |head_request;

  // Round robin over the requests, starting above the last grant. The first
  // request of each set is found with OR trees rather than a carry chain. The
  // stops of a retiring clock are arbitrated apart and picked by the retire
  // at the end, so the retire, which waits for every stop request, is off the
  // path through the round robin.
  assign masked_now   = request_now & above_reg;
  assign masked_later = later_request & above_reg;

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_first
      localparam [CHANNELS-1:0] BELOW = (LANE_ONE << channel) - LANE_ONE;

      assign first_masked_now[channel] = masked_now[channel] && !(|(masked_now & BELOW));
      assign first_now[channel] = request_now[channel] && !(|(request_now & BELOW));
      assign first_masked_later[channel] = masked_later[channel] && !(|(masked_later & BELOW));
      assign first_later[channel] = later_request[channel] && !(|(later_request & BELOW));
      assign above_now[channel] = (|masked_now) ? (|(masked_now & BELOW)) : (|(request_now & BELOW));
      assign above_later[channel] = (|masked_later) ? (|(masked_later & BELOW)) : (|(later_request & BELOW));
    end
  endgenerate

  assign grant_now   = (|masked_now) ? first_masked_now : first_now;
  assign grant_later = (|masked_later) ? first_masked_later : first_later;
  assign grant       = grant_now | ({CHANNELS{retire}} & grant_later);
  assign any_now     = |request_now;
  assign any_later   = |later_request;
  assign any_grant   = |request;

  // Pick the pointer by the retire last
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      above_reg <= {CHANNELS{1'b1}};
    end else if (retire) begin
      if (any_later) begin
        above_reg <= above_later;
      end
    end else if (any_now) begin
      above_reg <= above_now;
    end
  end

  // Select the low half of the granted stop in the clock of its grant. The
  // high half is selected in the next clock from the registered grant, when
  // the granted stop is still the last head of its buffer, because the bin
  // only registers that half in its first clock.
  always @(*) begin
    grant_time_now   = {STOP_LOW_WIDTH{1'b0}};
    grant_time_later = {STOP_LOW_WIDTH{1'b0}};
    for (lane = 0; lane < CHANNELS; lane = lane + 1) begin
      if (grant_now[lane]) begin
        grant_time_now = grant_time_now | (start_lane[lane] ? head_time[STOP_LOW_WIDTH-1:0] :
                                                              stop_head_time[lane*TIME_WIDTH+:STOP_LOW_WIDTH]);
      end
      if (grant_later[lane]) begin
        grant_time_later = grant_time_later | stop_head_time[lane*TIME_WIDTH+:STOP_LOW_WIDTH];
      end
    end
  end

  always @(posedge clk) begin
    stop_grant_reg  <= grant & ~start_lane;
    start_grant_reg <= |(grant & start_lane);
  end

  always @(*) begin
    granted_high = start_grant_reg ? start_last_head[TIME_WIDTH-1:STOP_LOW_WIDTH] :
                                     {(TIME_WIDTH - STOP_LOW_WIDTH) {1'b0}};
    for (lane = 0; lane < CHANNELS; lane = lane + 1) begin
      if (stop_grant_reg[lane]) begin
        granted_high = granted_high | stop_last_head[lane*TIME_WIDTH+STOP_LOW_WIDTH+:TIME_WIDTH-STOP_LOW_WIDTH];
      end
    end
  end

  // Retire the first start once settled and no waiting stop comes before it
  assign head_settled = earlier(head_time[NEAR_WIDTH-1:0], horizon[NEAR_WIDTH-1:0]);
  assign retire = start_head_valid && head_start && !head_stop && head_settled && !other_request;

  // Find the grant of a start channel stop from the stop requests alone. A
  // clock with such a request never retires, and the pop then does not wait
  // for the full arbitration.
  assign below_start = start_lane - LANE_ONE;
  assign start_wins = (|(above_reg & start_lane)) ? !(|(head_request & above_reg & below_start)) :
                      !(|(head_request & above_reg)) && !(|(head_request & below_start));
  assign start_granted = start_head_valid && head_stop && start_wins;
  assign start_pop = retire || (start_granted && !head_start);

  // A stop binned against the start before a dropped start may belong to the
  // dropped one, so it is marked for LOST
  assign base_tainted = base_tainted_reg || (start_head_valid ? head_dropped : drop_pending_reg);
  assign later_tainted = start_next_valid ? start_next[ENTRY_DROPPED] : drop_pending_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || restart) begin
      head_stop_done_reg <= 1'b0;
      drop_pending_reg   <= 1'b0;
      base_valid_reg     <= 1'b0;
      base_tainted_reg   <= 1'b0;
    end else begin
      if (start_pop) begin
        head_stop_done_reg <= 1'b0;
      end else if (start_granted) begin
        head_stop_done_reg <= 1'b1;
      end

      if (start_drop && start_lane_start) begin
        drop_pending_reg <= 1'b1;
      end else if (start_push && !start_drop) begin
        drop_pending_reg <= 1'b0;
      end

      if (retire) begin
        base_valid_reg   <= 1'b1;
        base_tainted_reg <= 1'b0;
      end else if (start_pop && head_dropped) begin
        base_tainted_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      base_time_reg <= head_time;
    end
  end

  // Register the drops ahead of their count, because a drop is decided late
  // in the clock by the grant
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drop_reg <= {(CHANNELS + 1) {1'b0}};
    end else begin
      drop_reg <= {start_drop && start_lane_stop, stop_drop};
    end
  end

  // Count the drops of the clock before
  always @(*) begin
    lost_count = 5'd0;
    for (lane = 0; lane <= CHANNELS; lane = lane + 1) begin
      lost_count = lost_count + {4'd0, drop_reg[lane]};
    end
  end

  // Register the pair
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= any_grant;
    end
  end

  // Pick the pair by the retire last. A retiring clock has no request of
  // its own, so only the stops after the retired start can be granted in it.
  always @(posedge clk) begin
    if (retire) begin
      if (any_later) begin
        pair_stop_reg     <= grant_time_later;
        pair_start_reg    <= head_time;
        pair_no_start_reg <= 1'b0;
        pair_tainted_reg  <= later_tainted;
      end
    end else if (any_now) begin
      pair_stop_reg     <= grant_time_now;
      pair_start_reg    <= base_time_reg;
      pair_no_start_reg <= !base_valid_reg;
      pair_tainted_reg  <= base_tainted;
    end
  end

  assign pair_valid    = pair_valid_reg;
  assign pair_stop     = {granted_high, pair_stop_reg};
  assign pair_start    = pair_start_reg;
  assign pair_no_start = pair_no_start_reg;
  assign pair_tainted  = pair_tainted_reg;
  assign lost_step     = lost_count;
  assign empty         = start_empty && (&stop_empty) && !pair_valid_reg && !(|drop_reg);

  wire unused_pair = ^{start_next[ENTRY_START:NEAR_WIDTH], start_full, stop_head_valid,
                       start_last_head[ENTRY_DROPPED:TIME_WIDTH], start_last_head[STOP_LOW_WIDTH-1:0],
                       stop_last_head,
                       horizon[TIME_WIDTH-1:NEAR_WIDTH]};

endmodule
