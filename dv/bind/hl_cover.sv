// Test plan cover points

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

package hl_cover_pkg;

  // Append one count to the file named by +COVER_POINTS, if any
  function automatic void record(string name, int unsigned count);
    string path;
    int file;
    if (!$value$plusargs("COVER_POINTS=%s", path)) return;
    file = $fopen(path, "a");
    if (file == 0) begin
      $error("cannot open cover point file %s", path);
      return;
    end
    $fwrite(file, "%s %0d\n", name, count);
    $fclose(file);
  endfunction

endpackage

// Whole block
module hl_tdc_cover #(
  parameter int CHANNELS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic [CHANNELS-1:0] lane_valid
);

  int unsigned hits[1];

  cover_sixteen_at_once: cover property (@(posedge clk) disable iff (!rst_n)
                                         CHANNELS == 16 && &lane_valid) hits[0]++;

  final hl_cover_pkg::record("top-sixteen-at-once", hits[0]);

endmodule

bind hl_tdc hl_tdc_cover #(
  .CHANNELS(CHANNELS)
) u_hl_tdc_cover (
  .clk       (clk),
  .rst_n     (rst_n),
  .lane_valid(lane_valid)
);

// Capture
module hl_cap_cover (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 both_edges,
  input logic                 edge_valid,
  input logic                 edge_missing,
  input logic [`HL_LINES-1:0] cal_hit_valid
);

  int unsigned hits[3];

  cover_two_edges: cover property (@(posedge clk) disable iff (!rst_n) both_edges) hits[0]++;
  cover_missing_line: cover property (@(posedge clk) disable iff (!rst_n) edge_valid && edge_missing) hits[1]++;
  cover_calibration_hit: cover property (@(posedge clk) disable iff (!rst_n) |cal_hit_valid) hits[2]++;

  final begin
    hl_cover_pkg::record("cap-two-edges", hits[0]);
    hl_cover_pkg::record("cap-missing-line", hits[1]);
    hl_cover_pkg::record("cap-calibration-hit", hits[2]);
  end

endmodule

bind hl_cap hl_cap_cover u_hl_cap_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .both_edges   (both_edges),
  .edge_valid   (edge_valid),
  .edge_missing (edge_missing),
  .cal_hit_valid(cal_hit_valid)
);

// Coarse counter
module hl_crs_cover (
  input logic clk,
  input logic rst_n,
  input logic rollover_valid,
  input logic rollover_ready,
  input logic load_valid
);

  int unsigned hits[3];

  cover_marker: cover property (@(posedge clk) disable iff (!rst_n) rollover_valid && rollover_ready) hits[0]++;
  cover_marker_held: cover property (@(posedge clk) disable iff (!rst_n) rollover_valid && !rollover_ready) hits[1]++;
  cover_load: cover property (@(posedge clk) disable iff (!rst_n) load_valid) hits[2]++;

  final begin
    hl_cover_pkg::record("crs-rollover-marker", hits[0]);
    hl_cover_pkg::record("crs-marker-held", hits[1]);
    hl_cover_pkg::record("crs-counter-load", hits[2]);
  end

endmodule

bind hl_crs hl_crs_cover u_hl_crs_cover (
  .clk           (clk),
  .rst_n         (rst_n),
  .rollover_valid(rollover_valid),
  .rollover_ready(rollover_ready),
  .load_valid    (load_valid)
);

// Fine-time correction
module hl_fin_cover (
  input logic                                            clk,
  input logic                                            rst_n,
  input logic                                            choice_valid,
  input logic                                            held,
  input logic [1:0]                                      period,
  input logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0]   choice_count,
  input logic                                            top_up,
  input logic                                            top_down,
  input logic                                            table_swap,
  input logic                                            busy
);

  localparam int EPOCH_LOW = `HL_TIME_WIDTH - `HL_EPOCH_WIDTH - (`HL_TIME_WIDTH - `HL_COARSE_WIDTH);

  logic [`HL_COARSE_WIDTH-1:0] same_count;
  int unsigned hits[4];

  // The count of the sample's own period, for a held edge one copy further on
  assign same_count = choice_count[int'(held)*`HL_COARSE_WIDTH+:`HL_COARSE_WIDTH];

  // An edge placed before the period boundary while the count has just entered a new epoch
  cover_rollover_edge: cover property (@(posedge clk) disable iff (!rst_n)
                                       choice_valid && period != 2'd0 && same_count[EPOCH_LOW-1:0] == '0) hits[0]++;
  cover_previous_period: cover property (@(posedge clk) disable iff (!rst_n)
                                         choice_valid && period != 2'd0) hits[1]++;
  cover_offset_carry: cover property (@(posedge clk) disable iff (!rst_n) top_up || top_down) hits[2]++;
  cover_swap_busy: cover property (@(posedge clk) disable iff (!rst_n) table_swap && busy) hits[3]++;

  final begin
    hl_cover_pkg::record("fin-rollover-edge", hits[0]);
    hl_cover_pkg::record("fin-previous-period", hits[1]);
    hl_cover_pkg::record("fin-offset-carry", hits[2]);
    hl_cover_pkg::record("fin-swap-in-flight", hits[3]);
  end

endmodule

bind hl_fin hl_fin_cover u_hl_fin_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .choice_valid(u_time.valid_reg[`HL_FIN_CHOICE_STAGE-1]),
  .held        (u_time.held_reg[`HL_FIN_CHOICE_STAGE-1]),
  .period      (u_time.period),
  .choice_count(choice_count),
  .top_up      (u_time.top_up),
  .top_down    (u_time.top_down),
  .table_swap  (table_swap),
  .busy        (busy)
);

// Channel filters and queue
module hl_chq_cover #(
  parameter int QUEUE_DEPTH = `HL_QUEUE_DEPTH
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic [$clog2(QUEUE_DEPTH):0] queue_level,
  input logic                         loss_event,
  input logic                         filter_valid,
  input logic                         edge_pass,
  input logic                         gate_pass,
  input logic                         dead_over,
  input logic                         divide_drop
);

  int unsigned hits[5];

  cover_queue_full: cover property (@(posedge clk) disable iff (!rst_n) queue_level == QUEUE_DEPTH) hits[0]++;
  cover_loss: cover property (@(posedge clk) disable iff (!rst_n) loss_event) hits[1]++;
  cover_gate_drop: cover property (@(posedge clk) disable iff (!rst_n) filter_valid && edge_pass && !gate_pass) hits[2]++;
  cover_dead_time_drop: cover property (@(posedge clk) disable iff (!rst_n)
                                        filter_valid && edge_pass && gate_pass && !dead_over) hits[3]++;
  cover_divider_drop: cover property (@(posedge clk) disable iff (!rst_n) divide_drop) hits[4]++;

  final begin
    hl_cover_pkg::record("chq-queue-full", hits[0]);
    hl_cover_pkg::record("chq-loss", hits[1]);
    hl_cover_pkg::record("chq-gate-drop", hits[2]);
    hl_cover_pkg::record("chq-dead-time-drop", hits[3]);
    hl_cover_pkg::record("chq-divider-drop", hits[4]);
  end

endmodule

bind hl_chq hl_chq_cover #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_hl_chq_cover (
  .clk         (clk),
  .rst_n       (rst_n),
  .queue_level (queue_level),
  .loss_event  (loss_event),
  .filter_valid(filter_valid_reg),
  .edge_pass   (edge_pass),
  .gate_pass   (gate_pass),
  .dead_over   (dead_over),
  .divide_drop (divide_drop)
);

// Merge node
module hl_mrg_cover (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      s_a_valid,
  input logic [`HL_TIME_WIDTH-1:0] s_a_time,
  input logic                      s_b_valid,
  input logic [`HL_TIME_WIDTH-1:0] s_b_time,
  input logic                      m_valid,
  input logic                      m_ready
);

  int unsigned hits[2];

  cover_tie: cover property (@(posedge clk) disable iff (!rst_n) s_a_valid && s_b_valid && s_a_time == s_b_time) hits[0]++;
  cover_held: cover property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready) hits[1]++;

  final begin
    hl_cover_pkg::record("mrg-tie", hits[0]);
    hl_cover_pkg::record("mrg-backpressure", hits[1]);
  end

endmodule

bind hl_mrg_node hl_mrg_cover u_hl_mrg_cover (
  .clk      (clk),
  .rst_n    (rst_n),
  .s_a_valid(s_a_valid),
  .s_a_time (s_a_time),
  .s_b_valid(s_b_valid),
  .s_b_time (s_b_time),
  .m_valid  (m_valid),
  .m_ready  (m_ready)
);

// Stream writer
module hl_dma_cover #(
  parameter int OUTSTANDING_WIDTH = 5
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [OUTSTANDING_WIDTH-1:0]   outstanding,
  input logic                           in_valid,
  input logic                           in_ready,
  input logic                           m_axi_wvalid,
  input logic                           m_axi_wready,
  input logic [`HL_AXI_STRB_WIDTH-1:0]  m_axi_wstrb,
  input logic                           soft_reset,
  input logic                           outstanding_none,
  input logic                           error_event,
  input logic                           threshold_event,
  input logic                           timer_event
);

  localparam int HELD_CLOCKS = 10000;

  int unsigned held;
  int unsigned hits[7];

  // Count the clocks that the writer refuses records in a row
  always @(posedge clk) begin
    if (!rst_n || !(in_valid && !in_ready)) held <= 0;
    else if (held < HELD_CLOCKS) held <= held + 1;
  end

  cover_all_bursts: cover property (@(posedge clk) disable iff (!rst_n) outstanding == `HL_MAX_BURSTS) hits[0]++;
  cover_held_then_released: cover property (@(posedge clk) disable iff (!rst_n)
                                            held >= HELD_CLOCKS && in_valid && in_ready) hits[1]++;
  cover_half_beat: cover property (@(posedge clk) disable iff (!rst_n)
                                   m_axi_wvalid && m_axi_wready && m_axi_wstrb != '1) hits[2]++;
  cover_reset_outstanding: cover property (@(posedge clk) disable iff (!rst_n) soft_reset && !outstanding_none) hits[3]++;
  cover_error_stop: cover property (@(posedge clk) disable iff (!rst_n) error_event) hits[4]++;
  cover_threshold_interrupt: cover property (@(posedge clk) disable iff (!rst_n) threshold_event) hits[5]++;
  cover_timer_interrupt: cover property (@(posedge clk) disable iff (!rst_n) timer_event) hits[6]++;

  final begin
    hl_cover_pkg::record("dma-sixteen-bursts", hits[0]);
    hl_cover_pkg::record("dma-held-full-10000", hits[1]);
    hl_cover_pkg::record("dma-half-beat", hits[2]);
    hl_cover_pkg::record("dma-reset-outstanding", hits[3]);
    hl_cover_pkg::record("dma-error-stop", hits[4]);
    hl_cover_pkg::record("dma-threshold-interrupt", hits[5]);
    hl_cover_pkg::record("dma-timer-interrupt", hits[6]);
  end

endmodule

bind hl_dma hl_dma_cover #(
  .OUTSTANDING_WIDTH(OUTSTANDING_WIDTH)
) u_hl_dma_cover (
  .clk             (clk),
  .rst_n           (rst_n),
  .outstanding     (outstanding_reg),
  .in_valid        (in_valid),
  .in_ready        (in_ready),
  .m_axi_wvalid    (m_axi_wvalid),
  .m_axi_wready    (m_axi_wready),
  .m_axi_wstrb     (m_axi_wstrb),
  .soft_reset      (soft_reset),
  .outstanding_none(outstanding_none),
  .error_event     (error_event),
  .threshold_event (threshold_event),
  .timer_event     (timer_event)
);

// Registers
module hl_reg_cover (
  input logic       clk,
  input logic       rst_n,
  input logic       s_axil_bvalid,
  input logic [1:0] s_axil_bresp,
  input logic       s_axil_rvalid,
  input logic [1:0] s_axil_rresp,
  input logic       apply_token
);

  localparam logic [1:0] SLVERR = 2'b10;

  int unsigned hits[3];

  cover_write_error: cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bresp == SLVERR) hits[0]++;
  cover_read_error: cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && s_axil_rresp == SLVERR) hits[1]++;
  cover_apply: cover property (@(posedge clk) disable iff (!rst_n) apply_token) hits[2]++;

  final begin
    hl_cover_pkg::record("reg-write-slverr", hits[0]);
    hl_cover_pkg::record("reg-read-slverr", hits[1]);
    hl_cover_pkg::record("reg-apply", hits[2]);
  end

endmodule

bind hl_reg hl_reg_cover u_hl_reg_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bresp (s_axil_bresp),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rresp (s_axil_rresp),
  .apply_token  (apply_token)
);

// Calibration
module hl_cdt_cover #(
  parameter int CHANNELS = 16
) (
  input logic                clk,
  input logic                rst_n,
  input logic                timeout_event,
  input logic                done_event,
  input logic                offset_load,
  input logic                soft_reset,
  input logic [CHANNELS-1:0] cal_enable,
  input logic [CHANNELS-1:0] host_table_write_valid,
  input logic [CHANNELS-1:0] table_write_valid
);

  int unsigned hits[4];

  cover_timeout: cover property (@(posedge clk) disable iff (!rst_n) timeout_event) hits[0]++;
  cover_offset_load: cover property (@(posedge clk) disable iff (!rst_n) offset_load) hits[1]++;
  cover_reset_running: cover property (@(posedge clk) disable iff (!rst_n) soft_reset && |cal_enable) hits[2]++;
  cover_host_meets_calibration: cover property (@(posedge clk) disable iff (!rst_n)
                                                |host_table_write_valid && |table_write_valid) hits[3]++;

  final begin
    hl_cover_pkg::record("cdt-timeout", hits[0]);
    hl_cover_pkg::record("cdt-offset-load", hits[1]);
    hl_cover_pkg::record("cdt-reset-running", hits[2]);
    hl_cover_pkg::record("cdt-host-meets-calibration", hits[3]);
  end

endmodule

bind hl_cdt hl_cdt_cover #(
  .CHANNELS(CHANNELS)
) u_hl_cdt_cover (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .timeout_event         (timeout_event),
  .done_event            (done_event),
  .offset_load           (offset_load),
  .soft_reset            (soft_reset),
  .cal_enable            (cal_enable),
  .host_table_write_valid(host_table_write_valid),
  .table_write_valid     (table_write_valid)
);

// Measurement contexts
module hl_msr_cover (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          acc_valid,
  input logic [`HL_MSR_MODE_WIDTH-1:0] mode,
  input logic                          host_stop,
  input logic                          run_end_limit
);

  int unsigned hits[9];

  cover_interval: cover property (@(posedge clk) disable iff (!rst_n)
                                  acc_valid && mode == `HL_MSR_MODE_INTERVAL) hits[0]++;
  cover_armed: cover property (@(posedge clk) disable iff (!rst_n)
                               acc_valid && mode == `HL_MSR_MODE_ARMED) hits[1]++;
  cover_pulse_width: cover property (@(posedge clk) disable iff (!rst_n)
                                     acc_valid && mode == `HL_MSR_MODE_PULSE_WIDTH) hits[2]++;
  cover_period: cover property (@(posedge clk) disable iff (!rst_n)
                                acc_valid && mode == `HL_MSR_MODE_PERIOD) hits[3]++;
  cover_frequency: cover property (@(posedge clk) disable iff (!rst_n)
                                   acc_valid && mode == `HL_MSR_MODE_FREQUENCY) hits[4]++;
  cover_total_level: cover property (@(posedge clk) disable iff (!rst_n)
                                     acc_valid && mode == `HL_MSR_MODE_TOTAL_LEVEL) hits[5]++;
  cover_total_window: cover property (@(posedge clk) disable iff (!rst_n)
                                      acc_valid && mode == `HL_MSR_MODE_TOTAL_WINDOW) hits[6]++;
  cover_host_stop: cover property (@(posedge clk) disable iff (!rst_n) host_stop) hits[7]++;
  cover_limit: cover property (@(posedge clk) disable iff (!rst_n) $rose(run_end_limit)) hits[8]++;

  final begin
    hl_cover_pkg::record("msr-interval", hits[0]);
    hl_cover_pkg::record("msr-armed-interval", hits[1]);
    hl_cover_pkg::record("msr-pulse-width", hits[2]);
    hl_cover_pkg::record("msr-period", hits[3]);
    hl_cover_pkg::record("msr-frequency", hits[4]);
    hl_cover_pkg::record("msr-total-level", hits[5]);
    hl_cover_pkg::record("msr-total-window", hits[6]);
    hl_cover_pkg::record("msr-host-stop", hits[7]);
    hl_cover_pkg::record("msr-count-limit", hits[8]);
  end

endmodule

bind hl_msr_context hl_msr_cover u_hl_msr_cover (
  .clk          (clk),
  .rst_n        (rst_n),
  .acc_valid    (acc_valid),
  .mode         (mode),
  .host_stop    (event_host_stop),
  .run_end_limit(run_end_limit)
);
