// Fine-time correction instance

  logic                                  table_write_ready;
  logic                                  tag_valid;
  logic                                  tag_falling;
  logic [`HL_TIME_WIDTH-1:0]             tag_time;
  logic                                  tag_missing;
  logic                                  token_out;
  logic                                  offset_error;
  logic [`HL_OFFSET_WIDTH-1:0]           active_offset;
  logic                                  active_version;
  logic [`HL_LINES*`HL_CODE_WIDTH-1:0]   active_window;
  logic [`HL_LINES*`HL_GUARD_WIDTH-1:0]  active_guard;
  logic                                  table_ready;
  logic                                  table_busy;
  logic                                  busy;

  hl_fin u_fin (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush              (flush),
    .table_reset        (table_reset),
    .edge_valid         (edge_valid),
    .edge_falling       (edge_falling),
    .edge_held          (edge_held),
    .edge_version       (edge_version),
    .edge_code          (edge_code),
    .edge_late          (edge_late),
    .edge_source        (edge_source),
    .edge_missing       (edge_missing),
    .token_in           (token_in),
    .choice_count       (choice_count),
    .pending_offset     (pending_offset),
    .channel_idle       (channel_idle),
    .table_write_valid  (table_write_valid),
    .window_write_valid (window_write_valid),
    .table_write_ready  (table_write_ready),
    .table_write_line   (table_write_line),
    .table_write_code   (table_write_code),
    .table_write_value  (table_write_value),
    .window_write_window(window_write_window),
    .window_write_guard (window_write_guard),
    .table_swap         (table_swap),
    .tag_valid          (tag_valid),
    .tag_falling        (tag_falling),
    .tag_time           (tag_time),
    .tag_missing        (tag_missing),
    .token_out          (token_out),
    .offset_error       (offset_error),
    .active_offset      (active_offset),
    .active_version     (active_version),
    .active_window      (active_window),
    .active_guard       (active_guard),
    .table_ready        (table_ready),
    .table_busy         (table_busy),
    .busy               (busy)
  );
