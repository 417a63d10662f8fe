// Stream writer interrupt moderation

`include "hl_defs.vh"

module hl_dma_irq (
    input                           clk,
    input                           rst_n,
    input                           clear,
    input  [`HL_POINTER_WIDTH-1:0] head,
    input  [`HL_POINTER_WIDTH-1:0] irq_threshold,
    input  [`HL_POINTER_WIDTH-1:0] irq_timer,
    output                          threshold_event,
    output                          timer_event
);

  localparam integer POINTER_WIDTH = `HL_POINTER_WIDTH;
  localparam integer LOW_WIDTH = POINTER_WIDTH / 2;
  localparam integer HIGH_WIDTH = POINTER_WIDTH - LOW_WIDTH;

  reg  [POINTER_WIDTH-1:0] reported_reg;
  reg  [POINTER_WIDTH-1:0] unreported_reg;
  reg                      unreported_fresh_reg;
  reg                      differs_reg;
  reg  [POINTER_WIDTH-1:0] differ_clocks_reg;
  reg                      threshold_event_reg;
  reg                      timer_event_reg;
  wire [    LOW_WIDTH:0]   low_unreported;
  wire [ HIGH_WIDTH-1:0]   high_unreported;
  wire [ HIGH_WIDTH-1:0]   high_unreported_borrowed;
  wire                     threshold_hit;
  wire                     timer_hit;
  wire                     report;

  // Subtract the reported head in two halves, the upper one formed for both borrows
  assign low_unreported = {1'b0, head[LOW_WIDTH-1:0]} - {1'b0, reported_reg[LOW_WIDTH-1:0]};
  assign high_unreported = head[POINTER_WIDTH-1:LOW_WIDTH] - reported_reg[POINTER_WIDTH-1:LOW_WIDTH];
  assign high_unreported_borrowed = head[POINTER_WIDTH-1:LOW_WIDTH] + ~reported_reg[POINTER_WIDTH-1:LOW_WIDTH];

  // Report when the threshold or the timer is reached
  assign threshold_hit = unreported_fresh_reg && (irq_threshold != {POINTER_WIDTH{1'b0}}) &&
                         (unreported_reg >= irq_threshold);
  assign timer_hit = unreported_fresh_reg && differs_reg && (irq_timer != {POINTER_WIDTH{1'b0}}) &&
                     (differ_clocks_reg >= irq_timer);
  assign report = threshold_hit || timer_hit;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      reported_reg <= {POINTER_WIDTH{1'b0}};
      unreported_reg <= {POINTER_WIDTH{1'b0}};
      unreported_fresh_reg <= 1'b0;
      differs_reg <= 1'b0;
      differ_clocks_reg <= {POINTER_WIDTH{1'b0}};
      threshold_event_reg <= 1'b0;
      timer_event_reg <= 1'b0;
    end else begin
      if (report) begin
        reported_reg <= head;
      end
      unreported_reg <= {low_unreported[LOW_WIDTH] ? high_unreported_borrowed : high_unreported,
                         low_unreported[LOW_WIDTH-1:0]};
      unreported_fresh_reg <= !report;
      differs_reg <= head != reported_reg;
      if (report || !differs_reg || !unreported_fresh_reg) begin
        differ_clocks_reg <= {POINTER_WIDTH{1'b0}};
      end else begin
        differ_clocks_reg <= differ_clocks_reg + 1'b1;
      end
      threshold_event_reg <= threshold_hit;
      timer_event_reg <= timer_hit;
    end
  end

  assign threshold_event = threshold_event_reg;
  assign timer_event = timer_event_reg;

endmodule
