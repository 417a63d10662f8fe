// Capture instance

  logic                                  edge_valid;
  logic                                  edge_falling;
  logic                                  edge_held;
  logic                                  edge_version;
  logic [`HL_LINES*`HL_CODE_WIDTH-1:0]   edge_code;
  logic [`HL_LINES-1:0]                  edge_late;
  logic [2*`HL_LINES-1:0]                edge_source;
  logic                                  edge_missing;
  logic                                  token_out;
  logic                                  active_enable;
  logic [1:0]                            miss_count;
  logic [`HL_LINES-1:0]                  cal_hit_valid;
  logic [`HL_LINES*`HL_CODE_WIDTH-1:0]   cal_hit_code;
  logic                                  busy;

  hl_cap u_cap (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .tap_data      (tap_data),
    .apply_token   (apply_token),
    .pending_enable(pending_enable),
    .table_ready   (table_ready),
    .active_version(active_version),
    .active_window (active_window),
    .active_guard  (active_guard),
    .cal_enable    (cal_enable),
    .cal_falling   (cal_falling),
    .edge_valid    (edge_valid),
    .edge_falling  (edge_falling),
    .edge_held     (edge_held),
    .edge_version  (edge_version),
    .edge_code     (edge_code),
    .edge_late     (edge_late),
    .edge_source   (edge_source),
    .edge_missing  (edge_missing),
    .token_out     (token_out),
    .active_enable (active_enable),
    .miss_count    (miss_count),
    .cal_hit_valid (cal_hit_valid),
    .cal_hit_code  (cal_hit_code),
    .busy          (busy)
  );
