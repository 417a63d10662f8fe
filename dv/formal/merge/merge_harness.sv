// Merge proof harness

`include "hl_defs.vh"

module merge_harness #(
    parameter logic [`HL_TIME_WIDTH-1:0] BASE = '0,
    localparam int CHANNELS = 4,
    localparam int INPUTS = CHANNELS + 1,
    localparam int OFFSET_WIDTH = 6
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic [             INPUTS-1:0] push,
    input logic [INPUTS*OFFSET_WIDTH-1:0] push_offset,
    input logic [INPUTS*OFFSET_WIDTH-1:0] mark_offset,
    input logic                           out_ready
);

  localparam int DEPTH = 4;
  localparam int MREC_WIDTH = `HL_MREC_WIDTH;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int SOURCE_WIDTH = `HL_SOURCE_WIDTH;
  localparam int SERIAL_WIDTH = 5;
  localparam int CHECK_WIDTH = 6;

  typedef logic [TIME_WIDTH-1:0] time_t;
  typedef logic [SOURCE_WIDTH-1:0] source_t;
  typedef logic [SERIAL_WIDTH-1:0] serial_t;
  typedef logic [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [TIME_WIDTH-1:0] distance_t;

  function automatic logic key_before(time_t a_time, source_t a_source, time_t b_time, source_t b_source);
    time_t difference;
    difference = a_time - b_time;
    return difference[TIME_WIDTH-1] || (a_time == b_time && a_source < b_source);
  endfunction

  logic [           INPUTS-1:0] in_valid;
  logic [           INPUTS-1:0] in_ready;
  logic [INPUTS*MREC_WIDTH-1:0] in_record;
  logic                         out_valid;
  logic [       MREC_WIDTH-1:0] out_record;
  logic                         empty;
  logic [INPUTS*TIME_WIDTH-1:0] watermark;

  hl_mrg #(
      .CHANNELS(CHANNELS)
  ) u_mrg (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_record   (in_record),
      .in_watermark(watermark),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_record  (out_record),
      .empty       (empty)
  );

  // Reset in the first step only
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_step);
    if (first_step) assume (!flush);
  end

  // Per input: a four-entry queue, the last pushed key time, the previous
  // watermark and the serial numbers of records pushed, entered and expected out
  offset_t       queue_offset    [INPUTS] [DEPTH];
  serial_t       queue_serial    [INPUTS] [DEPTH];
  logic    [2:0] queue_count     [INPUTS];
  offset_t       last_offset     [INPUTS];
  logic          has_last        [INPUTS];
  offset_t       previous_mark   [INPUTS];
  serial_t       pushed          [INPUTS];
  serial_t       entered         [INPUTS];
  serial_t       expected        [INPUTS];
  offset_t       floor_offset    [INPUTS];

  logic          out_fire;
  time_t         out_time;
  source_t       out_source;
  serial_t       out_serial;
  source_t       out_tag_source;
  logic          last_valid;
  time_t         last_out_time;
  source_t       last_out_source;

  for (genvar index = 0; index < INPUTS; index++) begin : g_input
    localparam source_t SOURCE = source_t'(index);

    localparam distance_t MARKER_DISTANCE = TIME_WIDTH'(0) - BASE;
    localparam logic MARKER_REACHABLE = MARKER_DISTANCE < (TIME_WIDTH'(1) << OFFSET_WIDTH);

    offset_t mark;
    offset_t push_key;
    time_t   head_time;
    serial_t head_serial;
    logic    enter;
    logic    accept;

    assign mark = mark_offset[index*OFFSET_WIDTH+:OFFSET_WIDTH];
    assign push_key = (index == 0) ? MARKER_DISTANCE[OFFSET_WIDTH-1:0] : push_offset[index*OFFSET_WIDTH+:OFFSET_WIDTH];
    assign floor_offset[index] = (has_last[index] && last_offset[index] > mark) ? last_offset[index] : mark;
    assign head_time = BASE + TIME_WIDTH'(queue_offset[index][0]);
    assign head_serial = queue_serial[index][0];
    assign enter = in_valid[index] && in_ready[index];
    assign accept = push[index];
    assign watermark[index*TIME_WIDTH+:TIME_WIDTH] = BASE + TIME_WIDTH'(mark);

    // Keep the watermark contract: watermarks never fall, and every push is
    // no earlier than the watermark and the previous push of its input
    always_comb begin
      if (!first_step) assume (mark >= previous_mark[index]);
      if (accept) begin
        assume (!first_step);
        assume (index != 0 || MARKER_REACHABLE);
        assume (queue_count[index] < 3'(DEPTH));
        assume (!flush);
        assume (push_key >= mark);
        if (has_last[index]) assume (push_key >= last_offset[index]);
      end
    end

    // Present the queue head, with its serial number and low time bits as a tag
    always_comb begin
      logic [MREC_WIDTH-1:0] record;
      record = '0;
      record[`HL_MREC_COUNT_LSB+:SERIAL_WIDTH] = head_serial;
      record[`HL_MREC_COUNT_LSB+SERIAL_WIDTH+:SOURCE_WIDTH] = SOURCE;
      record[`HL_MREC_COUNT_LSB+SERIAL_WIDTH+SOURCE_WIDTH+:CHECK_WIDTH] = head_time[CHECK_WIDTH-1:0];
      if (index == 0) begin
        record[`HL_REC_SPECIAL_BIT] = 1'b1;
        record[`HL_REC_KIND_MSB:`HL_REC_KIND_LSB] = `HL_KIND_ROLLOVER;
        record[SERIAL_WIDTH-1:0] = head_serial;
      end else begin
        record[`HL_REC_TIME_MSB:0] = head_time;
      end
      in_record[index*MREC_WIDTH+:MREC_WIDTH] = record;
    end

    assign in_valid[index] = (queue_count[index] != 0);

    // The channel queues empty with the merge, the rollover source keeps its own
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_count[index] <= '0;
        has_last[index] <= 1'b0;
        previous_mark[index] <= mark;
        pushed[index] <= '0;
        entered[index] <= '0;
        expected[index] <= '0;
      end else begin
        previous_mark[index] <= mark;

        if (flush && index != 0) begin
          queue_count[index] <= '0;
        end else begin
          for (int entry = 0; entry < DEPTH - 1; entry++) begin
            if (enter) begin
              queue_offset[index][entry] <= queue_offset[index][entry+1];
              queue_serial[index][entry] <= queue_serial[index][entry+1];
            end
          end
          if (accept) begin
            queue_offset[index][queue_count[index][1:0]-enter] <= push_key;
            queue_serial[index][queue_count[index][1:0]-enter] <= pushed[index];
          end
          queue_count[index] <= queue_count[index] + 3'(accept) - 3'(enter);
        end

        if (accept) begin
          pushed[index] <= pushed[index] + 1'b1;
          last_offset[index] <= push_key;
          has_last[index] <= 1'b1;
        end

        // A flush drops every record in the merge and in the channel queues
        if (flush) begin
          entered[index]  <= (index == 0) ? entered[index] + serial_t'(enter) : pushed[index];
          expected[index] <= (index == 0) ? entered[index] + serial_t'(enter) : pushed[index];
        end else begin
          entered[index]  <= entered[index] + serial_t'(enter);
          expected[index] <= expected[index] + serial_t'(out_fire && out_source == SOURCE);
        end
      end
    end

    // The head entering the merge carries the next serial number
`ifdef MERGE_DELIVERY
    always_comb begin
      if (!first_step && in_valid[index]) assert (head_serial == entered[index]);
    end
`endif

    // A record leaves only when it is not after any input's head
`ifdef MERGE_ORDER
    always_comb begin
      if (!first_step && out_valid && in_valid[index]) begin
        assert (!key_before(head_time, SOURCE, out_time, out_source));
      end
    end
`endif
  end

  // Decode the output
  assign out_fire = out_valid && out_ready;
  assign out_time = out_record[`HL_REC_SPECIAL_BIT] ? '0 : out_record[`HL_REC_TIME_MSB:0];
  assign out_source = out_record[`HL_REC_SPECIAL_BIT] ? `HL_SOURCE_ROLLOVER :
      source_t'(out_record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB]) + source_t'(1);
  assign out_serial = out_record[`HL_MREC_COUNT_LSB+:SERIAL_WIDTH];
  assign out_tag_source = out_record[`HL_MREC_COUNT_LSB+SERIAL_WIDTH+:SOURCE_WIDTH];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_valid <= 1'b0;
    end else if (out_fire) begin
      last_valid <= 1'b1;
      last_out_time <= out_time;
      last_out_source <= out_source;
    end
  end

  // Output order, and each record out exactly once and in its queue order
  always_comb begin
    if (!first_step && out_fire) begin
`ifdef MERGE_ORDER
      assert (!last_valid || !key_before(out_time, out_source, last_out_time, last_out_source));
`endif
`ifdef MERGE_DELIVERY
      assert (out_tag_source == out_source);
      assert (out_source < INPUTS);
      assert (out_serial == expected[out_source]);
      assert (expected[out_source] != entered[out_source]);
      assert (out_source == `HL_SOURCE_ROLLOVER ||
              out_record[`HL_MREC_COUNT_LSB+SERIAL_WIDTH+SOURCE_WIDTH+:CHECK_WIDTH] == out_time[CHECK_WIDTH-1:0]);
`endif
    end
  end

`ifdef MERGE_DELIVERY
  // The merge is empty exactly when every entered record has left
  always_comb begin
    logic occupied;
    occupied = 1'b0;
    for (int source = 0; source < INPUTS; source++) begin
      occupied = occupied || (expected[source] != entered[source]);
    end
    if (!first_step) assert (empty == !occupied);
  end
`endif

  // Lemmas that keep each step of the check local. Every entry in a node or
  // input buffer is no later than anything below it, including the input
  // queues and the floor under later pushes (the watermark or the last push,
  // whichever is later). The key of an empty position is stale for one clock
  // per level of height after reset or a flush, while no record can reach it.
  localparam int NODES = INPUTS - 1;
  localparam int POSITIONS = NODES + INPUTS;
  localparam int SETTLE = height(0) + 1;

  function automatic logic is_below(int upper, int lower);
    int position;
    position = lower;
    while (position > 0) begin
      position = (position - 1) / 2;
      if (position == upper) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int height(int position);
    int left;
    int right;
    if (position >= NODES) return 0;
    left  = height(2 * position + 1);
    right = height(2 * position + 2);
    return 1 + ((left > right) ? left : right);
  endfunction

  // Compare the low bits of the distance from the base only, which is exact
  // while both times are in the window, as the lemma below keeps them.
  function automatic logic key_no_later(time_t a_time, source_t a_source, time_t b_time, source_t b_source);
    distance_t a_distance;
    distance_t b_distance;
    a_distance = a_time - BASE;
    b_distance = b_time - BASE;
    return a_distance[OFFSET_WIDTH:0] < b_distance[OFFSET_WIDTH:0] ||
        (a_distance[OFFSET_WIDTH:0] == b_distance[OFFSET_WIDTH:0] && a_source <= b_source);
  endfunction

  function automatic logic in_window(time_t value);
    distance_t distance;
    distance = value - BASE;
    return distance < (TIME_WIDTH'(1) << OFFSET_WIDTH);
  endfunction

  function automatic source_t record_source(logic [MREC_WIDTH-1:0] record);
    return record[`HL_REC_SPECIAL_BIT] ? `HL_SOURCE_ROLLOVER :
        source_t'(record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB]) + source_t'(1);
  endfunction

  function automatic time_t offset_time(offset_t offset);
    return BASE + TIME_WIDTH'(offset);
  endfunction

  function automatic time_t record_time(logic [MREC_WIDTH-1:0] record);
    return record[`HL_REC_SPECIAL_BIT] ? '0 : record[`HL_REC_TIME_MSB:0];
  endfunction

  logic    [           2:0] settle;
  logic    [           1:0] position_count      [POSITIONS];
  time_t                    position_key_time   [POSITIONS];
  source_t                  position_key_source [POSITIONS];
  time_t                    position_tail_time  [POSITIONS];
  source_t                  position_tail_source[POSITIONS];
  logic    [MREC_WIDTH-1:0] position_head_record[POSITIONS];
  logic    [MREC_WIDTH-1:0] position_tail_record[POSITIONS];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      settle <= '0;
    end else if (settle != 3'(SETTLE)) begin
      settle <= settle + 1'b1;
    end
  end

  for (genvar node = 0; node < NODES; node++) begin : g_node_state
    assign position_count[node] = u_mrg.g_node[node].u_node.count_reg;
    assign position_key_time[node] = u_mrg.g_node[node].u_node.key_time_reg;
    assign position_key_source[node] = u_mrg.g_node[node].u_node.key_source_reg;
    assign position_tail_time[node] = record_time(u_mrg.g_node[node].u_node.tail_record_reg);
    assign position_tail_source[node] = u_mrg.g_node[node].u_node.tail_source_reg;
    assign position_head_record[node] = u_mrg.g_node[node].u_node.head_record_reg;
    assign position_tail_record[node] = u_mrg.g_node[node].u_node.tail_record_reg;
  end

  for (genvar index = 0; index < INPUTS; index++) begin : g_input_state
    assign position_count[NODES+index] = u_mrg.g_input[index].count_reg;
    assign position_key_time[NODES+index] = u_mrg.g_input[index].key_time_reg;
    assign position_key_source[NODES+index] = source_t'(index);
    assign position_tail_time[NODES+index] = record_time(u_mrg.g_input[index].tail_record_reg);
    assign position_tail_source[NODES+index] = source_t'(index);
    assign position_head_record[NODES+index] = u_mrg.g_input[index].head_record_reg;
    assign position_tail_record[NODES+index] = u_mrg.g_input[index].tail_record_reg;
  end

`ifdef MERGE_ORDER
  for (genvar upper = 0; upper < POSITIONS; upper++) begin : g_lemma
    logic key_live;
    logic tail_live;

    assign key_live  = !first_step && (position_count[upper] != 2'd0 || settle > 3'(height(upper)));
    assign tail_live = !first_step && position_count[upper] == 2'd2;

    always_comb begin
      if (!first_step) assert (position_count[upper] <= 2'd2);
      if (!first_step && position_count[upper] != 2'd0) begin
        assert (position_key_time[upper] == record_time(position_head_record[upper]));
        assert (position_key_source[upper] == record_source(position_head_record[upper]));
      end
      if (tail_live) assert (position_tail_source[upper] == record_source(position_tail_record[upper]));
      if (key_live) assert (in_window(position_key_time[upper]));
      if (tail_live) assert (in_window(position_tail_time[upper]));
      if (tail_live) begin
        assert (key_no_later(position_key_time[upper], position_key_source[upper], position_tail_time[upper],
                             position_tail_source[upper]));
      end
    end

    for (genvar lower = 0; lower < POSITIONS; lower++) begin : g_lower
      if (is_below(upper, lower)) begin : g_below
        always_comb begin
          if (key_live && position_count[lower] != 2'd0) begin
            assert (key_no_later(
                position_key_time[upper],
                position_key_source[upper],
                position_key_time[lower],
                position_key_source[lower]
            ));
          end
          if (tail_live && position_count[lower] != 2'd0) begin
            assert (key_no_later(
                position_tail_time[upper],
                position_tail_source[upper],
                position_key_time[lower],
                position_key_source[lower]
            ));
          end
        end
      end
    end

    for (genvar index = 0; index < INPUTS; index++) begin : g_queue
      if (upper == NODES + index || is_below(upper, NODES + index)) begin : g_below
        always_comb begin
          if (key_live) begin
            assert (key_no_later(position_key_time[upper], position_key_source[upper], offset_time(floor_offset[index]),
                                 source_t'(index)));
          end
          if (tail_live) begin
            assert (key_no_later(
                position_tail_time[upper],
                position_tail_source[upper],
                offset_time(
                    floor_offset[index]
                ),
                source_t'(index)
            ));
          end
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (key_live && entry < queue_count[index]) begin
              assert (key_no_later(
                  position_key_time[upper],
                  position_key_source[upper],
                  offset_time(
                      queue_offset[index][entry]
                  ),
                  source_t'(index)
              ));
            end
            if (tail_live && entry < queue_count[index]) begin
              assert (key_no_later(
                  position_tail_time[upper],
                  position_tail_source[upper],
                  offset_time(
                      queue_offset[index][entry]
                  ),
                  source_t'(index)
              ));
            end
          end
        end
      end
    end
  end

  // The last record out is no later than anything still to come
  for (genvar lower = 0; lower < POSITIONS; lower++) begin : g_last_position
    always_comb begin
      if (!first_step && last_valid && position_count[lower] != 2'd0) begin
        assert (key_no_later(last_out_time, last_out_source, position_key_time[lower], position_key_source[lower]));
      end
    end
  end

  for (genvar index = 0; index < INPUTS; index++) begin : g_last_queue
    always_comb begin
      if (!first_step && last_valid) begin
        assert (in_window(last_out_time));
        assert (key_no_later(last_out_time, last_out_source, offset_time(floor_offset[index]), source_t'(index)));
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (entry < queue_count[index]) begin
            assert (key_no_later(last_out_time, last_out_source, offset_time(queue_offset[index][entry]),
                                 source_t'(index)));
          end
        end
      end
    end
  end

  // The input queues are in order and no later than their floor
  for (genvar index = 0; index < INPUTS; index++) begin : g_queue_order
    always_comb begin
      if (!first_step) begin
        assert (queue_count[index] <= 3'(DEPTH));
        assert (queue_count[index] == '0 || has_last[index]);
        assert (!has_last[index] || last_offset[index] <= floor_offset[index]);
        assert (settle <= 3'(SETTLE));
      end
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (!first_step && entry < queue_count[index]) begin
          assert (queue_offset[index][entry] <= floor_offset[index]);
          if (entry + 1 < queue_count[index]) begin
            assert (queue_offset[index][entry] <= queue_offset[index][entry+1]);
          end
        end
      end
    end
  end
`endif

`ifdef MERGE_DELIVERY
  // Lemmas for delivery: records of one source sit on the path from its input
  // to the root, their serial numbers run on from the next one expected out,
  // and the input queue continues the run.
  function automatic logic on_path(int position, int index);
    return position == NODES + index || is_below(position, NODES + index);
  endfunction

  function automatic serial_t record_serial(logic [MREC_WIDTH-1:0] record);
    return record[`HL_MREC_COUNT_LSB+:SERIAL_WIDTH];
  endfunction

  function automatic logic record_tagged(logic [MREC_WIDTH-1:0] record);
    return record[`HL_MREC_COUNT_LSB+SERIAL_WIDTH+:SOURCE_WIDTH] == record_source(record) &&
        (record[`HL_REC_SPECIAL_BIT] ||
         record[`HL_MREC_COUNT_LSB+SERIAL_WIDTH+SOURCE_WIDTH+:CHECK_WIDTH] == record[CHECK_WIDTH-1:0]);
  endfunction

  for (genvar position = 0; position < POSITIONS; position++) begin : g_delivery_position
    always_comb begin
      logic head_placed;
      logic tail_placed;
      head_placed = 1'b0;
      tail_placed = 1'b0;
      for (int index = 0; index < INPUTS; index++) begin
        if (on_path(position, index)) begin
          head_placed = head_placed || record_source(position_head_record[position]) == source_t'(index);
          tail_placed = tail_placed || record_source(position_tail_record[position]) == source_t'(index);
        end
      end
      if (!first_step) assert (position_count[position] <= 2'd2);
      if (!first_step && position_count[position] != 2'd0) begin
        assert (head_placed);
        assert (record_tagged(position_head_record[position]));
        assert (position_key_source[position] == record_source(position_head_record[position]));
      end
      if (!first_step && position_count[position] == 2'd2) begin
        assert (tail_placed);
        assert (record_tagged(position_tail_record[position]));
        assert (position_tail_source[position] == record_source(position_tail_record[position]));
      end
    end
  end

  for (genvar index = 0; index < INPUTS; index++) begin : g_delivery_source
    localparam source_t SOURCE = source_t'(index);

    for (genvar position = 0; position < POSITIONS; position++) begin : g_position
      if (on_path(position, index)) begin : g_on_path
        always_comb begin
          serial_t above;
          above = expected[index];
          for (int upper = 0; upper < POSITIONS; upper++) begin
            if (is_below(upper, position)) begin
              above = above +
                  serial_t'(position_count[upper] != 2'd0 && record_source(position_head_record[upper]) == SOURCE);
              above = above +
                  serial_t'(position_count[upper] == 2'd2 && record_source(position_tail_record[upper]) == SOURCE);
            end
          end
          if (!first_step && position_count[position] != 2'd0 && record_source(
                  position_head_record[position]
              ) == SOURCE) begin
            assert (record_serial(position_head_record[position]) == above);
          end
          if (!first_step && position_count[position] == 2'd2 && record_source(
                  position_tail_record[position]
              ) == SOURCE) begin
            assert (record_serial(position_tail_record[position]) ==
                    above + serial_t'(record_source(position_head_record[position]) == SOURCE));
          end
        end
      end
    end

    always_comb begin
      serial_t total;
      total = expected[index];
      for (int position = 0; position < POSITIONS; position++) begin
        if (on_path(position, index)) begin
          total = total +
              serial_t'(position_count[position] != 2'd0 && record_source(position_head_record[position]) == SOURCE);
          total = total +
              serial_t'(position_count[position] == 2'd2 && record_source(position_tail_record[position]) == SOURCE);
        end
      end
      if (!first_step) begin
        assert (total == entered[index]);
        assert (pushed[index] == entered[index] + serial_t'(queue_count[index]));
        assert (queue_count[index] <= 3'(DEPTH));
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (entry < queue_count[index]) assert (queue_serial[index][entry] == entered[index] + serial_t'(entry));
        end
      end
    end
  end
`endif

endmodule
