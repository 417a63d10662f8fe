// Table swap proof harness

`include "hl_defs.vh"

module swap_harness (
  input logic                                        clk,
  input logic                                        rst_n,
  input logic                                        flush,
  input logic                                        table_reset,
  input logic                                        edge_valid,
  input logic                                        edge_falling,
  input logic                                        edge_held,
  input logic                                        edge_version,
  input logic [`HL_LINES*`HL_CODE_WIDTH-1:0]         edge_code,
  input logic [`HL_LINES-1:0]                        edge_late,
  input logic [2*`HL_LINES-1:0]                      edge_source,
  input logic                                        edge_missing,
  input logic                                        token_in,
  input logic [`HL_CHOICE_COPIES*`HL_COARSE_WIDTH-1:0] choice_count,
  input logic [`HL_OFFSET_WIDTH-1:0]                 pending_offset,
  input logic                                        channel_idle,
  input logic                                        table_write_valid,
  input logic                                        window_write_valid,
  input logic [1:0]                                  table_write_line,
  input logic [`HL_CODE_WIDTH-1:0]                   table_write_code,
  input logic [`HL_TABLE_WIDTH-1:0]                  table_write_value,
  input logic [`HL_CODE_WIDTH-1:0]                   window_write_window,
  input logic [`HL_GUARD_WIDTH-1:0]                  window_write_guard,
  input logic                                        table_swap
);

  localparam int LINES = `HL_LINES;
  localparam int STAGES = `HL_FIN_LATENCY;
  localparam int ADDR_WIDTH = `HL_TABLE_ADDR_WIDTH;

  // Clocks from the latch of the version to the lookup in hl_fin, plus one
  // for a held edge
  localparam int LATCH = `HL_CAP_LATENCY;
  localparam int HISTORY = LATCH + 1;

  `include "hl_fin_instance.svh"

  // Observe the table RAM port of every line
  logic [LINES-1:0]            ram_write;
  logic [LINES-1:0]            ram_read;
  logic [LINES*ADDR_WIDTH-1:0] ram_address;

  assign ram_write[0] = u_fin.g_line[0].u_table.u_ram.enable && u_fin.g_line[0].u_table.u_ram.write;
  assign ram_write[1] = u_fin.g_line[1].u_table.u_ram.enable && u_fin.g_line[1].u_table.u_ram.write;
  assign ram_write[2] = u_fin.g_line[2].u_table.u_ram.enable && u_fin.g_line[2].u_table.u_ram.write;
  assign ram_write[3] = u_fin.g_line[3].u_table.u_ram.enable && u_fin.g_line[3].u_table.u_ram.write;
  assign ram_read[0] = u_fin.g_line[0].u_table.u_ram.enable && !u_fin.g_line[0].u_table.u_ram.write;
  assign ram_read[1] = u_fin.g_line[1].u_table.u_ram.enable && !u_fin.g_line[1].u_table.u_ram.write;
  assign ram_read[2] = u_fin.g_line[2].u_table.u_ram.enable && !u_fin.g_line[2].u_table.u_ram.write;
  assign ram_read[3] = u_fin.g_line[3].u_table.u_ram.enable && !u_fin.g_line[3].u_table.u_ram.write;
  assign ram_address[0*ADDR_WIDTH+:ADDR_WIDTH] = u_fin.g_line[0].u_table.u_ram.addr;
  assign ram_address[1*ADDR_WIDTH+:ADDR_WIDTH] = u_fin.g_line[1].u_table.u_ram.addr;
  assign ram_address[2*ADDR_WIDTH+:ADDR_WIDTH] = u_fin.g_line[2].u_table.u_ram.addr;
  assign ram_address[3*ADDR_WIDTH+:ADDR_WIDTH] = u_fin.g_line[3].u_table.u_ram.addr;

  // An entry is in place for lookups from the clock after it is taken, in
  // the RAM or in the registers in front of it, and a reset sequence word
  // from the clock it is written. Both count as landings.
  logic taken;
  logic taken_version;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else begin
      taken <= u_fin.table_write;
    end
    taken_version <= !u_fin.active_version_reg;
  end

  // Versions of the edges inside the time computation
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] stage_version;

  assign stage_valid = u_fin.u_time.valid_reg;
  assign stage_version = u_fin.u_time.version_reg;

  // Reset in the first step only
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_step);
  end

  // Keep the active version and readiness of the last clocks, and the writes
  // that landed in each version, bit i for the clock i back
  logic [HISTORY:1] version_history;
  logic [HISTORY:1] ready_history;
  logic [HISTORY:1] started_history;
  logic [HISTORY:1] landed0_history;
  logic [HISTORY:1] landed1_history;
  logic [1:0]       landing;

  always_comb begin
    landing = 2'b00;
    if (u_fin.sequence_active) begin
      landing[u_fin.sequence_version] = 1'b1;
    end
    if (taken) begin
      landing[taken_version] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_history <= '0;
      landed0_history <= '0;
      landed1_history <= '0;
    end else begin
      started_history <= {started_history[HISTORY-1:1], 1'b1};
      landed0_history <= {landed0_history[HISTORY-1:1], landing[0]};
      landed1_history <= {landed1_history[HISTORY-1:1], landing[1]};
    end
    version_history <= {version_history[HISTORY-1:1], active_version};
    ready_history <= {ready_history[HISTORY-1:1], table_ready};
  end

  // Deliver edges as capture does. An edge of sample n latches the version
  // active in clock n, which capture takes only while the tables are ready,
  // and reaches hl_fin in clock n + 7, or n + 8 when held. The table soft
  // reset is free, so its sequence writes count as landings as well.
  logic [HISTORY:1] recent_landings;

  always_comb begin
    if (edge_valid) begin
      assume (rst_n);
      if (edge_held) begin
        assume (started_history[LATCH+1] && ready_history[LATCH+1]);
        assume (edge_version == version_history[LATCH+1]);
      end else begin
        assume (started_history[LATCH] && ready_history[LATCH]);
        assume (edge_version == version_history[LATCH]);
      end
    end
  end

  // Landings after the latch and before the lookup: up to 6 clocks back for a
  // first edge and 7 for a held edge. A landing in the latch clock itself is
  // in place when the version is taken.
  assign recent_landings = edge_version ? landed1_history : landed0_history;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int line = 0; line < LINES; line++) begin
        // Every lookup has the port and reads the version latched with its
        // edge. Other reads fill a partial word of the write side.
        if (edge_valid) begin
          assert (ram_read[line] && !u_fin.line_write[line] && !u_fin.line_fill[line]);
          assert (ram_address[line*ADDR_WIDTH+ADDR_WIDTH-1] == edge_version);
        end else if (ram_read[line]) begin
          assert (u_fin.line_fill[line]);
        end

        // The reset sequence has the port to itself
        if (u_fin.sequence_active) begin
          assert (ram_write[line]);
        end
      end

      // No waiting entry or word is overwritten, and none waits through the
      // reset sequence
      if (u_fin.table_write) begin
        assert (!u_fin.entry_valid_reg || u_fin.entry_drain);
      end
      if (u_fin.gather_move) begin
        assert (!u_fin.hold_valid_reg || u_fin.hold_write);
      end
      if (u_fin.sequence_active) begin
        assert (!u_fin.entry_valid_reg && !u_fin.gather_valid_reg && !u_fin.hold_valid_reg);
      end

      // No write lands in the latched version between latch and lookup
      if (edge_valid) begin
        assert (recent_landings[LATCH-1:1] == '0);
        if (edge_held) begin
          assert (!recent_landings[LATCH]);
        end
      end

      // No write lands in a version that an edge inside hl_fin latched
      for (int version = 0; version < 2; version++) begin
        if (landing[version]) begin
          assert (!(edge_valid && edge_version == version));
          assert ((stage_valid & (version != 0 ? stage_version : ~stage_version)) == '0);
        end
      end
    end
  end

`ifdef SWAP_COVER
  // Reach a held edge of the freed version after a swap, and a host write
  // landing beside a lookup while the freed version drains
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (edge_valid && edge_held && edge_version != active_version);
      cover (edge_valid && edge_held && landing[!edge_version] && u_fin.drain_count_reg != 0);
      cover (edge_valid && edge_held && u_fin.reset_wait_reg);
      cover (u_fin.reset_start && $past(|stage_valid));
    end
  end
`endif

endmodule
