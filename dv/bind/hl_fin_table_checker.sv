// Table storage checker

`include "hl_defs.vh"

module hl_fin_table_checker (
  input logic                                            clk,
  input logic                                            rst_n,
  input logic                                            edge_valid,
  input logic                                            edge_version,
  input logic [`HL_LINES*`HL_CODE_WIDTH-1:0]             edge_code,
  input logic [`HL_LINES*`HL_TABLE_WIDTH-1:0]            table_value,
  input logic                                            table_write,
  input logic [1:0]                                      table_write_line,
  input logic [`HL_CODE_WIDTH-1:0]                       table_write_code,
  input logic [`HL_TABLE_WIDTH-1:0]                      table_write_value,
  input logic                                            active_version,
  input logic                                            sequence_active,
  input logic                                            sequence_version,
  input logic [`HL_TABLE_ADDR_WIDTH-2:0]                 sequence_word,
  input logic [`HL_TABLE_ENTRIES_PER_WORD*`HL_TABLE_WIDTH-1:0] sequence_values,
  input logic [`HL_LINES-1:0]                            line_write,
  input logic [`HL_LINES-1:0]                            line_fill,
  input logic                                            entry_valid,
  input logic                                            entry_drain,
  input logic                                            gather_valid,
  input logic                                            gather_move,
  input logic                                            hold_valid,
  input logic                                            hold_write,
  output logic [`HL_LINES-1:0]                           landing,
  output logic                                           landing_version
);

  localparam int LINES = `HL_LINES;
  localparam int LANES = `HL_TABLE_ENTRIES_PER_WORD;
  localparam int VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam int CODE_WIDTH = `HL_CODE_WIDTH;

  // Every entry taken or written by the reset sequence, per version, line and code
  logic [VALUE_WIDTH-1:0] shadow [2][LINES][1 << CODE_WIDTH];
  logic                   taken;
  logic [1:0]             taken_line;
  logic                   taken_version;
  logic                   looked_up;
  logic [LINES*VALUE_WIDTH-1:0] expected;

  always_ff @(posedge clk) begin
    if (sequence_active) begin
      for (int line = 0; line < LINES; line++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          shadow[sequence_version][line][sequence_word*LANES+lane] <= sequence_values[lane*VALUE_WIDTH+:VALUE_WIDTH];
        end
      end
    end else if (table_write) begin
      shadow[!active_version][table_write_line][table_write_code] <= table_write_value;
    end
  end

  // An entry is in place for lookups from the clock after it is taken, and a
  // sequence word from the clock it is written. The swap checks count both as
  // landings.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else begin
      taken <= table_write;
    end
    taken_line <= table_write_line;
    taken_version <= !active_version;
  end

  assign landing = sequence_active ? {LINES{1'b1}} : taken ? LINES'(1) << taken_line : '0;
  assign landing_version = sequence_active ? sequence_version : taken_version;

  // Keep the entries a lookup must return, as of its own clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_up <= 1'b0;
    end else begin
      looked_up <= edge_valid;
    end
    for (int line = 0; line < LINES; line++) begin
      expected[line*VALUE_WIDTH+:VALUE_WIDTH] <= shadow[edge_version][line][edge_code[line*CODE_WIDTH+:CODE_WIDTH]];
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Every lookup returns the last entry taken for its version, line and code
  a_lookup_value: assert property (looked_up |-> table_value == expected)
    else $error("hl_fin_table_checker: lookup returned %h, entries taken %h", $sampled(table_value),
                $sampled(expected));

  // A lookup always has the port
  a_port: assert property (edge_valid |-> (line_write | line_fill) == '0)
    else $error("hl_fin_table_checker: write or fill in the clock of a lookup");

  a_fill_write: assert property ((line_write & line_fill) == '0)
    else $error("hl_fin_table_checker: fill and write in one clock");

  // No register is overwritten before its content has moved on
  a_entry_kept: assert property (table_write |-> !entry_valid || entry_drain)
    else $error("hl_fin_table_checker: entry taken over an entry still waiting");

  a_hold_kept: assert property (gather_move |-> !hold_valid || hold_write)
    else $error("hl_fin_table_checker: word moved over a word still waiting");

  // The reset sequence has the port to itself
  a_sequence_alone: assert property (sequence_active |-> !entry_valid && !gather_valid && !hold_valid)
    else $error("hl_fin_table_checker: table write waiting during the reset sequence");

endmodule

bind hl_fin hl_fin_table_checker u_hl_fin_table_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .edge_valid       (edge_valid),
  .edge_version     (edge_version),
  .edge_code        (edge_code),
  .table_value      (table_value),
  .table_write      (table_write),
  .table_write_line (table_write_line),
  .table_write_code (table_write_code),
  .table_write_value(table_write_value),
  .active_version   (active_version_reg),
  .sequence_active  (sequence_active),
  .sequence_version (sequence_version),
  .sequence_word    (sequence_word),
  .sequence_values  (sequence_values),
  .line_write       (line_write),
  .line_fill        (line_fill),
  .entry_valid      (entry_valid_reg),
  .entry_drain      (entry_drain),
  .gather_valid     (gather_valid_reg),
  .gather_move      (gather_move),
  .hold_valid       (hold_valid_reg),
  .hold_write       (hold_write),
  .landing          (),
  .landing_version  ()
);
