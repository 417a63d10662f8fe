// Wander unit checker

`include "hl_defs.vh"
`include "hl_wnd_defs.vh"

module hl_wnd_checker (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  unit_request,
  input logic                                  unit_done,
  input logic                                  unit_error,
  input logic                                  soft_reset,
  input logic                                  reset_busy,
  input logic                                  clear,
  input logic                                  start,
  input logic                                  sample_valid,
  input logic                                  engine_busy,
  input logic [3:0]                            engine_state,
  input logic [3:0]                            engine_select,
  input logic [`HL_WND_COUNT_WIDTH-1:0]        samples,
  input logic                                  fetch,
  input logic                                  append,
  input logic                                  ring_write,
  input logic [`HL_WND_INDEX_WIDTH-1:0]        ring_write_address,
  input logic                                  ring_read,
  input logic [3:0]                            deque_state,
  input logic                                  deque_minimum,
  input logic [10:0]                           deque_head,
  input logic [10:0]                           deque_tail,
  input logic [10:0]                           deque_base,
  input logic [10:0]                           deque_mask,
  input logic [`HL_WND_INDEX_WIDTH-1:0]        deque_window,
  input logic [`HL_WND_TE_WIDTH-1:0]           deque_value,
  input logic [`HL_WND_TE_WIDTH-1:0]           deque_entry_value,
  input logic                                  deque_read,
  input logic [`HL_WND_DEQUE_ADDR_WIDTH-1:0]   deque_read_address,
  input logic                                  deque_write,
  input logic [`HL_WND_DEQUE_ADDR_WIDTH-1:0]   deque_write_address,
  input logic                                  take,
  input logic [`HL_WND_COUNT_WIDTH-1:0]        snap_samples,
  input logic [`HL_WND_COUNT_WIDTH-1:0]        missing,
  input logic [`HL_WND_COUNT_WIDTH-1:0]        snap_missing
);

  localparam logic [3:0] ENGINE_IDLE = 4'd0;
  localparam logic [3:0] DEQUE_BACK = 4'd2;
  localparam logic [3:0] DEQUE_DECIDE = 4'd5;
  localparam logic [3:0] DEQUE_PUSH = 4'd6;
  localparam logic [3:0] DEQUE_SAVE = 4'd12;
  localparam int ANSWER_LIMIT = `HL_UNIT_ANSWER_LIMIT;
  localparam int TAU0_MIN = `HL_WND_TAU0_MIN;

  logic [10:0] deque_size;
  int          answer_wait;
  int          sample_gap;
  logic        sample_seen;

  assign deque_size = deque_tail - deque_head;

  default clocking checker_clock @(posedge clk);
  endclocking

  // Register port and soft reset
  hl_unit_port_checker #(
    .UNIT("hl_wnd")
  ) u_port (
    .clk         (clk),
    .rst_n       (rst_n),
    .unit_request(unit_request),
    .unit_done   (unit_done),
    .unit_error  (unit_error),
    .soft_reset  (soft_reset),
    .reset_busy  (reset_busy)
  );

  default disable iff (!rst_n);

  // Count clocks from a request to its answer, and between samples of a run
  always @(posedge clk) begin
    if (!rst_n) begin
      answer_wait <= 0;
      sample_gap <= 0;
      sample_seen <= 1'b0;
    end else begin
      if (unit_request) begin
        answer_wait <= 1;
      end else if (unit_done) begin
        answer_wait <= 0;
      end else if (answer_wait != 0 && !reset_busy && !soft_reset) begin
        answer_wait <= answer_wait + 1;
      end
      if (clear || start) begin
        sample_seen <= 1'b0;
        sample_gap <= 0;
      end else if (sample_valid) begin
        sample_seen <= 1'b1;
        sample_gap <= 1;
      end else if (sample_gap != 0) begin
        sample_gap <= sample_gap + 1;
      end
    end
  end

  // Unit port
  property answer_in_time;
    answer_wait <= ANSWER_LIMIT;
  endproperty
  assert property (answer_in_time) else $error("hl_wnd: no answer within %0d clocks", ANSWER_LIMIT);

  property done_only_when_asked;
    unit_done |-> answer_wait != 0;
  endproperty
  assert property (done_only_when_asked) else $error("hl_wnd: answer without a request");

  property reset_busy_follows;
    soft_reset |=> reset_busy;
  endproperty
  assert property (reset_busy_follows) else $error("hl_wnd: reset_busy did not rise");

  // Samples come a tau0 apart and find the engine idle
  property sample_spacing;
    sample_valid && sample_seen |-> sample_gap >= TAU0_MIN;
  endproperty
  assert property (sample_spacing) else $error("hl_wnd: two samples %0d clocks apart", sample_gap);

  property engine_free;
    sample_valid |-> engine_state == ENGINE_IDLE;
  endproperty
  assert property (engine_free) else $error("hl_wnd: sample arrived while the engine was busy");

  // Ring: store each prefix sum at its sample count, read only positions of this run
  property ring_position;
    append |=> ring_write && ring_write_address == $past(samples[`HL_WND_INDEX_WIDTH-1:0]);
  endproperty
  assert property (ring_position) else $error("hl_wnd: ring written away from the sample count");

  property ring_write_cause;
    ring_write |-> $past(append) || $past(clear) || $past(start);
  endproperty
  assert property (ring_write_cause) else $error("hl_wnd: ring written without a sample");

  // One-port RAMs: a clock either reads or writes
  property ring_one_access;
    !(ring_write && ring_read);
  endproperty
  assert property (ring_one_access) else $error("hl_wnd: ring read and written in one clock");

  property deque_one_access;
    !(deque_write && deque_read);
  endproperty
  assert property (deque_one_access) else $error("hl_wnd: deque store read and written in one clock");

  property fetch_history;
    fetch |-> samples >= 3 * (engine_select == 0 ? 1 : engine_select == 1 ? 2 : engine_select == 2 ? 5 :
                              engine_select == 3 ? 10 : engine_select == 4 ? 20 : engine_select == 5 ? 50 :
                              engine_select == 6 ? 100 : engine_select == 7 ? 200 :
                              engine_select == 8 ? 500 : 1000);
  endproperty
  assert property (fetch_history) else $error("hl_wnd: TDEV fetch without enough history");

  // Deques: the entry left at the back is strictly better than the pushed value
  property deque_monotonic;
    deque_state == DEQUE_PUSH && deque_size != 0 |->
      $past(deque_state) == DEQUE_DECIDE &&
      (deque_minimum ? $signed($past(deque_entry_value)) < $signed(deque_value) :
                       $signed($past(deque_entry_value)) > $signed(deque_value));
  endproperty
  assert property (deque_monotonic) else $error("hl_wnd: deque order broken");

  property deque_bounded;
    deque_state == DEQUE_SAVE |-> deque_size >= 1 && deque_size <= deque_window + 1;
  endproperty
  assert property (deque_bounded) else $error("hl_wnd: deque holds %0d entries", deque_size);

  property deque_fits;
    deque_state >= DEQUE_BACK |-> deque_size <= deque_mask + 1;
  endproperty
  assert property (deque_fits) else $error("hl_wnd: deque overflows its region");

  property deque_read_region;
    deque_read |-> (deque_read_address[10:0] & ~deque_mask) == deque_base &&
                   deque_read_address[11] == deque_minimum;
  endproperty
  assert property (deque_read_region) else $error("hl_wnd: deque read outside its region");

  property deque_write_region;
    deque_write |-> (deque_write_address[10:0] & ~deque_mask) == deque_base &&
                    deque_write_address[11] == deque_minimum;
  endproperty
  assert property (deque_write_region) else $error("hl_wnd: deque write outside its region");

  // Snapshot: taken between samples, copied whole
  property snapshot_between_samples;
    take |-> !engine_busy;
  endproperty
  assert property (snapshot_between_samples) else $error("hl_wnd: snapshot while the engine works");

  property snapshot_copied;
    take && !clear |=> snap_samples == $past(samples) && snap_missing == $past(missing);
  endproperty
  assert property (snapshot_copied) else $error("hl_wnd: snapshot differs from the live results");

endmodule
