// Coarse counter checker

`include "hl_defs.vh"

module hl_crs_checker (
  input logic                                           clk,
  input logic                                           rst_n,
  input logic                                           load_valid,
  input logic [`HL_COARSE_WIDTH-1:0]                    load_value,
  input logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0]  choice_count,
  input logic [`HL_TIME_WIDTH-1:0]                      wm_base,
  input logic [`HL_COARSE_WIDTH-1:0]                    coarse_count,
  input logic [`HL_EPOCH_WIDTH-1:0]                     epoch,
  input logic                                           rollover_valid,
  input logic                                           rollover_ready,
  input logic [`HL_MREC_WIDTH-1:0]                      rollover_record,
  input logic [`HL_TIME_WIDTH-1:0]                      rollover_watermark,
  input logic                                           rollover_event
);

  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam int LAG = `HL_CAP_LATENCY + `HL_FIN_CHOICE_STAGE;
  localparam int DELAY = `HL_LOAD_DELAY;
  localparam logic [COUNT_WIDTH-1:0] ONES = '1;

  int unsigned cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 0;
    end else if (cycles < 1000) begin
      cycles <= cycles + 1;
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Count steps by one unless a load lands
  a_step: assert property (cycles > DELAY && !$past(load_valid, DELAY) |->
                           coarse_count == COUNT_WIDTH'($past(coarse_count) + 1))
    else $error("hl_crs_checker: count did not step by one");

  a_load: assert property (cycles > DELAY && $past(load_valid, DELAY) |->
                           coarse_count == $past(load_value, DELAY))
    else $error("hl_crs_checker: load did not land on time");

  // Copies are the counts of earlier samples
  for (genvar copy = 0; copy < `HL_CHOICE_COPIES; copy++) begin : g_copy
    a_copy: assert property (cycles > LAG + copy |->
                             choice_count[copy*COUNT_WIDTH+:COUNT_WIDTH] == $past(coarse_count, LAG + copy))
      else $error("hl_crs_checker: choice copy %0d is not the count of its sample", copy);
  end

  a_watermark: assert property (wm_base == {COUNT_WIDTH'(coarse_count - `HL_WM_LAG), {`HL_FRAC_WIDTH{1'b0}}} &&
                                rollover_watermark == wm_base)
    else $error("hl_crs_checker: watermark base wrong");

  // Epoch and markers
  a_wrap: assert property (cycles > DELAY && $past(coarse_count) == ONES && !$past(load_valid, DELAY) |->
                           rollover_event && epoch == $past(epoch) + 1)
    else $error("hl_crs_checker: wrap not counted");

  a_no_wrap: assert property (cycles >= 1 && !rollover_event |-> $stable(epoch))
    else $error("hl_crs_checker: epoch changed without a wrap");

  a_marker_hold: assert property (rollover_valid && !rollover_ready |=> rollover_valid && $stable(rollover_record))
    else $error("hl_crs_checker: marker dropped or changed while waiting");

  a_marker_format: assert property (rollover_valid |->
    rollover_record[`HL_MREC_WIDTH-1:`HL_RECORD_WIDTH] == '0 &&
    rollover_record[`HL_REC_SPECIAL_BIT] &&
    rollover_record[`HL_REC_KIND_MSB:`HL_REC_KIND_LSB] == `HL_KIND_ROLLOVER &&
    rollover_record[`HL_REC_KIND_LSB-1:`HL_EPOCH_WIDTH] == '0)
    else $error("hl_crs_checker: marker record format wrong");

  a_marker_push: assert property (rollover_event |-> rollover_valid)
    else $error("hl_crs_checker: wrap without a marker");

endmodule

bind hl_crs hl_crs_checker u_hl_crs_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .load_valid        (load_valid),
  .load_value        (load_value),
  .choice_count      (choice_count),
  .wm_base           (wm_base),
  .coarse_count      (coarse_count),
  .epoch             (epoch),
  .rollover_valid    (rollover_valid),
  .rollover_ready    (rollover_ready),
  .rollover_record   (rollover_record),
  .rollover_watermark(rollover_watermark),
  .rollover_event    (rollover_event)
);
