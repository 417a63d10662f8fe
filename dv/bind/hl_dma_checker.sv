// Stream writer checker

`include "hl_defs.vh"

module hl_dma_checker (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          m_axi_awvalid,
  input logic                          m_axi_awready,
  input logic [`HL_AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
  input logic [7:0]                    m_axi_awlen,
  input logic                          m_axi_wvalid,
  input logic                          m_axi_wready,
  input logic [`HL_AXI_DATA_WIDTH-1:0] m_axi_wdata,
  input logic [`HL_AXI_STRB_WIDTH-1:0] m_axi_wstrb,
  input logic                          m_axi_wlast,
  input logic                          m_axi_bvalid,
  input logic                          m_axi_bready,
  input logic                          in_valid,
  input logic                          in_ready,
  input logic                          soft_reset,
  input logic                          soft_reset_done,
  input logic [`HL_POINTER_WIDTH-1:0]  ring_head,
  input logic [`HL_POINTER_WIDTH-1:0]  ring_tail,
  input logic [`HL_POINTER_WIDTH-1:0]  ring_mask,
  input logic                          issue,
  input logic [`HL_POINTER_WIDTH-1:0]  issue_pointer,
  input logic [`HL_POINTER_WIDTH-1:0]  issue_pointer_after,
  input logic                          stopped,
  input logic                          in_pair,
  input logic [`HL_MREC_WIDTH-1:0]     in_record,
  input logic                          stage_valid,
  input logic                          stage_pair,
  input logic [`HL_RECORD_WIDTH-1:0]   stage_first,
  input logic [`HL_RECORD_WIDTH-1:0]   stage_second,
  input logic                          stage_taken,
  input logic                          encoded_0_valid,
  input logic [`HL_RECORD_WIDTH-1:0]   encoded_0_record,
  input logic                          encoded_1_valid,
  input logic [`HL_RECORD_WIDTH-1:0]   encoded_1_record,
  input logic [`HL_AXI_ADDR_WIDTH-1:0] ring_base,
  input logic                          read_credit,
  input logic [2:0]                    skid_in_flight,
  input logic                          data_active,
  input logic                          data_many,
  input logic [5:0]                    data_left,
  input logic [4:0]                    data_pending,
  input logic                          data_pending_any,
  input logic                          data_many_next,
  input logic [5:0]                    data_burst_count
);

  localparam int BEATS_PER_BLOCK = `HL_BURST_BEATS;
  localparam int MAX_BURSTS = `HL_MAX_BURSTS;

  logic [`HL_POINTER_WIDTH-1:0] ring_records;
  int outstanding;
  int data_beats;
  int address_beats[$];
  int data_bursts[$];

  assign ring_records = ring_mask + 1;

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // No valid during reset, once the reset has been clocked in. The flag starts low because
  // the registers are unknown before the first clock edge of reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  property valid_low_in_reset;
    @(posedge clk) disable iff (1'b0) !rst_n && reset_seen |-> !m_axi_awvalid && !m_axi_wvalid;
  endproperty

  assert_valid_low_in_reset: assert property (valid_low_in_reset);

  // Handshakes hold until taken
  assert_aw_stable: assert property (m_axi_awvalid && !m_axi_awready |=>
                                     m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen));
  assert_w_stable: assert property (m_axi_wvalid && !m_axi_wready |=>
                                    m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) &&
                                    $stable(m_axi_wlast));

  // Bursts stay inside one 256-byte block
  assert_burst_in_block: assert property (m_axi_awvalid |->
                                          (int'(m_axi_awlen) < BEATS_PER_BLOCK) &&
                                          (int'(m_axi_awaddr[7:4]) + int'(m_axi_awlen) < BEATS_PER_BLOCK));

  // Strobes cover whole records
  assert_record_strobes: assert property (m_axi_wvalid |->
                                          m_axi_wstrb inside {16'h00ff, 16'hff00, 16'hffff});

  // Burst lengths match the beats up to wlast
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      data_beats = 0;
      address_beats.delete();
      data_bursts.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) address_beats.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        data_beats++;
        if (m_axi_wlast) begin
          data_bursts.push_back(data_beats);
          data_beats = 0;
        end
      end
      while (address_beats.size() > 0 && data_bursts.size() > 0) begin
        assert_wlast_matches_awlen: assert (address_beats[0] == data_bursts[0])
        else $error("burst of %0d beats by awlen ended after %0d beats", address_beats[0], data_bursts[0]);
        void'(address_beats.pop_front());
        void'(data_bursts.pop_front());
      end
      outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
    end
  end

  // At most sixteen bursts outstanding
  assert_outstanding: assert property (outstanding <= MAX_BURSTS);

  // Head moves forward by at most one block, or to zero at a soft reset. The clock before is out of
  // reset too, because a reset of one clock leaves the head of before it in $past.
  assert_head_monotone: assert property (!soft_reset_done && $past(rst_n) |->
                                         ring_head - $past(ring_head) <= `HL_BURST_RECORDS);

  // The writer never passes the tail
  assert_issue_behind_tail: assert property (issue |-> issue_pointer_after - ring_tail <= ring_records);
  assert_head_behind_issue: assert property (issue_pointer - ring_head <= MAX_BURSTS * `HL_BURST_RECORDS);

  // No burst once stopped
  assert_no_issue_stopped: assert property (stopped |-> !issue);

  // The data engine's read decision, taken from registers, agrees with the counts behind it
  assert_read_credit: assert property (read_credit == (skid_in_flight != 3'd4));
  assert_read_pending: assert property (data_pending_any == (data_pending != 5'd0));
  assert_read_many: assert property (data_many == (data_left > 6'd1));
  assert_read_many_next: assert property (data_active || !data_pending_any ||
                                          data_many_next == (data_burst_count > 6'd1));

  // Input ready falls in the clock after a soft reset
  assert_ready_after_soft_reset: assert property (soft_reset |=> !in_ready);

  // Coverage
  cover_pair: cover property (in_valid && in_ready && in_pair);
  cover_full_outstanding: cover property (outstanding == MAX_BURSTS - 1 && m_axi_awvalid);
  cover_soft_reset_busy: cover property (soft_reset && outstanding > 4);
  cover_short_beat: cover property (m_axi_wvalid && m_axi_wready && m_axi_wstrb != 16'hffff);
  cover_stopped: cover property (stopped && outstanding > 0);

  // Record order: every accepted entry gives an overflow record, its tag, or
  // both, and the records leave on W in that order, each at its ring place
  typedef logic [63:0] record_t;

  record_t                          expected_records[$];
  logic [`HL_AXI_ADDR_WIDTH-1:0]    burst_addresses[$];
  logic [`HL_POINTER_WIDTH-1:0]     burst_firsts[$];
  logic [`HL_POINTER_WIDTH-1:0]     records_out;
  logic                             w_inside;
  logic                             record_wrong;
  logic                             place_wrong;
  logic                             past_tail;
  logic                             draining;
  record_t                          record_seen;
  record_t                          record_wanted;

  function automatic record_t overflow_record(logic [`HL_MREC_WIDTH-1:0] entry);
    record_t record;
    record = '0;
    record[`HL_REC_SPECIAL_BIT] = 1'b1;
    record[`HL_REC_KIND_MSB:`HL_REC_KIND_LSB] = `HL_KIND_OVERFLOW;
    record[`HL_REC_SP_CHANNEL_MSB:`HL_REC_SP_CHANNEL_LSB] = entry[`HL_REC_CHANNEL_MSB:`HL_REC_CHANNEL_LSB];
    record[`HL_LOSS_COUNT_WIDTH-1:0] = entry[`HL_MREC_COUNT_MSB:`HL_MREC_COUNT_LSB];
    return record;
  endfunction

  // A soft reset clears the tail in its own clock while the bursts issued
  // before it still drain, and those were checked against the tail when
  // they were issued, so their records are not checked against it again
  always @(posedge clk) begin
    if (!rst_n || soft_reset_done) draining <= 1'b0;
    else if (soft_reset) draining <= 1'b1;
  end

  // The count restarts at a soft reset, and an entry can be taken in the
  // clock of its done pulse, so the entry is queued after the clear
  always @(posedge clk) begin
    logic [`HL_POINTER_WIDTH-1:0] number;
    record_wrong <= 1'b0;
    place_wrong <= 1'b0;
    past_tail <= 1'b0;
    number = records_out;
    if (!rst_n || soft_reset_done) begin
      expected_records.delete();
      burst_addresses.delete();
      burst_firsts.delete();
      number = '0;
      w_inside <= 1'b0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      if (!w_inside) burst_firsts.push_back(number);
      for (int half = 0; half < 2; half++) begin
        if (m_axi_wstrb[8*half] && expected_records.size() > 0) begin
          record_seen <= m_axi_wdata[64*half+:64];
          record_wanted <= expected_records[0];
          if (m_axi_wdata[64*half+:64] != expected_records[0]) record_wrong <= 1'b1;
          if (!soft_reset && !draining && number - ring_tail >= ring_records) past_tail <= 1'b1;
          void'(expected_records.pop_front());
          number = number + 1'b1;
        end else if (m_axi_wstrb[8*half]) begin
          record_wrong <= 1'b1;
        end
      end
      w_inside <= !m_axi_wlast;
    end
    records_out <= number;

    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready && !soft_reset_done) burst_addresses.push_back(m_axi_awaddr);
      // Expect on W the records that the encoder hands to the buffer. The
      // encoder's checkers compare them with its input, and with compression
      // off they are that input.
      if (encoded_0_valid) expected_records.push_back(encoded_0_record);
      if (encoded_1_valid) expected_records.push_back(encoded_1_record);

      // Pair each burst address with the number of the first record of its data
      while (burst_addresses.size() > 0 && burst_firsts.size() > 0) begin
        if (burst_addresses[0] != (ring_base | {{(`HL_AXI_ADDR_WIDTH - `HL_POINTER_WIDTH) {1'b0}},
                                                 burst_firsts[0] & ring_mask} << 3)) begin
          place_wrong <= 1'b1;
        end
        void'(burst_addresses.pop_front());
        void'(burst_firsts.pop_front());
      end
    end
  end

  // The intake's records, with the overflow record placed ahead of its
  // flagged tag, must reach the encoder in order
  record_t intake_records[$];
  logic    intake_wrong;
  record_t intake_seen;
  record_t intake_wanted;

  always @(posedge clk) begin
    intake_wrong <= 1'b0;
    if (!rst_n || soft_reset_done) begin
      intake_records.delete();
    end else if (stage_valid && stage_taken) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot == 0 || stage_pair) begin
          intake_seen <= (slot == 0) ? stage_first : stage_second;
          if (intake_records.size() == 0) begin
            intake_wrong <= 1'b1;
          end else begin
            intake_wanted <= intake_records[0];
            if (((slot == 0) ? stage_first : stage_second) != intake_records[0]) intake_wrong <= 1'b1;
            void'(intake_records.pop_front());
          end
        end
      end
    end
    if (rst_n && in_valid && in_ready) begin
      if (in_record[`HL_MREC_LOSS_BIT]) intake_records.push_back(overflow_record(in_record));
      if (!in_record[`HL_MREC_TAGLESS_BIT]) intake_records.push_back(in_record[`HL_MREC_RECORD_MSB:0]);
    end
  end

  assert_intake_order: assert property (!intake_wrong)
    else $error("hl_dma_checker: the encoder took %h where the record %h comes next", intake_seen, intake_wanted);

  assert_record_order: assert property (!record_wrong)
    else $error("hl_dma_checker: W carried %h where the record %h comes next", record_seen, record_wanted);

  assert_record_place: assert property (!place_wrong)
    else $error("hl_dma_checker: a burst address is not the ring place of its first record");

  assert_record_behind_tail: assert property (!past_tail)
    else $error("hl_dma_checker: a record written past the host tail");

endmodule
