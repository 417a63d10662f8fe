// Table build from the calibration histograms

`include "hl_defs.vh"
`include "hl_cdt_defs.vh"

module hl_cdt_build (
    input                                          clk,
    input                                          rst_n,
    input                                          flush,
    input                                          start,
    input      [               `HL_CDT_K_WIDTH-1:0] k,
    input      [               `HL_GUARD_WIDTH-1:0] guard,
    output     [                     `HL_LINES-1:0] walk_read,
    output     [        `HL_CDT_BIN_ADDR_WIDTH-1:0] walk_code,
    input      [`HL_LINES*`HL_CDT_BIN_WIDTH-1:0]   walk_data,
    output                                         table_valid,
    output                                         window_valid,
    input                                          write_ready,
    output     [                               1:0] write_line,
    output     [                `HL_CODE_WIDTH-1:0] write_code,
    output     [               `HL_TABLE_WIDTH-1:0] write_value,
    output     [                `HL_CODE_WIDTH-1:0] write_window,
    output     [               `HL_GUARD_WIDTH-1:0] write_guard,
    output                                         finished
);

  localparam integer LINES = `HL_LINES;
  localparam integer BIN_WIDTH = `HL_CDT_BIN_WIDTH;
  localparam integer ADDR_WIDTH = `HL_CDT_BIN_ADDR_WIDTH;
  localparam integer CODE_WIDTH = `HL_CODE_WIDTH;
  localparam integer VALUE_WIDTH = `HL_TABLE_WIDTH;
  localparam integer GUARD_WIDTH = `HL_GUARD_WIDTH;
  localparam integer K_WIDTH = `HL_CDT_K_WIDTH;
  localparam integer SUM_WIDTH = BIN_WIDTH + 2;
  localparam integer SHIFT_WIDTH = 4;
  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_ADDR_WIDTH = 3;
  localparam integer ENTRY_WIDTH = 2 + CODE_WIDTH + VALUE_WIDTH;
  localparam [ADDR_WIDTH-1:0] LAST_CODE = `HL_CODES - 1;
  localparam [CODE_WIDTH:0] WINDOW_FULL = `HL_CODES;
  localparam [FIFO_ADDR_WIDTH:0] FIFO_FULL = FIFO_DEPTH[FIFO_ADDR_WIDTH:0];
  localparam [FIFO_ADDR_WIDTH-1:0] POINTER_ONE = 1;
  localparam [K_WIDTH-1:0] SHIFT_BASE = 5'd11;
  localparam [K_WIDTH-1:0] ROUND_BASE = 5'd12;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_TABLE = 2'd1;
  localparam [1:0] PHASE_WINDOW = 2'd2;

  reg  [                  1:0] phase_reg;
  reg  [                  1:0] issue_line_reg;
  reg  [       ADDR_WIDTH-1:0] issue_code_reg;
  reg                          issue_done_reg;
  reg  [    FIFO_ADDR_WIDTH:0] credit_reg;
  wire                         issue;
  wire                         issue_last;

  // Walk stages
  reg                          read_valid_reg;
  reg  [                  1:0] read_line_reg;
  reg  [       ADDR_WIDTH-1:0] read_code_reg;
  reg                          bin_valid_reg;
  reg  [                  1:0] bin_line_reg;
  reg  [       ADDR_WIDTH-1:0] bin_code_reg;
  reg  [        BIN_WIDTH-1:0] bin_reg;
  reg                          twice_valid_reg;
  reg  [                  1:0] twice_line_reg;
  reg  [       ADDR_WIDTH-1:0] twice_code_reg;
  reg  [        SUM_WIDTH-1:0] twice_reg;
  reg                          round_valid_reg;
  reg  [                  1:0] round_line_reg;
  reg  [       ADDR_WIDTH-1:0] round_code_reg;
  reg  [        SUM_WIDTH-1:0] rounded_reg;
  reg  [        BIN_WIDTH-1:0] below_reg;
  reg  [        BIN_WIDTH-1:0] line_bin;
  wire [        BIN_WIDTH-1:0] below;
  wire [        SUM_WIDTH-1:0] shifted;
  reg  [      SHIFT_WIDTH-1:0] shift_reg;
  reg  [        SUM_WIDTH-1:0] round_reg;

  reg                          data_rst_n_reg;

  // Highest non-empty bin per line
  reg  [            LINES-1:0] filled_reg;
  reg  [LINES*CODE_WIDTH-1:0] highest_reg;

  // Entry FIFO
  reg  [      ENTRY_WIDTH-1:0] fifo_reg        [0:FIFO_DEPTH-1];
  reg  [  FIFO_ADDR_WIDTH-1:0] fifo_write_reg;
  reg  [  FIFO_ADDR_WIDTH-1:0] fifo_read_reg;
  reg  [    FIFO_ADDR_WIDTH:0] fifo_count_reg;
  wire                         fifo_push;
  wire                         fifo_pop;
  wire [      ENTRY_WIDTH-1:0] fifo_head;
  wire                         walk_empty;

  // Windows
  reg  [                  1:0] window_line_reg;
  reg  [ LINES*CODE_WIDTH-1:0] window_reg;
  reg                          finished_reg;

  integer line;
  genvar window_line;

  // Register the reset of the data registers
  always @(posedge clk) begin
    data_rst_n_reg <= rst_n;
  end

  // Step through every code of every line, as far as the FIFO has room
  assign issue = (phase_reg == PHASE_TABLE) && !issue_done_reg && (credit_reg != {(FIFO_ADDR_WIDTH + 1) {1'b0}});
  assign issue_last = (issue_line_reg == 2'd3) && (issue_code_reg == LAST_CODE);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_reg <= PHASE_IDLE;
      issue_line_reg <= 2'd0;
      issue_code_reg <= {ADDR_WIDTH{1'b0}};
      issue_done_reg <= 1'b0;
      credit_reg <= FIFO_FULL;
      window_line_reg <= 2'd0;
      finished_reg <= 1'b0;
    end else begin
      finished_reg <= 1'b0;
      credit_reg <= credit_reg - {{FIFO_ADDR_WIDTH{1'b0}}, issue} + {{FIFO_ADDR_WIDTH{1'b0}}, fifo_pop};
      case (phase_reg)
        PHASE_IDLE: begin
          if (start) begin
            phase_reg <= PHASE_TABLE;
            issue_line_reg <= 2'd0;
            issue_code_reg <= {ADDR_WIDTH{1'b0}};
            issue_done_reg <= 1'b0;
            window_line_reg <= 2'd0;
          end
        end
        PHASE_TABLE: begin
          if (issue) begin
            issue_done_reg <= issue_last;
            if (issue_code_reg == LAST_CODE) begin
              issue_code_reg <= {ADDR_WIDTH{1'b0}};
              issue_line_reg <= issue_line_reg + 2'd1;
            end else begin
              issue_code_reg <= issue_code_reg + 1'b1;
            end
          end
          if (issue_done_reg && walk_empty) begin
            phase_reg <= PHASE_WINDOW;
          end
        end
        PHASE_WINDOW: begin
          if (write_ready) begin
            window_line_reg <= window_line_reg + 2'd1;
            if (window_line_reg == 2'd3) begin
              phase_reg <= PHASE_IDLE;
              finished_reg <= 1'b1;
            end
          end
        end
        default: begin
          phase_reg <= PHASE_IDLE;
        end
      endcase
    end
  end

  // Take the shift and rounding of this K
  always @(posedge clk) begin
    if (start) begin
      shift_reg <= k[SHIFT_WIDTH-1:0] - SHIFT_BASE[SHIFT_WIDTH-1:0];
      round_reg <= {{(SUM_WIDTH - 1) {1'b0}}, 1'b1} << (k - ROUND_BASE);
    end
  end

  // Read each bin, which the histogram clears behind the read
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
      bin_valid_reg <= 1'b0;
      twice_valid_reg <= 1'b0;
      round_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= issue;
      bin_valid_reg <= read_valid_reg;
      twice_valid_reg <= bin_valid_reg;
      round_valid_reg <= twice_valid_reg;
    end
  end

  always @* begin
    line_bin = {BIN_WIDTH{1'b0}};
    for (line = 0; line < LINES; line = line + 1) begin
      if (read_line_reg == line[1:0]) begin
        line_bin = walk_data[line*BIN_WIDTH+:BIN_WIDTH];
      end
    end
  end

  always @(posedge clk) begin
    read_line_reg <= issue_line_reg;
    read_code_reg <= issue_code_reg;
    bin_line_reg <= read_line_reg;
    bin_code_reg <= read_code_reg;
    bin_reg <= line_bin;
  end

  // Sum the bins below, twice, plus this bin
  assign below = (bin_code_reg == {ADDR_WIDTH{1'b0}}) ? {BIN_WIDTH{1'b0}} : below_reg;

  always @(posedge clk) begin
    if (bin_valid_reg) begin
      below_reg <= below + bin_reg;
    end
    twice_line_reg <= bin_line_reg;
    twice_code_reg <= bin_code_reg;
    twice_reg <= {1'b0, below, 1'b0} + {2'b00, bin_reg};
  end

  // Track the highest non-empty bin of each line
  always @(posedge clk) begin
    if (!data_rst_n_reg || start) begin
      filled_reg <= {LINES{1'b0}};
      highest_reg <= {(LINES * CODE_WIDTH) {1'b0}};
    end else if (bin_valid_reg && (bin_reg != {BIN_WIDTH{1'b0}})) begin
      filled_reg[bin_line_reg] <= 1'b1;
      highest_reg[bin_line_reg*CODE_WIDTH+:CODE_WIDTH] <= bin_code_reg;
    end
  end

  // Round, then scale to LSB
  always @(posedge clk) begin
    round_line_reg <= twice_line_reg;
    round_code_reg <= twice_code_reg;
    rounded_reg <= twice_reg + round_reg;
  end

  assign shifted = rounded_reg >> shift_reg;

  // The value is at most 4,096 after the shift
  wire unused_shifted = ^shifted[SUM_WIDTH-1:VALUE_WIDTH];

  // Queue entries for the table port
  assign fifo_push = round_valid_reg;
  assign fifo_pop = (phase_reg == PHASE_TABLE) && (fifo_count_reg != {(FIFO_ADDR_WIDTH + 1) {1'b0}}) && write_ready;
  assign fifo_head = fifo_reg[fifo_read_reg];

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_reg[fifo_write_reg] <= {round_line_reg, round_code_reg, shifted[VALUE_WIDTH-1:0]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fifo_write_reg <= {FIFO_ADDR_WIDTH{1'b0}};
      fifo_read_reg <= {FIFO_ADDR_WIDTH{1'b0}};
      fifo_count_reg <= {(FIFO_ADDR_WIDTH + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_write_reg <= fifo_write_reg + POINTER_ONE;
      end
      if (fifo_pop) begin
        fifo_read_reg <= fifo_read_reg + POINTER_ONE;
      end
      fifo_count_reg <= fifo_count_reg + {{FIFO_ADDR_WIDTH{1'b0}}, fifo_push} - {{FIFO_ADDR_WIDTH{1'b0}}, fifo_pop};
    end
  end

  assign walk_empty = !read_valid_reg && !bin_valid_reg && !twice_valid_reg && !round_valid_reg
                      && (fifo_count_reg == {(FIFO_ADDR_WIDTH + 1) {1'b0}});

  // Place each window a guard past the highest non-empty bin. The bins are
  // final several clocks before the window phase, so the windows are registered.
  generate
    for (window_line = 0; window_line < LINES; window_line = window_line + 1) begin : g_window
      wire [CODE_WIDTH:0] window_sum;

      assign window_sum = {1'b0, highest_reg[window_line*CODE_WIDTH+:CODE_WIDTH]}
                          + {{(CODE_WIDTH - GUARD_WIDTH + 1) {1'b0}}, guard} + {{CODE_WIDTH{1'b0}}, 1'b1};

      always @(posedge clk) begin
        if (!filled_reg[window_line] || (window_sum > WINDOW_FULL)) begin
          window_reg[window_line*CODE_WIDTH+:CODE_WIDTH] <= WINDOW_FULL[CODE_WIDTH-1:0];
        end else begin
          window_reg[window_line*CODE_WIDTH+:CODE_WIDTH] <= window_sum[CODE_WIDTH-1:0];
        end
      end
    end
  endgenerate

  assign walk_read = {LINES{issue}} & ({{(LINES - 1) {1'b0}}, 1'b1} << issue_line_reg);
  assign walk_code = issue_code_reg;
  assign table_valid = (phase_reg == PHASE_TABLE) && (fifo_count_reg != {(FIFO_ADDR_WIDTH + 1) {1'b0}});
  assign window_valid = (phase_reg == PHASE_WINDOW);
  assign write_line = (phase_reg == PHASE_WINDOW) ? window_line_reg : fifo_head[ENTRY_WIDTH-1-:2];
  assign write_code = fifo_head[VALUE_WIDTH+:CODE_WIDTH];
  assign write_value = fifo_head[VALUE_WIDTH-1:0];
  assign write_window = window_reg[window_line_reg*CODE_WIDTH+:CODE_WIDTH];
  assign write_guard = guard;
  assign finished = finished_reg;

endmodule
