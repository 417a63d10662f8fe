// Coarse counter instance

  logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count;
  logic [`HL_TIME_WIDTH-1:0]                     wm_base;
  logic [`HL_COARSE_WIDTH-1:0]                   coarse_count;
  logic [`HL_EPOCH_WIDTH-1:0]                    epoch;
  logic                                          rollover_valid;
  logic [`HL_MREC_WIDTH-1:0]                     rollover_record;
  logic [`HL_TIME_WIDTH-1:0]                     rollover_watermark;
  logic                                          rollover_event;

  hl_crs u_crs (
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
