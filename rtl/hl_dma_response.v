// Stream writer write responses

`include "hl_defs.vh"

module hl_dma_response #(
    parameter integer BURST_COUNT_WIDTH = 6,
    parameter integer OUTSTANDING_WIDTH = 5
) (
    input                           clk,
    input                           rst_n,
    input                           clear,
    input                           issue,
    input  [ BURST_COUNT_WIDTH-1:0] response_count,
    output                          response_taken,
    output                          error_arriving,
    output [ OUTSTANDING_WIDTH-1:0] outstanding,
    input  [`HL_AXI_ADDR_WIDTH-1:0] ring_base,
    input  [`HL_AXI_ADDR_WIDTH-1:0] byte_mask,
    input                           m_axi_bvalid,
    output                          m_axi_bready,
    input  [  `HL_AXI_ID_WIDTH-1:0] m_axi_bid,
    input  [                   1:0] m_axi_bresp,
    output [ `HL_POINTER_WIDTH-1:0] head,
    output                          stopped,
    output [                   1:0] error_response,
    output [`HL_AXI_ADDR_WIDTH-1:0] error_address,
    output                          error_event
);

  localparam integer POINTER_WIDTH = `HL_POINTER_WIDTH;
  localparam integer HALF_POINTER_WIDTH = POINTER_WIDTH / 2;
  localparam integer BYTE_SHIFT = 3;

  reg                          bready_reg;
  reg                          response_valid_reg;
  reg  [                  1:0] response_code_reg;
  reg  [OUTSTANDING_WIDTH-1:0] outstanding_reg;
  reg  [    POINTER_WIDTH-1:0] head_reg;
  reg                          stopped_reg;
  reg  [                  1:0] error_response_reg;
  reg  [`HL_AXI_ADDR_WIDTH-1:0] error_address_reg;
  reg                          error_event_reg;
  wire                         response_okay;
  wire [ HALF_POINTER_WIDTH:0] head_low_sum;
  wire [POINTER_WIDTH-HALF_POINTER_WIDTH-1:0] head_high_up;
  wire [    POINTER_WIDTH-1:0] head_after;
  wire [OUTSTANDING_WIDTH-1:0] outstanding_up;
  wire [OUTSTANDING_WIDTH-1:0] outstanding_down;

  reg data_rst_n_reg;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Register each response before it is used
  assign response_taken = response_valid_reg;
  assign response_okay = !response_code_reg[1];
  assign error_arriving = response_valid_reg && !response_okay;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg <= 1'b0;
      response_valid_reg <= 1'b0;
      response_code_reg <= `HL_RESP_OKAY;
    end else begin
      bready_reg <= 1'b1;
      response_valid_reg <= m_axi_bvalid && bready_reg;
      response_code_reg <= m_axi_bresp;
    end
  end

  // Count outstanding bursts, with both counts formed ahead of the issue decision
  assign outstanding_up = outstanding_reg + 1'b1;
  assign outstanding_down = outstanding_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUTSTANDING_WIDTH{1'b0}};
    end else begin
      if (issue && !response_taken) begin
        outstanding_reg <= outstanding_up;
      end else if (!issue && response_taken) begin
        outstanding_reg <= outstanding_down;
      end
    end
  end

  // Add the answered burst to the head in two halves. The upper half is incremented from the
  // register alongside, so the lower carry only selects it.
  assign head_low_sum = {1'b0, head_reg[HALF_POINTER_WIDTH-1:0]} +
                        {{(HALF_POINTER_WIDTH + 1 - BURST_COUNT_WIDTH) {1'b0}}, response_count};
  assign head_high_up = head_reg[POINTER_WIDTH-1:HALF_POINTER_WIDTH] + 1'b1;
  assign head_after = {head_low_sum[HALF_POINTER_WIDTH] ? head_high_up : head_reg[POINTER_WIDTH-1:HALF_POINTER_WIDTH],
                       head_low_sum[HALF_POINTER_WIDTH-1:0]};

  // Advance the head over good bursts until the first failure
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg <= {POINTER_WIDTH{1'b0}};
      stopped_reg <= 1'b0;
      error_event_reg <= 1'b0;
    end else begin
      error_event_reg <= 1'b0;
      if (response_taken && !stopped_reg) begin
        if (response_okay) begin
          head_reg <= head_after;
        end else begin
          stopped_reg <= 1'b1;
          error_event_reg <= 1'b1;
        end
      end
    end
  end

  // Record the failed response and its address. Only a host read of the
  // status takes them, and no read is answered in the clock after reset.
  always @(posedge clk) begin
    if (!data_rst_n_reg || clear) begin
      error_response_reg <= `HL_RESP_OKAY;
      error_address_reg <= {`HL_AXI_ADDR_WIDTH{1'b0}};
    end else if (response_taken && !stopped_reg && !response_okay) begin
      error_response_reg <= response_code_reg;
      error_address_reg <= ring_base |
                           ({{(`HL_AXI_ADDR_WIDTH - POINTER_WIDTH) {1'b0}}, head_reg} << BYTE_SHIFT & byte_mask);
    end
  end

  assign m_axi_bready = bready_reg;
  assign outstanding = outstanding_reg;
  assign head = head_reg;
  assign stopped = stopped_reg;
  assign error_response = error_response_reg;
  assign error_address = error_address_reg;
  assign error_event = error_event_reg;

  // Every burst uses ID 0, so the response ID carries nothing
  wire unused_bid;

  assign unused_bid = ^m_axi_bid;

endmodule
