// Measurement cover points

`include "hl_defs.vh"
`include "hl_msr_defs.vh"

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
