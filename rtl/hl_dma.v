// Stream writer

`include "hl_defs.vh"

module hl_dma #(
    parameter integer BUFFER_BLOCKS = 8
) (
    input                                clk,
    input                                rst_n,
    input                                in_valid,
    output                               in_ready,
    input      [     `HL_MREC_WIDTH-1:0] in_record,
    output                               m_axi_awvalid,
    input                                m_axi_awready,
    output     [   `HL_AXI_ID_WIDTH-1:0] m_axi_awid,
    output     [ `HL_AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output     [                    7:0] m_axi_awlen,
    output     [                    2:0] m_axi_awsize,
    output     [                    1:0] m_axi_awburst,
    output                               m_axi_awlock,
    output     [                    3:0] m_axi_awcache,
    output     [                    2:0] m_axi_awprot,
    output     [                    3:0] m_axi_awqos,
    output                               m_axi_wvalid,
    input                                m_axi_wready,
    output     [ `HL_AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output     [ `HL_AXI_STRB_WIDTH-1:0] m_axi_wstrb,
    output                               m_axi_wlast,
    input                                m_axi_bvalid,
    output                               m_axi_bready,
    input      [   `HL_AXI_ID_WIDTH-1:0] m_axi_bid,
    input      [                    1:0] m_axi_bresp,
    input                                enable,
    input                                flush,
    input                                compress,
    input      [ `HL_AXI_ADDR_WIDTH-1:0] ring_base,
    input      [                    4:0] ring_size,
    input      [ `HL_POINTER_WIDTH-1:0] ring_tail,
    input      [ `HL_POINTER_WIDTH-1:0] irq_threshold,
    input      [ `HL_POINTER_WIDTH-1:0] irq_timer,
    input      [ `HL_POINTER_WIDTH-1:0] flush_timeout,
    input                                soft_reset,
    output                               soft_reset_done,
    output     [ `HL_POINTER_WIDTH-1:0] ring_head,
    output                               running,
    output                               stopped,
    output     [                    1:0] error_response,
    output                               outstanding_none,
    output                               empty,
    output     [ `HL_AXI_ADDR_WIDTH-1:0] error_address,
    output                               threshold_event,
    output                               timer_event,
    output                               error_event
);

  // Sizes
  localparam integer POINTER_WIDTH = `HL_POINTER_WIDTH;
  localparam integer RECORD_WIDTH = `HL_RECORD_WIDTH;
  localparam integer BLOCK_RECORDS = `HL_BURST_RECORDS;
  localparam integer BLOCK_BITS = $clog2(BLOCK_RECORDS);
  localparam integer BLOCK_INDEX_BITS = $clog2(BUFFER_BLOCKS);
  localparam integer BUFFER_RECORDS = BUFFER_BLOCKS * BLOCK_RECORDS;
  localparam integer POSITION_WIDTH = $clog2(BUFFER_RECORDS);
  localparam integer BEAT_ADDR_WIDTH = POSITION_WIDTH - 1;
  localparam integer LEVEL_WIDTH = POSITION_WIDTH + 1;
  localparam integer BURST_COUNT_WIDTH = BLOCK_BITS + 1;
  localparam integer MAX_BURSTS = `HL_MAX_BURSTS;
  localparam integer BURST_INDEX_WIDTH = $clog2(MAX_BURSTS);
  localparam integer OUTSTANDING_WIDTH = BURST_INDEX_WIDTH + 1;
  localparam integer BYTE_SHIFT = 3;
  localparam integer BEAT_INDEX_WIDTH = BLOCK_BITS - 1;
  localparam integer OVERFLOW_PAD_WIDTH = `HL_REC_SP_CHANNEL_LSB - `HL_LOSS_COUNT_WIDTH;
  localparam integer HALF_POINTER_WIDTH = POINTER_WIDTH / 2;

  // Fixed AXI attributes
  localparam [2:0] AXI_SIZE_16_BYTES = 3'b100;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  localparam [BURST_COUNT_WIDTH-1:0] FULL_BURST = BLOCK_RECORDS[BURST_COUNT_WIDTH-1:0];
  localparam [OUTSTANDING_WIDTH-1:0] OUTSTANDING_MAX = MAX_BURSTS[OUTSTANDING_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_WIDTH-1:0] LEVEL_TWO = 2;
  localparam [BURST_COUNT_WIDTH-1:0] LIST_COUNT_ONE = 1;

  integer bit_index;

  // Subtract two pointers as 16-bit halves. The upper half is formed for both borrows and
  // the lower borrow picks one, which halves the carry chain of a plain 32-bit subtract.
  function [POINTER_WIDTH-1:0] pointer_difference;
    input [POINTER_WIDTH-1:0] minuend;
    input [POINTER_WIDTH-1:0] subtrahend;
    reg [HALF_POINTER_WIDTH:0] low_difference;
    reg [POINTER_WIDTH-HALF_POINTER_WIDTH-1:0] high_difference;
    reg [POINTER_WIDTH-HALF_POINTER_WIDTH-1:0] high_difference_borrowed;
    begin
      low_difference = {1'b0, minuend[HALF_POINTER_WIDTH-1:0]} - {1'b0, subtrahend[HALF_POINTER_WIDTH-1:0]};
      high_difference = minuend[POINTER_WIDTH-1:HALF_POINTER_WIDTH] - subtrahend[POINTER_WIDTH-1:HALF_POINTER_WIDTH];
      high_difference_borrowed = minuend[POINTER_WIDTH-1:HALF_POINTER_WIDTH] +
                                 ~subtrahend[POINTER_WIDTH-1:HALF_POINTER_WIDTH];
      pointer_difference = {low_difference[HALF_POINTER_WIDTH] ? high_difference_borrowed : high_difference,
                            low_difference[HALF_POINTER_WIDTH-1:0]};
    end
  endfunction

  // Ring geometry and free-running clock count

  reg  [     POINTER_WIDTH-1:0] ring_mask_reg;
  reg  [     POINTER_WIDTH-1:0] ring_mask_next;
  reg  [`HL_AXI_ADDR_WIDTH-1:0] ring_base_reg;
  reg  [     POINTER_WIDTH-1:0] now_reg;
  wire [     POINTER_WIDTH-1:0] now_next;
  wire [`HL_AXI_ADDR_WIDTH-1:0] byte_mask;

  // Decode the record mask of the ring, R - 1
  always @* begin
    for (bit_index = 0; bit_index < POINTER_WIDTH; bit_index = bit_index + 1) begin
      ring_mask_next[bit_index] = (bit_index + BYTE_SHIFT) < ring_size;
    end
  end

  assign now_next = now_reg + 1'b1;
  assign byte_mask = {{(`HL_AXI_ADDR_WIDTH - POINTER_WIDTH - BYTE_SHIFT) {1'b0}}, ring_mask_reg, {BYTE_SHIFT{1'b1}}};

  // Register the ring settings, which change only while the writer is idle
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_mask_reg <= {POINTER_WIDTH{1'b0}};
      ring_base_reg <= {`HL_AXI_ADDR_WIDTH{1'b0}};
      now_reg <= {POINTER_WIDTH{1'b0}};
    end else begin
      ring_mask_reg <= ring_mask_next;
      ring_base_reg <= ring_base & ~byte_mask;
      now_reg <= now_next;
    end
  end

  // Control state

  reg  resetting_reg;
  reg  reset_done_reg;
  wire reset_finish;

  // Encoder handshake

  wire                    cmp_in_ready;
  wire                    cmp_idle;
  wire                    cmp_released;
  wire                    cmp_release;
  wire                    cmp_out_0_valid;
  wire                    cmp_out_1_valid;
  wire [RECORD_WIDTH-1:0] cmp_out_0_record;
  wire [RECORD_WIDTH-1:0] cmp_out_1_record;
  wire [             1:0] cmp_out_saved;
  wire [             1:0] cmp_held_count;
  wire                     cmp_oldest_valid;
  wire [POINTER_WIDTH-1:0] cmp_oldest_stamp;
  wire                    buffer_in_ready;

  // Input expansion and staging

  reg                     stage_valid_reg;
  reg                     stage_pair_reg;
  reg  [RECORD_WIDTH-1:0] stage_first_reg;
  reg  [RECORD_WIDTH-1:0] stage_second_reg;
  reg  [POINTER_WIDTH-1:0] stage_stamp_reg;
  wire                    in_fire;
  wire                    in_loss;
  wire                    in_pair;
  wire [RECORD_WIDTH-1:0] in_tag;
  wire [RECORD_WIDTH-1:0] in_overflow;
  wire [ LEVEL_WIDTH-1:0] in_count;
  wire [ LEVEL_WIDTH-1:0] stage_count;
  wire [ LEVEL_WIDTH-1:0] buffer_in_count;

  assign in_fire = in_valid && in_ready;
  assign in_loss = in_record[`HL_MREC_LOSS_BIT];
  assign in_pair = in_loss && !in_record[`HL_MREC_TAGLESS_BIT];
  assign in_tag = in_record[`HL_MREC_RECORD_MSB:0];
  assign in_overflow = {
    1'b1,
    `HL_KIND_OVERFLOW,
    in_record[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB],
    {OVERFLOW_PAD_WIDTH{1'b0}},
    in_record[`HL_MREC_COUNT_MSB:`HL_MREC_COUNT_LSB]
  };
  assign in_count = !in_fire ? {LEVEL_WIDTH{1'b0}} : in_pair ? LEVEL_TWO : LEVEL_ONE;
  assign stage_count = !cmp_out_0_valid ? {LEVEL_WIDTH{1'b0}} : cmp_out_1_valid ? LEVEL_TWO : LEVEL_ONE;

  // Give back the slots that coded records saved, so the level counts ring records
  assign buffer_in_count = in_count - {{(LEVEL_WIDTH - 2) {1'b0}}, cmp_out_saved};
  assign in_ready = buffer_in_ready && cmp_in_ready;

  // Stage the accepted entry as one or two records
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_pair_reg <= 1'b0;
    end else begin
      stage_valid_reg <= in_fire || (stage_valid_reg && !cmp_in_ready);
      stage_pair_reg <= in_fire ? in_pair : stage_pair_reg;
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      stage_first_reg <= in_loss ? in_overflow : in_tag;
      stage_second_reg <= in_tag;
      stage_stamp_reg <= now_next;
    end
  end

  // Encoder between the intake and the assembly buffer

  hl_cmp #(
      .STAMP_WIDTH(POINTER_WIDTH)
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (soft_reset || resetting_reg),
      .compress    (compress),
      .release_held(cmp_release),
      .in_0_valid  (stage_valid_reg),
      .in_0_record (stage_first_reg),
      .in_1_valid  (stage_valid_reg && stage_pair_reg),
      .in_1_record (stage_second_reg),
      .in_time     (stage_second_reg[`HL_REC_TIME_MSB:0]),
      .in_stamp    (stage_stamp_reg),
      .in_ready    (cmp_in_ready),
      .out_0_valid (cmp_out_0_valid),
      .out_0_record(cmp_out_0_record),
      .out_1_valid (cmp_out_1_valid),
      .out_1_record(cmp_out_1_record),
      .out_saved   (cmp_out_saved),
      .released    (cmp_released),
      .held_count  (cmp_held_count),
      .oldest_valid(cmp_oldest_valid),
      .oldest_stamp(cmp_oldest_stamp),
      .idle        (cmp_idle)
  );

  // Assembly buffer and input ready

  wire                         read_enable;
  wire [  BEAT_ADDR_WIDTH-1:0] read_addr;
  wire [BURST_COUNT_WIDTH-1:0] beat_records;
  wire [     RECORD_WIDTH-1:0] low_read_data;
  wire [     RECORD_WIDTH-1:0] high_read_data;
  wire [ BLOCK_INDEX_BITS-1:0] next_block_index;
  wire [    POINTER_WIDTH-1:0] next_block_time;

  hl_dma_buffer #(
      .BUFFER_BLOCKS    (BUFFER_BLOCKS),
      .BLOCK_INDEX_BITS (BLOCK_INDEX_BITS),
      .POSITION_WIDTH   (POSITION_WIDTH),
      .BEAT_ADDR_WIDTH  (BEAT_ADDR_WIDTH),
      .LEVEL_WIDTH      (LEVEL_WIDTH),
      .BURST_COUNT_WIDTH(BURST_COUNT_WIDTH)
  ) u_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (reset_finish),
      .soft_reset      (soft_reset),
      .resetting       (resetting_reg),
      .in_ready        (buffer_in_ready),
      .in_count        (buffer_in_count),
      .stage_valid     (cmp_out_0_valid),
      .stage_pair      (cmp_out_1_valid),
      .stage_first     (cmp_out_0_record),
      .stage_second    (cmp_out_1_record),
      .stage_count     (stage_count[POSITION_WIDTH-1:0]),
      .now             (now_reg),
      .next_block_index(next_block_index),
      .next_block_time (next_block_time),
      .read_enable     (read_enable),
      .read_addr       (read_addr),
      .read_records    (beat_records),
      .low_read_data   (low_read_data),
      .high_read_data  (high_read_data)
  );

  // Burst issue

  reg  [    POINTER_WIDTH-1:0] issue_pointer_reg;
  reg  [POINTER_WIDTH-BLOCK_BITS-1:0] issue_block_after_reg;
  reg  [BURST_COUNT_WIDTH-1:0] to_block_end_reg;
  reg  [BURST_COUNT_WIDTH-1:0] to_block_end_next;
  reg  [      LEVEL_WIDTH-1:0] waiting_reg;
  reg  [      LEVEL_WIDTH-1:0] waiting_next;
  reg  [      LEVEL_WIDTH-1:0] flush_records_reg;
  reg  [      LEVEL_WIDTH-1:0] flush_records_next;
  reg                          flush_all_reg;
  wire [      LEVEL_WIDTH-1:0] flush_records;
  reg  [    POINTER_WIDTH-1:0] tail_reg;
  reg  [    POINTER_WIDTH-1:0] distance_reg;
  reg                          distance_fresh_reg;
  reg  [BURST_COUNT_WIDTH-1:0] room_reg;
  reg                          room_fresh_reg;
  reg                          awvalid_reg;
  reg  [`HL_AXI_ADDR_WIDTH-1:0] awaddr_reg;
  reg  [ BEAT_INDEX_WIDTH-1:0] awlen_reg;
  reg  [    POINTER_WIDTH-1:0] oldest_time_reg;
  reg  [    POINTER_WIDTH-1:0] age_reg;
  reg                          age_fresh_reg;
  reg                          expired_reg;
  wire [       BLOCK_BITS-1:0] issue_offset;
  wire [      LEVEL_WIDTH-1:0] block_end_wide;
  wire                         block_complete;
  wire                         block_overrun;
  wire [BURST_COUNT_WIDTH-1:0] burst_count;
  wire                         burst_fits;
  wire [       BLOCK_BITS-1:0] partial_end_offset;
  wire [       BLOCK_BITS-1:0] burst_end_offset;
  wire [ BEAT_INDEX_WIDTH-1:0] burst_last_beat;
  wire                         burst_wanted;
  wire                         burst_allowed;
  wire                         issue;
  wire [    POINTER_WIDTH-1:0] issue_pointer_after;
  wire [      LEVEL_WIDTH-1:0] waiting_arrived;
  wire [      LEVEL_WIDTH-1:0] waiting_issued;
  wire [      LEVEL_WIDTH-1:0] flush_after_block;
  wire                         oldest_start;
  wire                         oldest_restart;
  wire [    POINTER_WIDTH-1:0] oldest_time_issued;
  wire [    POINTER_WIDTH-1:0] oldest_time_held;
  wire                         distance_inside;
  wire                         distance_near_end;
  wire [BURST_COUNT_WIDTH-1:0] room_next;
  wire                         aw_fire;
  wire                         error_arriving;
  wire [OUTSTANDING_WIDTH-1:0] outstanding;

  // Choose the burst: the rest of the block when it is complete, else every waiting record
  assign issue_offset = issue_pointer_reg[BLOCK_BITS-1:0];
  assign block_end_wide = {{(LEVEL_WIDTH - BURST_COUNT_WIDTH) {1'b0}}, to_block_end_reg};
  assign block_complete = waiting_reg >= block_end_wide;
  assign block_overrun = waiting_reg > block_end_wide;
  assign burst_count = block_complete ? to_block_end_reg : waiting_reg[BURST_COUNT_WIDTH-1:0];
  assign partial_end_offset = issue_offset + waiting_reg[BLOCK_BITS-1:0];
  assign burst_end_offset = block_complete ? {BLOCK_BITS{1'b0}} : partial_end_offset;
  assign burst_last_beat = burst_end_offset[BLOCK_BITS-1:1] - {{(BEAT_INDEX_WIDTH - 1) {1'b0}}, burst_end_offset[0] == 1'b0};

  assign burst_wanted = block_complete ||
                        ((waiting_reg != {LEVEL_WIDTH{1'b0}}) &&
                         ((flush_records != {LEVEL_WIDTH{1'b0}}) || (expired_reg && cmp_idle)));

  // Issue only with the room computed from the current issue pointer, and not behind an error response
  assign burst_allowed = enable && !stopped && !error_arriving && !resetting_reg && !awvalid_reg &&
                         room_fresh_reg &&
                         (outstanding != OUTSTANDING_MAX) && burst_fits;
  assign issue = burst_wanted && burst_allowed;

  // Compare both burst lengths with the room, then pick by the block end. A partial burst
  // is shorter than the rest of its block, so its count fits the narrow width.
  assign burst_fits = block_complete ? (to_block_end_reg <= room_reg)
                                     : (waiting_reg[BURST_COUNT_WIDTH-1:0] <= room_reg);

  // Take the next block from its register. It is current whenever a burst can issue, because
  // room_fresh_reg stays low for two clocks after each issue.
  assign issue_pointer_after = block_complete ? {issue_block_after_reg, {BLOCK_BITS{1'b0}}}
                                              : {issue_pointer_reg[POINTER_WIDTH-1:BLOCK_BITS], burst_end_offset};
  assign next_block_index = issue_block_after_reg[BLOCK_INDEX_BITS-1:0];

  // Count records waiting for a burst, with the issue decision last. A partial burst takes
  // every waiting record, so only the staged ones are left after it.
  assign waiting_arrived = waiting_reg + stage_count;
  assign waiting_issued = block_complete ? waiting_arrived - block_end_wide : stage_count;

  always @* begin
    waiting_next = issue ? waiting_issued : waiting_arrived;
  end

  // Track the records a flush command still has to write. A partial burst takes every waiting
  // record, so only a burst to the end of its block can leave some. A flush takes the waiting
  // count in the next clock from the register, which keeps the issue decision and the waiting
  // sum off the path into the flush count.
  assign flush_records = flush_all_reg ? waiting_reg : flush_records_reg;
  assign flush_after_block = (flush_records > block_end_wide) ? flush_records - block_end_wide
                                                              : {LEVEL_WIDTH{1'b0}};

  // A flush or timeout with records in the encoder first asks it to write its held tags,
  // and covers the waiting records once those have come out. The request waits while the
  // encoder holds off the stage, so the stage's records are written ahead of the release.
  reg  release_wait_reg;
  reg  release_pending_reg;
  wire flush_direct;
  wire timeout_release;
  wire release_asked;
  wire flush_now;

  assign flush_direct = flush && (stopped || (cmp_idle && !compress));
  assign timeout_release = expired_reg && !cmp_idle && !release_wait_reg && !stopped &&
                           (flush_records == {LEVEL_WIDTH{1'b0}});
  assign release_asked = (flush && !flush_direct) || timeout_release;
  assign cmp_release = (release_asked || release_pending_reg) && (!stage_valid_reg || cmp_in_ready);
  assign flush_now = flush_direct || cmp_released;

  always @(posedge clk) begin
    if (!rst_n || reset_finish) begin
      release_wait_reg <= 1'b0;
      release_pending_reg <= 1'b0;
    end else begin
      if (release_asked) begin
        release_wait_reg <= 1'b1;
      end else if (cmp_released) begin
        release_wait_reg <= 1'b0;
      end
      release_pending_reg <= (release_asked || release_pending_reg) && !cmp_release;
    end
  end

  always @* begin
    if (issue) begin
      flush_records_next = block_complete ? flush_after_block : {LEVEL_WIDTH{1'b0}};
    end else begin
      flush_records_next = flush_records;
    end
  end

  // Keep the records left in the block in step with the issue pointer
  always @* begin
    if (!issue) begin
      to_block_end_next = to_block_end_reg;
    end else if (block_complete) begin
      to_block_end_next = FULL_BURST;
    end else begin
      to_block_end_next = to_block_end_reg - waiting_reg[BURST_COUNT_WIDTH-1:0];
    end
  end

  // Room before the tail in records, saturated at a full burst. The tail is registered
  // before the subtract to keep the port delay off the carry chain, and a stale tail only
  // lets a burst go later.
  assign distance_inside = (distance_reg & ~ring_mask_reg) == {POINTER_WIDTH{1'b0}};
  assign distance_near_end = &(distance_reg[POINTER_WIDTH-1:BLOCK_BITS] | ~ring_mask_reg[POINTER_WIDTH-1:BLOCK_BITS]);
  assign room_next = !distance_inside ? {BURST_COUNT_WIDTH{1'b0}} :
                     distance_near_end ? FULL_BURST - {1'b0, distance_reg[BLOCK_BITS-1:0]} : FULL_BURST;

  always @(posedge clk) begin
    if (!rst_n || reset_finish) begin
      issue_pointer_reg <= {POINTER_WIDTH{1'b0}};
      issue_block_after_reg <= {{(POINTER_WIDTH - BLOCK_BITS - 1) {1'b0}}, 1'b1};
      to_block_end_reg <= FULL_BURST;
      waiting_reg <= {LEVEL_WIDTH{1'b0}};
      flush_records_reg <= {LEVEL_WIDTH{1'b0}};
      flush_all_reg <= 1'b0;
      distance_fresh_reg <= 1'b0;
      room_fresh_reg <= 1'b0;
      room_reg <= {BURST_COUNT_WIDTH{1'b0}};
      tail_reg <= {POINTER_WIDTH{1'b0}};
      distance_reg <= {POINTER_WIDTH{1'b0}};
    end else begin
      if (issue) begin
        issue_pointer_reg <= issue_pointer_after;
      end
      issue_block_after_reg <= issue_pointer_reg[POINTER_WIDTH-1:BLOCK_BITS] + 1'b1;
      to_block_end_reg <= to_block_end_next;
      waiting_reg <= waiting_next;
      flush_records_reg <= flush_records_next;
      flush_all_reg <= flush_now;
      tail_reg <= ring_tail;
      distance_reg <= pointer_difference(issue_pointer_reg, tail_reg);
      distance_fresh_reg <= !issue;
      room_reg <= room_next;
      room_fresh_reg <= distance_fresh_reg && !issue;
    end
  end

  // Age of the oldest waiting record, which restarts when a burst takes it. The next oldest
  // time is formed for both outcomes, so the issue decision drives only the last select.
  // Records inside the encoder wait like the others, from the clock they entered the stage.
  // After a burst the encoder's output, held tags and queue and then the stage keep their own
  // stamps, because a tag can stay held for as long as a burst is blocked.
  wire records_inside;

  assign records_inside = (waiting_reg != {LEVEL_WIDTH{1'b0}}) || !cmp_idle;
  assign oldest_start = !records_inside && stage_valid_reg;
  assign oldest_restart = issue || oldest_start;
  assign oldest_time_issued = block_overrun ? next_block_time :
                              cmp_oldest_valid ? cmp_oldest_stamp :
                              stage_valid_reg ? stage_stamp_reg : now_reg;
  assign oldest_time_held = oldest_start ? now_reg : oldest_time_reg;

  always @(posedge clk) begin
    if (!rst_n || reset_finish) begin
      age_reg <= {POINTER_WIDTH{1'b0}};
      age_fresh_reg <= 1'b0;
      expired_reg <= 1'b0;
    end else begin
      age_reg <= pointer_difference(now_reg, oldest_time_reg);
      age_fresh_reg <= !oldest_restart && records_inside;
      expired_reg <= !oldest_restart && age_fresh_reg && (flush_timeout != {POINTER_WIDTH{1'b0}}) &&
                     (age_reg >= flush_timeout);
    end
  end

  // The time is read only while the age is fresh, which needs a start or a restart first,
  // so it takes no reset. That keeps the reset off the end of the restart select.
  always @(posedge clk) begin
    oldest_time_reg <= issue ? oldest_time_issued : oldest_time_held;
  end

  // Present the write address of each issued burst
  assign aw_fire = awvalid_reg && m_axi_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (issue) begin
      awvalid_reg <= 1'b1;
    end else if (aw_fire) begin
      awvalid_reg <= 1'b0;
    end
  end

  // Load the address while the channel is free rather than on the issue, to keep the issue
  // decision's fan-out small. The value of the issue clock is the one presented.
  always @(posedge clk) begin
    if (!awvalid_reg) begin
      awaddr_reg <= ring_base_reg | ({{(`HL_AXI_ADDR_WIDTH - POINTER_WIDTH) {1'b0}}, issue_pointer_reg} << BYTE_SHIFT & byte_mask);
      awlen_reg <= burst_last_beat - issue_offset[BLOCK_BITS-1:1];
    end
  end

  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid = {`HL_AXI_ID_WIDTH{1'b0}};
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {{(8 - BEAT_INDEX_WIDTH) {1'b0}}, awlen_reg};
  assign m_axi_awsize = AXI_SIZE_16_BYTES;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE_BUFFERABLE;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'b0000;

  // Burst list, read once by the data engine and once by the response side

  reg  [BURST_COUNT_WIDTH-1:0] burst_list_reg[0:MAX_BURSTS-1];
  reg  [BURST_INDEX_WIDTH-1:0] list_write_reg;
  reg  [BURST_INDEX_WIDTH-1:0] list_data_reg;
  reg  [BURST_INDEX_WIDTH-1:0] list_response_reg;
  reg  [OUTSTANDING_WIDTH-1:0] data_pending_reg;
  reg                          data_pending_any_reg;
  reg                          data_many_next_reg;
  wire [BURST_INDEX_WIDTH-1:0] list_data_next;
  wire                         data_start;
  wire                         response_taken;
  wire [OUTSTANDING_WIDTH-1:0] data_pending_up;
  wire [OUTSTANDING_WIDTH-1:0] data_pending_down;

  // Form both counts ahead so the issue decision only selects
  assign list_data_next = list_data_reg + {{(BURST_INDEX_WIDTH - 1) {1'b0}}, data_start};
  assign data_pending_up = data_pending_reg + 1'b1;
  assign data_pending_down = data_pending_reg - 1'b1;

  always @(posedge clk) begin
    if (issue) begin
      burst_list_reg[list_write_reg] <= burst_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || reset_finish) begin
      list_write_reg <= {BURST_INDEX_WIDTH{1'b0}};
      list_data_reg <= {BURST_INDEX_WIDTH{1'b0}};
      list_response_reg <= {BURST_INDEX_WIDTH{1'b0}};
      data_pending_reg <= {OUTSTANDING_WIDTH{1'b0}};
      data_pending_any_reg <= 1'b0;
      data_many_next_reg <= 1'b0;
    end else begin
      // Tell the data engine a clock ahead whether a burst waits for it and whether that
      // burst has more than one record, from the list as the issue of this clock leaves it
      data_pending_any_reg <= issue || (data_pending_reg > {{(OUTSTANDING_WIDTH - 1) {1'b0}}, data_start});
      data_many_next_reg <= (issue && list_write_reg == list_data_next) ? (burst_count > LIST_COUNT_ONE) :
                                                                          (burst_list_reg[list_data_next] > LIST_COUNT_ONE);
      if (issue) begin
        list_write_reg <= list_write_reg + 1'b1;
      end
      if (data_start) begin
        list_data_reg <= list_data_reg + 1'b1;
      end
      if (response_taken) begin
        list_response_reg <= list_response_reg + 1'b1;
      end
      if (issue && !data_start) begin
        data_pending_reg <= data_pending_up;
      end else if (!issue && data_start) begin
        data_pending_reg <= data_pending_down;
      end
    end
  end

  // Write data engine

  wire [BURST_COUNT_WIDTH-1:0] data_burst_count;

  assign data_burst_count = burst_list_reg[list_data_reg];

  hl_dma_data #(
      .BEAT_ADDR_WIDTH  (BEAT_ADDR_WIDTH),
      .BURST_COUNT_WIDTH(BURST_COUNT_WIDTH)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (reset_finish),
      .burst_pending (data_pending_any_reg),
      .burst_count   (data_burst_count),
      .burst_many    (data_many_next_reg),
      .burst_start   (data_start),
      .read_enable   (read_enable),
      .read_addr     (read_addr),
      .read_records  (beat_records),
      .low_read_data (low_read_data),
      .high_read_data(high_read_data),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast)
  );

  // Write responses, head and error stop

  wire [BURST_COUNT_WIDTH-1:0] response_count;

  assign response_count = burst_list_reg[list_response_reg];

  hl_dma_response #(
      .BURST_COUNT_WIDTH(BURST_COUNT_WIDTH),
      .OUTSTANDING_WIDTH(OUTSTANDING_WIDTH)
  ) u_response (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (reset_finish),
      .issue         (issue),
      .response_count(response_count),
      .response_taken(response_taken),
      .error_arriving(error_arriving),
      .outstanding   (outstanding),
      .ring_base     (ring_base_reg),
      .byte_mask     (byte_mask),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .head          (ring_head),
      .stopped       (stopped),
      .error_response(error_response),
      .error_address (error_address),
      .error_event   (error_event)
  );

  // Interrupt moderation

  hl_dma_irq u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (reset_finish),
      .head           (ring_head),
      .irq_threshold  (irq_threshold),
      .irq_timer      (irq_timer),
      .threshold_event(threshold_event),
      .timer_event    (timer_event)
  );

  // Soft reset: drain issued bursts, then clear

  assign reset_finish = resetting_reg && (outstanding == {OUTSTANDING_WIDTH{1'b0}}) && !stage_valid_reg &&
                        !response_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      resetting_reg <= 1'b0;
      reset_done_reg <= 1'b0;
    end else begin
      resetting_reg <= soft_reset || (resetting_reg && !reset_finish);
      reset_done_reg <= reset_finish;
    end
  end

  // Status
  assign soft_reset_done = reset_done_reg;
  assign running = enable && !stopped && !resetting_reg;
  assign outstanding_none = outstanding == {OUTSTANDING_WIDTH{1'b0}};
  assign empty = (waiting_reg == {LEVEL_WIDTH{1'b0}}) && !stage_valid_reg && cmp_idle;

  wire unused_held_count = ^cmp_held_count;

endmodule
