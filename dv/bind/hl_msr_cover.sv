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

  localparam int MODES = 7;
  localparam logic [`HL_MSR_MODE_WIDTH-1:0] MODE_CODES[MODES] = '{
    `HL_MSR_MODE_INTERVAL,
    `HL_MSR_MODE_ARMED,
    `HL_MSR_MODE_PULSE_WIDTH,
    `HL_MSR_MODE_PERIOD,
    `HL_MSR_MODE_FREQUENCY,
    `HL_MSR_MODE_TOTAL_LEVEL,
    `HL_MSR_MODE_TOTAL_WINDOW
  };
  localparam string MODE_POINTS[MODES] = '{
    "msr-interval",
    "msr-armed-interval",
    "msr-pulse-width",
    "msr-period",
    "msr-frequency",
    "msr-total-level",
    "msr-total-window"
  };

  int unsigned hits[2];

  // Count results accumulated in each mode
  for (genvar index = 0; index < MODES; index++) begin : g_mode
    int unsigned mode_hits;

    cover_mode: cover property (@(posedge clk) disable iff (!rst_n)
                                acc_valid && mode == MODE_CODES[index]) mode_hits++;

    final hl_cover_pkg::record(MODE_POINTS[index], mode_hits);
  end

  cover_host_stop: cover property (@(posedge clk) disable iff (!rst_n) host_stop) hits[0]++;
  cover_limit: cover property (@(posedge clk) disable iff (!rst_n) $rose(run_end_limit)) hits[1]++;

  final begin
    hl_cover_pkg::record("msr-host-stop", hits[0]);
    hl_cover_pkg::record("msr-count-limit", hits[1]);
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
