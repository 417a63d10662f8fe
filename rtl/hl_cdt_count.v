// Calibration hit counting

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_count #(
    parameter integer CHANNELS = 16
) (
    input                                          clk,
    input                                          rst_n,
    input                                          flush,
    input                                          start,
    input                                          counting,
    input  [                `HL_CHANNEL_WIDTH-1:0] run_channel,
    input                                          run_source,
    input  [             `HL_CDT_SETTLE_WIDTH-1:0] run_settle,
    input  [              `HL_CDT_LIMIT_WIDTH-1:0] run_limit,
    input                                          take_settings,
    input  [                  `HL_CDT_K_WIDTH-1:0] k,
    input  [                         CHANNELS-1:0] cal_select,
    input  [                CHANNELS*`HL_LINES-1:0] cal_hit_valid,
    input  [CHANNELS*`HL_LINES*`HL_CODE_WIDTH-1:0] cal_hit_code,
    input                                          clearing,
    input  [           `HL_CDT_BIN_ADDR_WIDTH-1:0] clear_code,
    input                                          clear_write,
    input  [                        `HL_LINES-1:0] walk_read,
    input  [           `HL_CDT_BIN_ADDR_WIDTH-1:0] walk_code,
    output [       `HL_LINES*`HL_CDT_BIN_WIDTH-1:0] walk_data,
    output [              `HL_CDT_LIMIT_WIDTH-1:0] elapsed,
    output [       `HL_LINES*`HL_CDT_BIN_WIDTH-1:0] line_count,
    output [                        `HL_LINES-1:0] line_done,
    output                                         histogram_busy,
    output                                         count_pending
);

  localparam integer LINES = `HL_LINES;
  localparam integer CHANNEL_WIDTH = `HL_CHANNEL_WIDTH;
  localparam integer CODE_WIDTH = `HL_CODE_WIDTH;
  localparam integer BIN_WIDTH = `HL_CDT_BIN_WIDTH;
  localparam integer SETTLE_WIDTH = `HL_CDT_SETTLE_WIDTH;
  localparam integer LIMIT_WIDTH = `HL_CDT_LIMIT_WIDTH;
  localparam integer HIT_DELAY = `HL_CDT_HIT_DELAY;
  localparam integer STABLE_WIDTH = SETTLE_WIDTH + 1;
  localparam [LIMIT_WIDTH-1:0] ELAPSED_ONE = 1;
  localparam [BIN_WIDTH-1:0] COUNT_ONE = 1;

  reg                         data_rst_n_reg;
  reg  [       BIN_WIDTH-1:0] count_last_reg;
  reg  [     LIMIT_WIDTH-1:0] elapsed_reg;
  reg  [    STABLE_WIDTH-1:0] stable_reg;
  reg  [       HIT_DELAY-1:0] use_pipe_reg;
  wire [        CHANNELS-1:0] run_mask;
  wire                        source_match;
  wire                        use_now;
  reg  [           LINES-1:0] hit_valid_reg;
  reg  [LINES*CODE_WIDTH-1:0] hit_code_reg;
  reg  [           LINES-1:0] selected_valid;
  reg  [LINES*CODE_WIDTH-1:0] selected_code;
  wire [           LINES-1:0] accept;
  reg  [           LINES-1:0] count_valid_reg;
  reg  [LINES*CODE_WIDTH-1:0] count_code_reg;
  reg  [ LINES*BIN_WIDTH-1:0] line_count_reg;
  reg  [           LINES-1:0] line_done_reg;
  wire [           LINES-1:0] bank_busy;

  integer index;
  genvar line;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Take N - 1 with the settings of a start
  always @(posedge clk) begin
    if (!data_rst_n_reg) begin
      count_last_reg <= {BIN_WIDTH{1'b0}};
    end else if (take_settings) begin
      count_last_reg <= (COUNT_ONE << k) - COUNT_ONE;
    end
  end

  // Count clocks of the run and cycles on the right source
  assign run_mask = {{(CHANNELS - 1) {1'b0}}, 1'b1} << run_channel;
  assign source_match = (|(cal_select & run_mask)) == run_source;
  assign use_now = counting && source_match
                   && (stable_reg >= {1'b0, run_settle})
                   && ((run_limit == {LIMIT_WIDTH{1'b0}}) || (elapsed_reg < run_limit));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      elapsed_reg <= {LIMIT_WIDTH{1'b0}};
      stable_reg <= {STABLE_WIDTH{1'b0}};
    end else begin
      if (elapsed_reg != {LIMIT_WIDTH{1'b1}}) begin
        elapsed_reg <= elapsed_reg + ELAPSED_ONE;
      end
      if (!source_match) begin
        stable_reg <= {STABLE_WIDTH{1'b0}};
      end else if (!stable_reg[STABLE_WIDTH-1]) begin
        stable_reg <= stable_reg + 1'b1;
      end
    end
  end

  // Delay the verdict on each sample to the clock its hits arrive
  always @(posedge clk) begin
    if (!rst_n) begin
      use_pipe_reg <= {HIT_DELAY{1'b0}};
    end else begin
      use_pipe_reg <= {use_pipe_reg[HIT_DELAY-2:0], use_now && !flush};
    end
  end

  // Take the hits of the channel under calibration
  always @* begin
    selected_valid = {LINES{1'b0}};
    selected_code = {(LINES * CODE_WIDTH) {1'b0}};
    for (index = 0; index < CHANNELS; index = index + 1) begin
      if (run_channel == index[CHANNEL_WIDTH-1:0]) begin
        selected_valid = cal_hit_valid[index*LINES+:LINES];
        selected_code = cal_hit_code[index*LINES*CODE_WIDTH+:LINES*CODE_WIDTH];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_reg <= {LINES{1'b0}};
    end else begin
      hit_valid_reg <= selected_valid;
    end
  end

  always @(posedge clk) begin
    hit_code_reg <= selected_code;
  end

  // Count each line up to N
  assign accept = hit_valid_reg & ~line_done_reg & {LINES{use_pipe_reg[HIT_DELAY-1] && counting}};

  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      always @(posedge clk) begin
        if (!data_rst_n_reg || flush || start) begin
          line_count_reg[line*BIN_WIDTH+:BIN_WIDTH] <= {BIN_WIDTH{1'b0}};
        end else if (accept[line]) begin
          line_count_reg[line*BIN_WIDTH+:BIN_WIDTH] <= line_count_reg[line*BIN_WIDTH+:BIN_WIDTH] + COUNT_ONE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush || start) begin
          line_done_reg[line] <= 1'b0;
        end else if (accept[line]) begin
          line_done_reg[line] <= (line_count_reg[line*BIN_WIDTH+:BIN_WIDTH] == count_last_reg);
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          count_valid_reg[line] <= 1'b0;
        end else begin
          count_valid_reg[line] <= accept[line];
        end
      end

      always @(posedge clk) begin
        count_code_reg[line*CODE_WIDTH+:CODE_WIDTH] <= hit_code_reg[line*CODE_WIDTH+:CODE_WIDTH];
      end

      hl_cdt_histogram u_histogram (
          .clk        (clk),
          .rst_n      (rst_n),
          .hit_valid  (count_valid_reg[line]),
          .hit_code   (count_code_reg[line*CODE_WIDTH+:CODE_WIDTH]),
          .walk_read  (walk_read[line]),
          .walk_code  (walk_code),
          .clear_write(clear_write || walk_read[line]),
          .clear_code (clearing ? clear_code : walk_code),
          .walk_data  (walk_data[line*BIN_WIDTH+:BIN_WIDTH]),
          .busy       (bank_busy[line])
      );
    end
  endgenerate

  assign elapsed = elapsed_reg;
  assign line_count = line_count_reg;
  assign line_done = line_done_reg;
  assign histogram_busy = |bank_busy;
  assign count_pending = |count_valid_reg;

endmodule
