// Coarse assignment proof harness

`include "hl_defs.vh"

module coarse_harness (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              load_valid,
  input logic [`HL_COARSE_WIDTH-1:0]       load_value,
  input logic                              rollover_ready,
  input logic                              flush,
  input logic                              table_reset,
  input logic                              edge_valid,
  input logic                              edge_falling,
  input logic                              edge_held,
  input logic                              edge_version,
  input logic [`HL_LINES*`HL_CODE_WIDTH-1:0] edge_code,
  input logic [`HL_LINES-1:0]              edge_late,
  input logic [2*`HL_LINES-1:0]            edge_source,
  input logic                              edge_missing,
  input logic                              token_in,
  input logic [`HL_OFFSET_WIDTH-1:0]       pending_offset,
  input logic                              channel_idle,
  input logic                              table_write_valid,
  input logic                              window_write_valid,
  input logic [1:0]                        table_write_line,
  input logic [`HL_CODE_WIDTH-1:0]         table_write_code,
  input logic [`HL_TABLE_WIDTH-1:0]        table_write_value,
  input logic [`HL_CODE_WIDTH-1:0]         window_write_window,
  input logic [`HL_GUARD_WIDTH-1:0]        window_write_guard,
  input logic                              table_swap
);

  localparam int LINES = `HL_LINES;
  localparam int COUNT_WIDTH = `HL_COARSE_WIDTH;
  localparam int TIME_WIDTH = `HL_TIME_WIDTH;
  localparam int FRAC_WIDTH = `HL_FRAC_WIDTH;
  localparam int VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam int LANE_WIDTH = `HL_TABLE_LANE_WIDTH;
  localparam int OFFSET_WIDTH = `HL_OFFSET_WIDTH;
  localparam int CAP_LATENCY = `HL_CAP_LATENCY;
  localparam int LATENCY = `HL_FIN_LATENCY;
  localparam int LOAD_DELAY = `HL_LOAD_DELAY;
  localparam int HISTORY = CAP_LATENCY + 2;
  localparam int LOAD_HISTORY = CAP_LATENCY + LOAD_DELAY + 2;
  localparam int SUM_WIDTH = VALUE_WIDTH + 4;

  `include "hl_crs_instance.svh"

  `include "hl_fin_instance.svh"

  // Observe the words the abstract table RAMs return, one clock after each lookup
  logic [LINES*`HL_TABLE_WORD_WIDTH-1:0] table_word;

  assign table_word[0*64+:64] = {4{3'b000, u_fin.g_line[0].u_table.read_value}};
  assign table_word[1*64+:64] = {4{3'b000, u_fin.g_line[1].u_table.read_value}};
  assign table_word[2*64+:64] = {4{3'b000, u_fin.g_line[2].u_table.read_value}};
  assign table_word[3*64+:64] = {4{3'b000, u_fin.g_line[3].u_table.read_value}};

  // Reset in the first step only
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_step);
  end

  // Count samples from edge 0 and land each load three samples on
  logic                         started;
  logic [7:0]                   cycles;
  logic [COUNT_WIDTH-1:0]       model_count;
  logic [LOAD_DELAY-1:0]        load_pending;
  logic [COUNT_WIDTH-1:0]       load_pending_value [LOAD_DELAY];
  logic [COUNT_WIDTH-1:0]       count_history [HISTORY];
  logic [LOAD_HISTORY-1:0]      load_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      cycles <= '0;
      model_count <= '0;
      load_pending <= '0;
      load_history <= '0;
    end else begin
      started <= 1'b1;
      if (started && cycles != 8'hff) begin
        cycles <= cycles + 8'd1;
      end
      load_pending <= {load_pending[LOAD_DELAY-2:0], load_valid};
      load_history <= {load_history[LOAD_HISTORY-2:0], load_valid};
      if (load_pending[LOAD_DELAY-2]) begin
        model_count <= load_pending_value[LOAD_DELAY-2];
      end else if (started) begin
        model_count <= model_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    load_pending_value[0] <= load_value;
    for (int stage = 1; stage < LOAD_DELAY; stage++) begin
      load_pending_value[stage] <= load_pending_value[stage-1];
    end
    count_history[0] <= model_count;
    for (int stage = 1; stage < HISTORY; stage++) begin
      count_history[stage] <= count_history[stage-1];
    end
  end

  // Track the offset rule
  logic [OFFSET_WIDTH-1:0] model_offset;
  logic                    offset_allowed;
  logic [OFFSET_WIDTH-1:0] edge_offset;
  logic                    expected_offset_error;

  assign offset_allowed = channel_idle || (pending_offset == model_offset);
  assign edge_offset = (token_in && offset_allowed) ? pending_offset : model_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_offset <= '0;
      expected_offset_error <= 1'b0;
    end else begin
      expected_offset_error <= token_in && !offset_allowed;
      if (token_in && offset_allowed) begin
        model_offset <= pending_offset;
      end
    end
  end

  // Constrain edges to what capture delivers. Each comes from a sample at or
  // after edge 0 and has at least one line seen in its own sample. No load
  // lands on its sample or the one before, because loads are taken only while
  // every channel is idle and the period choice reads the counts of those samples.
  logic [LINES-1:0] substituted_late;
  logic [COUNT_WIDTH-1:0] edge_count;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      substituted_late[line] = edge_late[edge_source[2*line+:2]];
    end
  end

  always_comb begin
    if (edge_valid) begin
      assume (rst_n);
      assume (cycles >= CAP_LATENCY + 2);
      assume (substituted_late != {LINES{1'b1}});
      if (edge_held) begin
        assume (!load_history[CAP_LATENCY + LOAD_DELAY] && !load_history[CAP_LATENCY + LOAD_DELAY + 1]);
      end else begin
        assume (!load_history[CAP_LATENCY + LOAD_DELAY - 1] && !load_history[CAP_LATENCY + LOAD_DELAY]);
      end
    end
    if (!rst_n) begin
      assume (!load_valid);
    end
  end

  assign edge_count = edge_held ? count_history[CAP_LATENCY] : count_history[CAP_LATENCY-1];

  // Evaluate the time equation once the table words are back
  logic                    lookup_valid;
  logic [LINES-1:0]        lookup_late;
  logic [2*LINES-1:0]      lookup_source;
  logic [2*LINES-1:0]      lookup_lane;
  logic [COUNT_WIDTH-1:0]  lookup_count;
  logic [OFFSET_WIDTH-1:0] lookup_offset;
  logic                    lookup_token;
  logic signed [SUM_WIDTH-1:0] sum;
  logic signed [SUM_WIDTH-1:0] average;
  logic [TIME_WIDTH-1:0]   equation_time;

  always_ff @(posedge clk) begin
    lookup_valid <= rst_n && edge_valid && !flush;
    lookup_token <= rst_n && token_in;
    lookup_late <= edge_late;
    lookup_source <= edge_source;
    lookup_count <= edge_count;
    lookup_offset <= edge_offset;
    for (int line = 0; line < LINES; line++) begin
      lookup_lane[2*line+:2] <= edge_code[line*`HL_CODE_WIDTH+:2];
    end
  end

  always_comb begin
    sum = '0;
    for (int line = 0; line < LINES; line++) begin
      logic [1:0] from;
      logic [1:0] lane;
      from = lookup_source[2*line+:2];
      lane = lookup_lane[2*from+:2];
      sum = sum + SUM_WIDTH'(table_word[from*64+lane*LANE_WIDTH+:VALUE_WIDTH]) -
            (lookup_late[from] ? SUM_WIDTH'(`HL_PERIOD_LSB) : '0);
    end
    average = (sum + SUM_WIDTH'(2)) >>> 2;
    equation_time = {lookup_count, {FRAC_WIDTH{1'b0}}} - TIME_WIDTH'(average) +
                    TIME_WIDTH'($signed(lookup_offset));
  end

  // Carry the expected tags to the output, dropping them on a flush
  logic [LATENCY-1:1] expected_valid;
  logic [LATENCY-1:1] expected_token;
  logic [TIME_WIDTH-1:0] expected_time [1:LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= '0;
      expected_token <= '0;
    end else begin
      expected_valid <= flush ? '0 : {expected_valid[LATENCY-2:1], lookup_valid};
      expected_token <= {expected_token[LATENCY-2:1], lookup_token};
    end
    expected_time[1] <= equation_time;
    for (int stage = 2; stage < LATENCY; stage++) begin
      expected_time[stage] <= expected_time[stage-1];
    end
  end

  // Check every tag against the equation
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      assert (coarse_count == model_count);
      assert (tag_valid == expected_valid[LATENCY-1]);
      if (expected_valid[LATENCY-1]) begin
        assert (tag_time == expected_time[LATENCY-1]);
      end
      assert (token_out == expected_token[LATENCY-1]);
      assert (active_offset == model_offset);
      assert (offset_error == expected_offset_error);
    end
  end

endmodule
