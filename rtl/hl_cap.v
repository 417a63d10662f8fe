// Channel capture and encoder

`include "hl_defs.vh"

module hl_cap (
    input                                    clk,
    input                                    rst_n,
    input                                    flush,
    input  [         `HL_LINES*`HL_TAPS-1:0] tap_data,
    input                                    apply_token,
    input                                    pending_enable,
    input                                    table_ready,
    input                                    active_version,
    input  [   `HL_LINES*`HL_CODE_WIDTH-1:0] active_window,
    input  [  `HL_LINES*`HL_GUARD_WIDTH-1:0] active_guard,
    input                                    cal_enable,
    input                                    cal_falling,
    output                                   edge_valid,
    output                                   edge_falling,
    output                                   edge_held,
    output                                   edge_version,
    output [   `HL_LINES*`HL_CODE_WIDTH-1:0] edge_code,
    output [                  `HL_LINES-1:0] edge_late,
    output [`HL_LINES*$clog2(`HL_LINES)-1:0] edge_source,
    output                                   edge_missing,
    output                                   token_out,
    output                                   active_enable,
    output [                            1:0] miss_count,
    output [                  `HL_LINES-1:0] cal_hit_valid,
    output [   `HL_LINES*`HL_CODE_WIDTH-1:0] cal_hit_code,
    output                                   busy
);

  localparam integer POLARITIES = 2;
  localparam integer RISING = 0;
  localparam integer FALLING = 1;
  localparam integer LINE_WIDTH = $clog2(`HL_LINES);
  localparam integer CODES_WIDTH = `HL_LINES * `HL_CODE_WIDTH;
  localparam integer SOURCES_WIDTH = `HL_LINES * LINE_WIDTH;
  localparam integer TERM_WIDTH = `HL_CODE_WIDTH + 1;
  localparam integer KEY_WIDTH = TERM_WIDTH + LINE_WIDTH;

  // Line results reach acceptance at stage 4 and calibration hits at stage 5, and the
  // output register is stage 7, so these counts set the latency together with the lines.
  localparam integer SEARCH_STAGES = 4;
  localparam integer CAL_STAGES = 5;
  localparam integer TOKEN_STAGES = 6;

  // Enable in force for new samples
  reg                                 enable_reg;
  wire                                sample_enable;
  reg                                 started_reg;
  wire                                sample_valid;

  // Sample side band, one bit per stage
  reg  [           SEARCH_STAGES-1:0] live_reg;
  reg  [           SEARCH_STAGES-3:0] active_reg;
  wire                                sample_active;
  reg  [           SEARCH_STAGES-1:0] version_reg;
  reg  [            TOKEN_STAGES-1:0] token_reg;
  reg  [              CAL_STAGES-1:0] cal_enable_reg;
  reg  [              CAL_STAGES-1:0] cal_falling_reg;

  // Line results
  wire [               `HL_LINES-1:0] line_active;
  reg  [               `HL_LINES-1:0] line_active_reg;
  wire [    POLARITIES*`HL_LINES-1:0] line_found;
  wire [  POLARITIES*CODES_WIDTH-1:0] line_code;
  wire [    POLARITIES*`HL_LINES-1:0] line_miss;
  wire [    POLARITIES*`HL_LINES-1:0] line_cal_hit;
  wire [  POLARITIES*CODES_WIDTH-1:0] line_cal_code;

  // Acceptance stage
  reg  [              POLARITIES-1:0] accept_reg;
  reg  [              POLARITIES-1:0] accept_miss_reg;
  reg  [    POLARITIES*`HL_LINES-1:0] own_found_reg;
  reg  [  POLARITIES*CODES_WIDTH-1:0] own_code_reg;
  reg                                 accept_version_reg;
  wire [              POLARITIES-1:0] accept_next;
  wire [              POLARITIES-1:0] accept_miss_next;

  // Assembly stage
  reg  [              POLARITIES-1:0] assembled_reg;
  reg  [              POLARITIES-1:0] assembled_miss_reg;
  reg  [  POLARITIES*CODES_WIDTH-1:0] assembled_code_reg;
  reg  [    POLARITIES*`HL_LINES-1:0] assembled_late_reg;
  reg  [POLARITIES*SOURCES_WIDTH-1:0] assembled_source_reg;
  reg  [              POLARITIES-1:0] assembled_missing_reg;
  reg                                 assembled_version_reg;
  reg  [               `HL_LINES-1:0] assembled_cal_hit_reg;
  reg  [             CODES_WIDTH-1:0] assembled_cal_code_reg;
  wire [  POLARITIES*CODES_WIDTH-1:0] assembled_code_next;
  wire [    POLARITIES*`HL_LINES-1:0] assembled_late_next;
  wire [POLARITIES*SOURCES_WIDTH-1:0] assembled_source_next;
  wire [              POLARITIES-1:0] assembled_missing_next;
  wire [               `HL_LINES-1:0] cal_hit_next;
  wire [             CODES_WIDTH-1:0] cal_code_next;

  // Order keys
  wire [    POLARITIES*KEY_WIDTH-1:0] order_key;
  wire                                both_edges;
  wire                                rising_first;
  wire                                first_falling;
  wire                                second_falling;

  // Held second edge
  reg                                 hold_valid_reg;
  reg                                 hold_falling_reg;
  reg                                 hold_version_reg;
  reg  [             CODES_WIDTH-1:0] hold_code_reg;
  reg  [               `HL_LINES-1:0] hold_late_reg;
  reg  [           SOURCES_WIDTH-1:0] hold_source_reg;
  reg                                 hold_missing_reg;
  reg                                 token_defer_reg;

  // Outputs
  reg                                 edge_valid_reg;
  reg                                 edge_falling_reg;
  reg                                 edge_held_reg;
  reg                                 edge_version_reg;
  reg  [             CODES_WIDTH-1:0] edge_code_reg;
  reg  [               `HL_LINES-1:0] edge_late_reg;
  reg  [           SOURCES_WIDTH-1:0] edge_source_reg;
  reg                                 edge_missing_reg;
  reg                                 token_out_reg;
  reg  [                         1:0] miss_count_reg;
  reg  [               `HL_LINES-1:0] cal_hit_valid_reg;
  reg  [             CODES_WIDTH-1:0] cal_hit_code_reg;

  genvar line;
  genvar polarity;

  // Latch the pending enable with the token
  assign sample_enable = apply_token ? pending_enable : enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= sample_enable;
    end
  end

  // Drop the vector taken while in reset, which is no sample
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
    end else begin
      started_reg <= 1'b1;
    end
  end

  assign sample_valid = started_reg & !flush;

  // Carry the sample side band along the search
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      live_reg   <= {SEARCH_STAGES{1'b0}};
      active_reg <= {(SEARCH_STAGES - 2) {1'b0}};
    end else begin
      live_reg   <= {live_reg[SEARCH_STAGES-2:0], started_reg & sample_enable & table_ready};
      active_reg <= {active_reg[SEARCH_STAGES-4:0], sample_active};
    end
  end

  // Track live samples that show a transition, since only they can become edges.
  // The transition flag of each line is registered beside its taps first, because
  // the taps of a channel are spread too far for one clock to the busy status.
  always @(posedge clk) begin
    line_active_reg <= line_active;
  end

  assign sample_active = live_reg[1] & |line_active_reg;

  // Carry tokens and calibration settings to the output
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      token_reg <= {TOKEN_STAGES{1'b0}};
    end else begin
      token_reg <= {token_reg[TOKEN_STAGES-2:0], apply_token};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_enable_reg <= {CAL_STAGES{1'b0}};
    end else begin
      cal_enable_reg <= {cal_enable_reg[CAL_STAGES-2:0], cal_enable};
    end
  end

  always @(posedge clk) begin
    version_reg <= {version_reg[SEARCH_STAGES-2:0], active_version};
    cal_falling_reg <= {cal_falling_reg[CAL_STAGES-2:0], cal_falling};
  end

  // Search every line
  generate
    for (line = 0; line < `HL_LINES; line = line + 1) begin : g_line
      hl_cap_line u_line (
          .clk             (clk),
          .rst_n           (rst_n),
          .flush           (flush),
          .sample_valid    (sample_valid),
          .tap_data        (tap_data[line*`HL_TAPS+:`HL_TAPS]),
          .window          (active_window[line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]),
          .guard           (active_guard[line*`HL_GUARD_WIDTH+:`HL_GUARD_WIDTH]),
          .active          (line_active[line]),
          .rising_found    (line_found[RISING*`HL_LINES+line]),
          .rising_code     (line_code[RISING*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]),
          .rising_miss     (line_miss[RISING*`HL_LINES+line]),
          .rising_cal_hit  (line_cal_hit[RISING*`HL_LINES+line]),
          .rising_cal_code (line_cal_code[RISING*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]),
          .falling_found   (line_found[FALLING*`HL_LINES+line]),
          .falling_code    (line_code[FALLING*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]),
          .falling_miss    (line_miss[FALLING*`HL_LINES+line]),
          .falling_cal_hit (line_cal_hit[FALLING*`HL_LINES+line]),
          .falling_cal_code(line_cal_code[FALLING*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH])
      );
    end
  endgenerate

  generate
    for (polarity = 0; polarity < POLARITIES; polarity = polarity + 1) begin : g_polarity
      wire [`HL_LINES-1:0] found = line_found[polarity*`HL_LINES+:`HL_LINES];
      wire [`HL_LINES-1:0] own_found = own_found_reg[polarity*`HL_LINES+:`HL_LINES];
      wire [CODES_WIDTH-1:0] own_code = own_code_reg[polarity*CODES_WIDTH+:CODES_WIDTH];
      wire [CODES_WIDTH-1:0] next_code = line_code[polarity*CODES_WIDTH+:CODES_WIDTH];
      wire [`HL_LINES-1:0] present = own_found | found;
      wire [CODES_WIDTH-1:0] contributed_code;
      wire dead = accept_reg[polarity] | assembled_reg[polarity];
      reg [KEY_WIDTH-1:0] key;
      integer term;

      // Accept when a line has a candidate outside the dead time
      assign accept_next[polarity] = live_reg[SEARCH_STAGES-1] & !dead & |found;
      assign accept_miss_next[polarity] = live_reg[SEARCH_STAGES-1] & !dead & !(|found)
          & |line_miss[polarity*`HL_LINES+:`HL_LINES];

      // Take each line from this sample or else from the next one
      for (line = 0; line < `HL_LINES; line = line + 1) begin : g_contribution
        assign contributed_code[line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH] = own_found[line]
            ? own_code[line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]
            : next_code[line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH];
      end

      // Serve a missing line from line xor 1, xor 2, then xor 3
      for (line = 0; line < `HL_LINES; line = line + 1) begin : g_substitute
        localparam [LINE_WIDTH-1:0] SELF = line;
        localparam [LINE_WIDTH-1:0] FIRST = line ^ 1;
        localparam [LINE_WIDTH-1:0] SECOND = line ^ 2;
        localparam [LINE_WIDTH-1:0] THIRD = line ^ 3;
        wire [LINE_WIDTH-1:0] source = present[SELF] ? SELF
            : present[FIRST] ? FIRST
            : present[SECOND] ? SECOND
            : THIRD;

        assign assembled_source_next[polarity*SOURCES_WIDTH+line*LINE_WIDTH+:LINE_WIDTH] = source;
        assign assembled_code_next[polarity*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH] =
            contributed_code[source*`HL_CODE_WIDTH+:`HL_CODE_WIDTH];
        assign assembled_late_next[polarity*`HL_LINES+line] = !own_found[source];
      end

      assign assembled_missing_next[polarity] = !(&present);

      // Sum 256 * (1 - late) + code over the lines
      always @(*) begin
        key = {KEY_WIDTH{1'b0}};
        for (term = 0; term < `HL_LINES; term = term + 1) begin
          key = key + {{LINE_WIDTH{1'b0}},
                       !assembled_late_reg[polarity*`HL_LINES+term],
                       assembled_code_reg[polarity*CODES_WIDTH+term*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]};
        end
      end

      assign order_key[polarity*KEY_WIDTH+:KEY_WIDTH] = key;
    end
  endgenerate

  // Acceptance stage
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      accept_reg <= {POLARITIES{1'b0}};
      accept_miss_reg <= {POLARITIES{1'b0}};
    end else begin
      accept_reg <= accept_next;
      accept_miss_reg <= accept_miss_next;
    end
  end

  always @(posedge clk) begin
    own_found_reg <= line_found;
    own_code_reg <= line_code;
    accept_version_reg <= version_reg[SEARCH_STAGES-1];
  end

  // Pick the calibration polarity
  generate
    for (line = 0; line < `HL_LINES; line = line + 1) begin : g_cal
      assign cal_hit_next[line] = cal_enable_reg[CAL_STAGES-1] & (cal_falling_reg[CAL_STAGES-1]
          ? line_cal_hit[FALLING*`HL_LINES+line] : line_cal_hit[RISING*`HL_LINES+line]);
      assign cal_code_next[line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH] = cal_falling_reg[CAL_STAGES-1]
          ? line_cal_code[FALLING*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH]
          : line_cal_code[RISING*CODES_WIDTH+line*`HL_CODE_WIDTH+:`HL_CODE_WIDTH];
    end
  endgenerate

  // Assembly stage
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      assembled_reg <= {POLARITIES{1'b0}};
      assembled_miss_reg <= {POLARITIES{1'b0}};
      assembled_cal_hit_reg <= {`HL_LINES{1'b0}};
    end else begin
      assembled_reg <= accept_reg;
      assembled_miss_reg <= accept_miss_reg;
      assembled_cal_hit_reg <= cal_hit_next;
    end
  end

  always @(posedge clk) begin
    assembled_code_reg <= assembled_code_next;
    assembled_late_reg <= assembled_late_next;
    assembled_source_reg <= assembled_source_next;
    assembled_missing_reg <= assembled_missing_next;
    assembled_version_reg <= accept_version_reg;
    assembled_cal_code_reg <= cal_code_next;
  end

  // Order two edges of one sample, older first and rising on a tie
  assign both_edges = assembled_reg[RISING] & assembled_reg[FALLING];
  assign rising_first = !assembled_reg[FALLING]
      | (assembled_reg[RISING] & (order_key[RISING*KEY_WIDTH+:KEY_WIDTH] >= order_key[FALLING*KEY_WIDTH+:KEY_WIDTH]));
  assign first_falling = !rising_first;
  assign second_falling = rising_first;

  // Hold the second edge for one clock
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= both_edges;
    end
  end

  always @(posedge clk) begin
    hold_falling_reg <= second_falling;
    hold_version_reg <= assembled_version_reg;
    hold_code_reg <= assembled_code_reg[second_falling*CODES_WIDTH+:CODES_WIDTH];
    hold_late_reg <= assembled_late_reg[second_falling*`HL_LINES+:`HL_LINES];
    hold_source_reg <= assembled_source_reg[second_falling*SOURCES_WIDTH+:SOURCES_WIDTH];
    hold_missing_reg <= assembled_missing_reg[second_falling];
  end

  // Let a token wait one clock behind a held edge, which belongs to the old settings
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      token_out_reg   <= 1'b0;
      token_defer_reg <= 1'b0;
    end else begin
      token_out_reg   <= (token_reg[TOKEN_STAGES-1] & !hold_valid_reg) | token_defer_reg;
      token_defer_reg <= token_reg[TOKEN_STAGES-1] & hold_valid_reg;
    end
  end

  // Register the outputs, the held edge first
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      edge_valid_reg <= 1'b0;
      edge_held_reg <= 1'b0;
      miss_count_reg <= 2'd0;
      cal_hit_valid_reg <= {`HL_LINES{1'b0}};
    end else begin
      edge_valid_reg <= hold_valid_reg | (|assembled_reg);
      edge_held_reg <= hold_valid_reg;
      miss_count_reg <= {1'b0, assembled_miss_reg[RISING]} + {1'b0, assembled_miss_reg[FALLING]};
      cal_hit_valid_reg <= assembled_cal_hit_reg;
    end
  end

  always @(posedge clk) begin
    if (hold_valid_reg) begin
      edge_falling_reg <= hold_falling_reg;
      edge_version_reg <= hold_version_reg;
      edge_code_reg <= hold_code_reg;
      edge_late_reg <= hold_late_reg;
      edge_source_reg <= hold_source_reg;
      edge_missing_reg <= hold_missing_reg;
    end else begin
      edge_falling_reg <= first_falling;
      edge_version_reg <= assembled_version_reg;
      edge_code_reg <= assembled_code_reg[first_falling*CODES_WIDTH+:CODES_WIDTH];
      edge_late_reg <= assembled_late_reg[first_falling*`HL_LINES+:`HL_LINES];
      edge_source_reg <= assembled_source_reg[first_falling*SOURCES_WIDTH+:SOURCES_WIDTH];
      edge_missing_reg <= assembled_missing_reg[first_falling];
    end
    cal_hit_code_reg <= assembled_cal_code_reg;
  end

  assign edge_valid = edge_valid_reg;
  assign edge_falling = edge_falling_reg;
  assign edge_held = edge_held_reg;
  assign edge_version = edge_version_reg;
  assign edge_code = edge_code_reg;
  assign edge_late = edge_late_reg;
  assign edge_source = edge_source_reg;
  assign edge_missing = edge_missing_reg;
  assign token_out = token_out_reg;
  assign active_enable = enable_reg;
  assign miss_count = miss_count_reg;
  assign cal_hit_valid = cal_hit_valid_reg;
  assign cal_hit_code = cal_hit_code_reg;

  // Report any edge that can still leave, and any token. A live sample in the tap
  // stage counts whether or not it shows a transition, which is only known a clock later.
  assign busy = live_reg[0] | sample_active | |active_reg | |accept_reg | |assembled_reg
      | hold_valid_reg | edge_valid_reg | |token_reg | token_defer_reg | token_out_reg;

endmodule
