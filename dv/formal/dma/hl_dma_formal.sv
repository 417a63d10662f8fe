// Stream writer proof harness

`include "hl_defs.vh"

module hl_dma_formal #(
  parameter logic [4:0] RING_SIZE = 5'd6,
  parameter int BUFFER_BLOCKS = 2
) (
  input logic clk,
  input logic in_valid,
  input logic in_loss,
  input logic in_tagless,
  input logic awready,
  input logic wready,
  input logic bvalid,
  input logic flush,
  input logic [3:0] tail_step
);

  localparam logic [63:0] RING_BASE = 64'h0000_0000_0001_0000;
  localparam logic [31:0] RING_RECORDS = 32'd1 << (RING_SIZE - 5'd3);
  localparam logic [63:0] RING_BYTES = 64'd1 << RING_SIZE;
  localparam logic [31:0] FLUSH_TIMEOUT = 32'd3;
  localparam logic [31:0] BLOCK_RECORDS = `HL_BURST_RECORDS;
  localparam int BLOCK_BEATS = `HL_BURST_BEATS;
  localparam int BLOCK_BEAT_BITS = $clog2(BLOCK_BEATS);
  localparam int MAX_BURSTS = `HL_MAX_BURSTS;
  localparam int LIST_BITS = $clog2(MAX_BURSTS);
  localparam int OFFSET_WIDTH = $clog2(RING_RECORDS);
  localparam int HISTORY = 2 * MAX_BURSTS;
  localparam int HISTORY_BITS = $clog2(HISTORY);
  localparam int TAG_WIDTH = 8;

  logic         initial_clock = 1'b1;
  logic         rst_n;
  logic         in_ready;
  logic [`HL_MREC_WIDTH-1:0] in_record;
  logic         awvalid;
  logic [3:0]   awid;
  logic [63:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awlock;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic [3:0]   awqos;
  logic         wvalid;
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;
  logic         bready;
  logic         soft_reset_done;
  logic [31:0]  ring_head;
  logic         running;
  logic         stopped;
  logic [1:0]   error_response;
  logic         outstanding_none;
  logic         empty;
  logic [63:0]  error_address;
  logic         threshold_event;
  logic         timer_event;
  logic         error_event;
  logic [31:0]  ring_tail;

  hl_dma #(
    .BUFFER_BLOCKS(BUFFER_BLOCKS)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_record       (in_record),
    .m_axi_awvalid   (awvalid),
    .m_axi_awready   (awready),
    .m_axi_awid      (awid),
    .m_axi_awaddr    (awaddr),
    .m_axi_awlen     (awlen),
    .m_axi_awsize    (awsize),
    .m_axi_awburst   (awburst),
    .m_axi_awlock    (awlock),
    .m_axi_awcache   (awcache),
    .m_axi_awprot    (awprot),
    .m_axi_awqos     (awqos),
    .m_axi_wvalid    (wvalid),
    .m_axi_wready    (wready),
    .m_axi_wdata     (wdata),
    .m_axi_wstrb     (wstrb),
    .m_axi_wlast     (wlast),
    .m_axi_bvalid    (bvalid),
    .m_axi_bready    (bready),
    .m_axi_bid       (4'd0),
    .m_axi_bresp     (`HL_RESP_OKAY),
    .enable          (1'b1),
    .flush           (flush),
    .compress        (1'b0),
    .ring_base       (RING_BASE),
    .ring_size       (RING_SIZE),
    .ring_tail       (ring_tail),
    .irq_threshold   (32'd0),
    .irq_timer       (32'd0),
    .flush_timeout   (FLUSH_TIMEOUT),
    .soft_reset      (1'b0),
    .soft_reset_done (soft_reset_done),
    .ring_head       (ring_head),
    .running         (running),
    .stopped         (stopped),
    .error_response  (error_response),
    .outstanding_none(outstanding_none),
    .empty           (empty),
    .error_address   (error_address),
    .threshold_event (threshold_event),
    .timer_event     (timer_event),
    .error_event     (error_event)
  );

  // Reset in the first clock only
  assign rst_n = !initial_clock;

  always @(posedge clk) begin
    initial_clock <= 1'b0;
  end

  // Tag every record with the low bits of its own record number
  logic [31:0] records_in;
  logic [31:0] tag_number;

  assign tag_number = (in_loss && !in_tagless) ? records_in + 32'd1 : records_in;
  assign in_record = {in_tagless, in_loss, 40'd0, records_in[TAG_WIDTH-1:0], 56'd0, tag_number[TAG_WIDTH-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      records_in <= '0;
    end else if (in_valid && in_ready) begin
      records_in <= records_in + ((in_loss && !in_tagless) ? 32'd2 : 32'd1);
    end
  end

  // Host: consumes acknowledged records, so the tail never passes the head
  logic [31:0] tail_1;
  logic [31:0] tail_2;
  logic [31:0] tail_3;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_tail <= '0;
      tail_1 <= '0;
      tail_2 <= '0;
      tail_3 <= '0;
    end else begin
      ring_tail <= ring_tail + 32'(tail_step);
      tail_1 <= ring_tail;
      tail_2 <= tail_1;
      tail_3 <= tail_2;
    end
  end

  always @* begin
    assume (32'(tail_step) <= ring_head - ring_tail);
  end

  // Memory: a response only for a burst whose address and data are both complete
  logic [5:0] bursts_addressed;
  logic [5:0] bursts_written;
  logic [5:0] bursts_answered;

  always @* begin
    if (bvalid) assume (bursts_addressed != bursts_answered && bursts_written != bursts_answered);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts_addressed <= '0;
      bursts_written <= '0;
      bursts_answered <= '0;
    end else begin
      if (awvalid && awready) bursts_addressed <= bursts_addressed + 6'd1;
      if (wvalid && wready && wlast) bursts_written <= bursts_written + 6'd1;
      if (bvalid && bready) bursts_answered <= bursts_answered + 6'd1;
    end
  end

  // Space check: a burst never reaches past the tail
  logic [31:0] issued;
  logic [31:0] distance_3;
  logic [31:0] room_3;
  logic [31:0] unacknowledged;

  assign issued = u_dut.issue_pointer_reg;
  assign distance_3 = issued - tail_3;
  assign room_3 = (distance_3 > RING_RECORDS) ? 32'd0 :
                  (RING_RECORDS - distance_3 >= BLOCK_RECORDS) ? BLOCK_RECORDS : RING_RECORDS - distance_3;

  function automatic logic [31:0] listed_count(int index);
    return 32'(u_dut.burst_list_reg[LIST_BITS'(int'(u_dut.list_response_reg) + index)]);
  endfunction

  always @* begin
    unacknowledged = '0;
    for (int index = 0; index < MAX_BURSTS; index++) begin
      if (index < int'(u_dut.u_response.outstanding_reg)) begin
        unacknowledged = unacknowledged + listed_count(index);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.issue) begin
        assert (u_dut.issue_pointer_after - ring_tail <= RING_RECORDS);
      end

      // Invariants that make the space check inductive
      assert (!u_dut.resetting_reg && !u_dut.u_response.stopped_reg);
      assert (u_dut.tail_reg == tail_1);
      assert (distance_3 <= RING_RECORDS);
      assert (issued - ring_head <= issued - ring_tail);
      assert (issued - ring_tail <= issued - tail_1);
      assert (issued - tail_1 <= issued - tail_2);
      assert (issued - tail_2 <= distance_3);
      assert (!u_dut.distance_fresh_reg || u_dut.distance_reg == issued - tail_2);
      assert (!u_dut.room_fresh_reg || u_dut.distance_fresh_reg);
      assert (!u_dut.room_fresh_reg || 32'(u_dut.room_reg) == room_3);
      assert (u_dut.u_response.outstanding_reg <= MAX_BURSTS);
      assert (bursts_addressed - bursts_answered <= 6'(MAX_BURSTS));
      assert (6'(u_dut.u_response.outstanding_reg) == bursts_addressed - bursts_answered +
                                                       6'(u_dut.awvalid_reg) + 6'(u_dut.u_response.response_valid_reg));
      assert (u_dut.list_write_reg == LIST_BITS'(u_dut.list_response_reg + u_dut.u_response.outstanding_reg));
      assert (issued - ring_head == unacknowledged);
      assert (!u_dut.distance_fresh_reg ||
              u_dut.issue_block_after_reg == issued[31:$clog2(BLOCK_RECORDS)] + 1'b1);
      assert (32'(u_dut.to_block_end_reg) == BLOCK_RECORDS - 32'(issued[$clog2(BLOCK_RECORDS)-1:0]));
      for (int index = 0; index < MAX_BURSTS; index++) begin
        if (index < int'(u_dut.u_response.outstanding_reg)) begin
          assert (listed_count(index) != 32'd0 && listed_count(index) <= BLOCK_RECORDS);
        end
      end
    end
  end

`ifdef HL_DMA_ORDER

  // Records on W: in order, tagged with their number, never past the tail
  logic [31:0] records_out;
  logic [31:0] high_place;
  logic [31:0] beat_end;
  logic        low_strobed;
  logic        high_strobed;

  assign low_strobed = wstrb[7:0] == 8'hff;
  assign high_strobed = wstrb[15:8] == 8'hff;
  assign high_place = records_out + {31'd0, low_strobed};
  assign beat_end = high_place + {31'd0, high_strobed};

  always @(posedge clk) begin
    if (!rst_n) begin
      records_out <= '0;
    end else if (wvalid && wready) begin
      assert (low_strobed || high_strobed);
      assert (wstrb[7:0] == 8'h00 || low_strobed);
      assert (wstrb[15:8] == 8'h00 || high_strobed);
      if (low_strobed) begin
        assert (wdata[TAG_WIDTH-1:0] == records_out[TAG_WIDTH-1:0]);
        assert (records_out - ring_tail < RING_RECORDS);
      end
      if (high_strobed) begin
        assert (wdata[64+TAG_WIDTH-1:64] == high_place[TAG_WIDTH-1:0]);
        assert (high_place - ring_tail < RING_RECORDS);
      end
      records_out <= beat_end;
    end
  end

  // Pair each address with the first record of its data burst. Data can lead its address by
  // one burst at most, because a burst is issued only after the previous address is taken.
  logic [5:0]              aw_index;
  logic [5:0]              w_index;
  logic                    w_inside;
  logic [OFFSET_WIDTH-1:0] aw_offset [HISTORY];
  logic [OFFSET_WIDTH-1:0] w_early_offset;
  logic [OFFSET_WIDTH-1:0] awaddr_offset;
  logic [OFFSET_WIDTH-1:0] first_offset;
  logic                    aw_fire;
  logic                    w_start;
  logic [5:0]              aw_lead;

  assign aw_fire = rst_n && awvalid && awready;
  assign w_start = rst_n && wvalid && wready && !w_inside;
  assign awaddr_offset = awaddr[OFFSET_WIDTH+2:3];
  assign first_offset = records_out[OFFSET_WIDTH-1:0];
  assign aw_lead = aw_index - w_index;

  // Address phase: inside one block and inside the ring
  always @(posedge clk) begin
    if (aw_fire) begin
      assert (int'(awaddr[BLOCK_BEAT_BITS+3:4]) + int'(awlen) < BLOCK_BEATS);
      assert ((awaddr & ~(RING_BYTES - 64'd1)) == RING_BASE);
      assert (awaddr[2:0] == 3'd0);
      assert (aw_lead <= 6'(MAX_BURSTS) || aw_lead == 6'h3f);
    end
  end

  // The address is the place of the first record of the burst
  always @(posedge clk) begin
    if (aw_fire && w_start && aw_lead == 6'd0) begin
      assert (awaddr_offset == first_offset);
    end else begin
      if (aw_fire && aw_lead == 6'h3f) begin
        assert (awaddr_offset == w_early_offset);
      end
      if (w_start) begin
        assert (aw_lead != 6'h3f);
      end
      if (w_start && aw_lead != 6'd0) begin
        assert (aw_offset[w_index[HISTORY_BITS-1:0]] == first_offset);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_index <= '0;
      w_index <= '0;
      w_inside <= 1'b0;
    end else begin
      if (wvalid && wready) begin
        w_inside <= !wlast;
      end
      if (w_start) begin
        w_index <= w_index + 6'd1;
        w_early_offset <= first_offset;
      end
      if (aw_fire) begin
        aw_offset[aw_index[HISTORY_BITS-1:0]] <= awaddr_offset;
        aw_index <= aw_index + 6'd1;
      end
    end
  end

  // Reach the first write after the ring wraps, and a write that fills the ring
  always @(posedge clk) begin
    if (rst_n) begin
      cover (wvalid && wready && beat_end > RING_RECORDS);
      cover (wvalid && wready && high_strobed && high_place - ring_tail == RING_RECORDS - 1);
    end
  end

`endif

endmodule
