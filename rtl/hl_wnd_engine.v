// Wander statistics engine

`include "hl_wnd_defs.vh"

module hl_wnd_engine (
    input                                                    clk,
    input                                                    rst_n,
    input                                                    clear,
    input                                                    sample_valid,
    input                                                    sample_missing,
    input  [                        `HL_WND_RAW_WIDTH-2:0]   sample_raw,
    input  [                      `HL_WND_PERIOD_WIDTH-1:0]  period,
    output                                                   busy,
    output [                       `HL_WND_COUNT_WIDTH-1:0]  samples,
    output [`HL_WND_COUNT_WIDTH-`HL_WND_COUNT_LOW_WIDTH-1:0]  samples_less,
    output [                       `HL_WND_COUNT_WIDTH-1:0]  missing,
    output [                          `HL_WND_TE_WIDTH-1:0]  te,
    output [                     `HL_WND_TIE_SUM_WIDTH-1:0]  tie_sum,
    output [                 `HL_WND_TIE_SQUARES_WIDTH-1:0]  tie_squares,
    output [   `HL_WND_N_COUNT*`HL_WND_MTIE_WIDTH-1:0]       mtie,
    output [   `HL_WND_N_COUNT*`HL_WND_TDEV_WIDTH-1:0]       tdev_sums
);

  localparam integer RAW_WIDTH = `HL_WND_RAW_WIDTH - 1;
  localparam integer STEP_WIDTH = 40;
  localparam integer PERIOD_WIDTH = `HL_WND_PERIOD_WIDTH;
  localparam integer COUNT_WIDTH = `HL_WND_COUNT_WIDTH;
  localparam integer TE_WIDTH = `HL_WND_TE_WIDTH;
  localparam integer TIE_SUM_WIDTH = `HL_WND_TIE_SUM_WIDTH;
  localparam integer PREFIX_WIDTH = `HL_WND_PREFIX_WIDTH;
  localparam integer MTIE_WIDTH = `HL_WND_MTIE_WIDTH;
  localparam integer INDEX_WIDTH = `HL_WND_INDEX_WIDTH;
  localparam integer N_COUNT = `HL_WND_N_COUNT;
  localparam integer N_SLOTS = 16;
  localparam integer SLICE_WIDTH = 16;
  localparam integer COUNT_LOW_WIDTH = `HL_WND_COUNT_LOW_WIDTH;
  localparam integer TOP_LSB = 2 * SLICE_WIDTH;
  localparam integer STEP_TOP_WIDTH = STEP_WIDTH - TOP_LSB;
  localparam integer TE_SLICES = TE_WIDTH / SLICE_WIDTH;
  localparam integer SUM_SLICES = TIE_SUM_WIDTH / SLICE_WIDTH;
  localparam [3:0] SQUARES_TARGET = 4'd10;
  localparam [3:0] LAST_SELECT = 4'd9;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_STEP = 4'd1;
  localparam [3:0] STATE_WRAP = 4'd2;
  localparam [3:0] STATE_CORRECT = 4'd3;
  localparam [3:0] STATE_TE = 4'd4;
  localparam [3:0] STATE_APPEND = 4'd5;
  localparam [3:0] STATE_SQUARE = 4'd6;
  localparam [3:0] STATE_MAXIMUM = 4'd7;
  localparam [3:0] STATE_MINIMUM = 4'd8;
  localparam [3:0] STATE_RANGE = 4'd9;
  localparam [3:0] STATE_MTIE = 4'd10;
  localparam [3:0] STATE_FETCH = 4'd11;
  localparam [3:0] STATE_TDEV = 4'd12;
  localparam [3:0] STATE_NEXT = 4'd13;

  reg  [              3:0] state_reg;
  reg  [              3:0] select_reg;
  reg                      first_reg;
  reg  [    RAW_WIDTH-1:0] raw_reg;
  reg  [    RAW_WIDTH-1:0] previous_raw_reg;
  reg  [   STEP_WIDTH-1:0] step_reg;
  reg  [   STEP_WIDTH-1:0] step_plus_reg;
  reg  [   STEP_WIDTH-1:0] step_minus_reg;
  reg                      below_reg;
  reg                      above_reg;
  reg  [   STEP_WIDTH-1:0] tie_reg;
  reg  [   STEP_WIDTH-1:0] tie_magnitude_reg;
  reg  [  COUNT_WIDTH-1:0] samples_reg;
  reg  [COUNT_WIDTH-COUNT_LOW_WIDTH-1:0] samples_less_reg;
  reg  [  COUNT_WIDTH-1:0] missing_reg;
  reg  [  COUNT_WIDTH-1:0] index_reg;
  reg  [     TE_WIDTH-1:0] te_reg;
  reg  [TIE_SUM_WIDTH-1:0] tie_sum_reg;
  reg  [     TE_WIDTH-1:0] maximum_reg;
  reg  [     TE_WIDTH-1:0] minimum_reg;
  reg  [   MTIE_WIDTH-1:0] range_reg;
  reg  [   MTIE_WIDTH-1:0] mtie_reg           [0:N_SLOTS-1];
  reg                      started_reg;
  reg  [     TE_WIDTH-1:0] ring_value_reg;

  // One bit per clock of the states that add a 16-bit slice per clock
  reg  [              2:0] step_part_reg;
  reg  [              2:0] wrap_part_reg;
  reg  [              3:0] te_part_reg;
  reg  [              3:0] sum_part_reg;
  reg  [              2:0] range_part_reg;
  reg  [              3:0] mtie_part_reg;

  // Carries from one slice to the next
  reg                      step_borrow_reg;
  reg                      below_carry_reg;
  reg                      above_borrow_reg;
  reg                      plus_carry_reg;
  reg                      minus_borrow_reg;
  reg                      magnitude_borrow_reg;
  reg                      te_carry_reg;
  reg                      sum_carry_reg;
  reg                      range_borrow_reg;
  reg                      mtie_greater_reg;
  reg                      samples_carry_reg;

  // Unwrap limits
  wire [   STEP_WIDTH-1:0] period_wide;
  wire [   STEP_WIDTH-1:0] half_wide;

  // Slice operands
  wire [   STEP_WIDTH-1:0] raw_wide;
  wire [   STEP_WIDTH-1:0] previous_wide;
  wire [TIE_SUM_WIDTH-1:0] tie_wide;
  wire [   MTIE_WIDTH-1:0] mtie_selected;
  wire [STEP_TOP_WIDTH-1:0] below_top;
  wire [STEP_TOP_WIDTH-1:0] above_top;
  wire [  SLICE_WIDTH-1:0] range_top;
  wire [  SLICE_WIDTH-1:0] mtie_top;
  wire                     mtie_greater;

  // Span limits of the selected n
  reg  [  COUNT_WIDTH-1:0] span;
  reg  [  COUNT_WIDTH-1:0] triple_span;

  // Sub-engine handshakes
  wire                     deque_start;
  wire                     deque_done;
  wire [     TE_WIDTH-1:0] deque_extreme;
  wire                     append;
  wire                     fetch;
  wire                     fetch_done;
  wire [ PREFIX_WIDTH-1:0] fetch_magnitude;
  wire                     square_start;
  wire [              3:0] square_target;
  wire [ PREFIX_WIDTH-1:0] square_operand;
  wire                     square_done;

  integer entry;
  integer slice;

  assign period_wide = {{(STEP_WIDTH - PERIOD_WIDTH) {1'b0}}, period};
  assign half_wide = {{(STEP_WIDTH - PERIOD_WIDTH + 1) {1'b0}}, period[PERIOD_WIDTH-1:1]};
  assign raw_wide = {{(STEP_WIDTH - RAW_WIDTH) {1'b0}}, raw_reg};
  assign previous_wide = {{(STEP_WIDTH - RAW_WIDTH) {1'b0}}, previous_raw_reg};
  assign tie_wide = {{(TIE_SUM_WIDTH - STEP_WIDTH) {tie_reg[STEP_WIDTH-1]}}, tie_reg};
  assign mtie_selected = mtie_reg[select_reg];

  always @(*) begin
    case (select_reg)
      4'd0: span = 40'd1;
      4'd1: span = 40'd2;
      4'd2: span = 40'd5;
      4'd3: span = 40'd10;
      4'd4: span = 40'd20;
      4'd5: span = 40'd50;
      4'd6: span = 40'd100;
      4'd7: span = 40'd200;
      4'd8: span = 40'd500;
      default: span = 40'd1000;
    endcase
    triple_span = span + {span[COUNT_WIDTH-2:0], 1'b0};
  end

  // Step through one sample: unwrap, TIE, ring, then every n in turn
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= STATE_IDLE;
      step_part_reg <= 3'd0;
      wrap_part_reg <= 3'd0;
      te_part_reg <= 4'd0;
      sum_part_reg <= 4'd0;
      range_part_reg <= 3'd0;
      mtie_part_reg <= 4'd0;
      samples_carry_reg <= 1'b0;
      select_reg <= 4'd0;
      samples_reg <= {COUNT_WIDTH{1'b0}};
      samples_less_reg <= {(COUNT_WIDTH - COUNT_LOW_WIDTH) {1'b1}};
      missing_reg <= {COUNT_WIDTH{1'b0}};
      started_reg <= 1'b0;
    end else begin
      step_part_reg <= {step_part_reg[1:0], 1'b0};
      wrap_part_reg <= {wrap_part_reg[1:0], 1'b0};
      te_part_reg <= {te_part_reg[2:0], 1'b0};
      sum_part_reg <= {sum_part_reg[2:0], 1'b0};
      range_part_reg <= {range_part_reg[1:0], 1'b0};
      mtie_part_reg <= {mtie_part_reg[2:0], 1'b0};
      case (state_reg)
        STATE_IDLE: begin
          if (sample_valid && sample_missing) begin
            missing_reg <= missing_reg + 40'd1;
          end else if (sample_valid) begin
            state_reg <= STATE_STEP;
            step_part_reg[0] <= 1'b1;
          end
        end
        STATE_STEP: begin
          if (step_part_reg[2]) begin
            state_reg <= STATE_WRAP;
            wrap_part_reg[0] <= 1'b1;
          end
        end
        STATE_WRAP: begin
          if (wrap_part_reg[2]) begin
            state_reg <= STATE_CORRECT;
          end
        end
        STATE_CORRECT: begin
          state_reg <= STATE_TE;
          te_part_reg[0] <= 1'b1;
          sum_part_reg[0] <= !first_reg;
        end
        STATE_TE: begin
          if (te_part_reg[2]) begin
            samples_reg[COUNT_LOW_WIDTH-1:0] <= samples_reg[COUNT_LOW_WIDTH-1:0] + 12'd1;
            samples_carry_reg <= &samples_reg[COUNT_LOW_WIDTH-1:0];
          end
          if (te_part_reg[3]) begin
            samples_reg[COUNT_WIDTH-1:COUNT_LOW_WIDTH] <= samples_reg[COUNT_WIDTH-1:COUNT_LOW_WIDTH] +
                                                          {{(COUNT_WIDTH - COUNT_LOW_WIDTH - 1) {1'b0}}, samples_carry_reg};
            samples_less_reg <= samples_less_reg + {{(COUNT_WIDTH - COUNT_LOW_WIDTH - 1) {1'b0}}, samples_carry_reg};
            started_reg <= 1'b1;
            state_reg <= STATE_APPEND;
          end
        end
        STATE_APPEND: begin
          select_reg <= 4'd0;
          state_reg <= first_reg ? STATE_MAXIMUM : STATE_SQUARE;
        end
        STATE_SQUARE: begin
          if (square_done) begin
            state_reg <= STATE_MAXIMUM;
          end
        end
        STATE_MAXIMUM: begin
          if (deque_done) begin
            state_reg <= STATE_MINIMUM;
          end
        end
        STATE_MINIMUM: begin
          if (deque_done) begin
            state_reg <= STATE_RANGE;
            range_part_reg[0] <= 1'b1;
          end
        end
        STATE_RANGE: begin
          if (range_part_reg[2]) begin
            state_reg <= STATE_MTIE;
            mtie_part_reg[0] <= 1'b1;
          end
        end
        STATE_MTIE: begin
          if (mtie_part_reg[3]) begin
            state_reg <= (samples_reg >= triple_span) ? STATE_FETCH : STATE_NEXT;
          end
        end
        STATE_FETCH: begin
          if (fetch_done) begin
            state_reg <= STATE_TDEV;
          end
        end
        STATE_TDEV: begin
          if (square_done) begin
            state_reg <= STATE_NEXT;
          end
        end
        default: begin
          select_reg <= select_reg + 4'd1;
          state_reg <= (select_reg == LAST_SELECT) ? STATE_IDLE : STATE_MAXIMUM;
        end
      endcase
    end
  end

  // Carry out of one slice
  function slice_carry;
    input [SLICE_WIDTH-1:0] left;
    input [SLICE_WIDTH-1:0] right;
    input carry_in;
    reg [SLICE_WIDTH:0] total;
    begin
      total = {1'b0, left} + {1'b0, right} + {{SLICE_WIDTH{1'b0}}, carry_in};
      slice_carry = total[SLICE_WIDTH];
    end
  endfunction

  // Borrow out of one slice
  function slice_borrow;
    input [SLICE_WIDTH-1:0] left;
    input [SLICE_WIDTH-1:0] right;
    input borrow_in;
    reg [SLICE_WIDTH:0] total;
    begin
      total = {1'b0, left} - {1'b0, right} - {{SLICE_WIDTH{1'b0}}, borrow_in};
      slice_borrow = total[SLICE_WIDTH];
    end
  endfunction

  // Top slices of the unwrap, bits 39:32
  assign below_top = step_reg[STEP_WIDTH-1:TOP_LSB] + half_wide[STEP_WIDTH-1:TOP_LSB] +
                     {{(STEP_TOP_WIDTH - 1) {1'b0}}, below_carry_reg};
  assign above_top = step_reg[STEP_WIDTH-1:TOP_LSB] - half_wide[STEP_WIDTH-1:TOP_LSB] -
                     {{(STEP_TOP_WIDTH - 1) {1'b0}}, above_borrow_reg};

  // Unwrap by the nominal period, one correction at most, a slice per clock.
  // The upper limit is the period less its half, so step - limit is formed as
  // step - half with period[0] as the first borrow.
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && sample_valid) begin
      raw_reg <= sample_raw;
    end
    if (step_part_reg[0]) begin
      first_reg <= !started_reg;
    end
    for (slice = 0; slice < 2; slice = slice + 1) begin
      if (step_part_reg[slice]) begin
        step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <=
            raw_wide[slice*SLICE_WIDTH+:SLICE_WIDTH] - previous_wide[slice*SLICE_WIDTH+:SLICE_WIDTH] -
            {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : step_borrow_reg};
        step_borrow_reg <= slice_borrow(raw_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                        previous_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                        (slice == 0) ? 1'b0 : step_borrow_reg);
      end
      if (wrap_part_reg[slice]) begin
        below_carry_reg <= slice_carry(step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                       half_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                       (slice == 0) ? 1'b0 : below_carry_reg);
        above_borrow_reg <= slice_borrow(step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                         half_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                         (slice == 0) ? period[0] : above_borrow_reg);
        step_plus_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <=
            step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] + period_wide[slice*SLICE_WIDTH+:SLICE_WIDTH] +
            {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : plus_carry_reg};
        plus_carry_reg <= slice_carry(step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                      period_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                      (slice == 0) ? 1'b0 : plus_carry_reg);
        step_minus_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <=
            step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] - period_wide[slice*SLICE_WIDTH+:SLICE_WIDTH] -
            {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : minus_borrow_reg};
        minus_borrow_reg <= slice_borrow(step_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                         period_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                         (slice == 0) ? 1'b0 : minus_borrow_reg);
      end
      if (te_part_reg[slice]) begin
        tie_magnitude_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <= tie_reg[STEP_WIDTH-1] ?
            {SLICE_WIDTH{1'b0}} - tie_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] -
            {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : magnitude_borrow_reg} :
            tie_reg[slice*SLICE_WIDTH+:SLICE_WIDTH];
        magnitude_borrow_reg <= slice_borrow({SLICE_WIDTH{1'b0}}, tie_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                             (slice == 0) ? 1'b0 : magnitude_borrow_reg);
      end
    end
    if (step_part_reg[2]) begin
      step_reg[STEP_WIDTH-1:TOP_LSB] <= raw_wide[STEP_WIDTH-1:TOP_LSB] - previous_wide[STEP_WIDTH-1:TOP_LSB] -
                                        {{(STEP_TOP_WIDTH - 1) {1'b0}}, step_borrow_reg};
    end
    if (wrap_part_reg[2]) begin
      below_reg <= below_top[STEP_TOP_WIDTH-1];
      above_reg <= !above_top[STEP_TOP_WIDTH-1];
      step_plus_reg[STEP_WIDTH-1:TOP_LSB] <= step_reg[STEP_WIDTH-1:TOP_LSB] + period_wide[STEP_WIDTH-1:TOP_LSB] +
                                             {{(STEP_TOP_WIDTH - 1) {1'b0}}, plus_carry_reg};
      step_minus_reg[STEP_WIDTH-1:TOP_LSB] <= step_reg[STEP_WIDTH-1:TOP_LSB] - period_wide[STEP_WIDTH-1:TOP_LSB] -
                                              {{(STEP_TOP_WIDTH - 1) {1'b0}}, minus_borrow_reg};
    end
    if (state_reg == STATE_CORRECT) begin
      tie_reg <= below_reg ? step_plus_reg : above_reg ? step_minus_reg : step_reg;
    end
    if (te_part_reg[0]) begin
      previous_raw_reg <= raw_reg;
      index_reg <= samples_reg;
    end
    if (te_part_reg[2]) begin
      tie_magnitude_reg[STEP_WIDTH-1:TOP_LSB] <= tie_reg[STEP_WIDTH-1] ?
          {STEP_TOP_WIDTH{1'b0}} - tie_reg[STEP_WIDTH-1:TOP_LSB] -
          {{(STEP_TOP_WIDTH - 1) {1'b0}}, magnitude_borrow_reg} :
          tie_reg[STEP_WIDTH-1:TOP_LSB];
    end
  end

  // Keep TE, the TIE sum and MTIE, a slice per clock. The first sample sets
  // TE to its raw value and leaves the sum.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      te_reg <= {TE_WIDTH{1'b0}};
      tie_sum_reg <= {TIE_SUM_WIDTH{1'b0}};
      for (entry = 0; entry < N_SLOTS; entry = entry + 1) begin
        mtie_reg[entry] <= {MTIE_WIDTH{1'b0}};
      end
    end else begin
      if (te_part_reg[0] && first_reg) begin
        te_reg <= {{(TE_WIDTH - RAW_WIDTH) {1'b0}}, raw_reg};
      end
      for (slice = 0; slice < TE_SLICES; slice = slice + 1) begin
        if (sum_part_reg[slice]) begin
          te_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <=
              te_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] + tie_wide[slice*SLICE_WIDTH+:SLICE_WIDTH] +
              {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : te_carry_reg};
        end
      end
      for (slice = 0; slice < SUM_SLICES; slice = slice + 1) begin
        if (sum_part_reg[slice]) begin
          tie_sum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <=
              tie_sum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] + tie_wide[slice*SLICE_WIDTH+:SLICE_WIDTH] +
              {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : sum_carry_reg};
        end
      end
      if (mtie_part_reg[3] && index_reg >= span && mtie_greater_reg) begin
        mtie_reg[select_reg] <= range_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (slice = 0; slice < TE_SLICES; slice = slice + 1) begin
      if (sum_part_reg[slice]) begin
        te_carry_reg <= slice_carry(te_reg[slice*SLICE_WIDTH+:SLICE_WIDTH], tie_wide[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                    (slice == 0) ? 1'b0 : te_carry_reg);
      end
    end
    for (slice = 0; slice < SUM_SLICES; slice = slice + 1) begin
      if (sum_part_reg[slice]) begin
        sum_carry_reg <= slice_carry(tie_sum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                     tie_wide[slice*SLICE_WIDTH+:SLICE_WIDTH], (slice == 0) ? 1'b0 : sum_carry_reg);
      end
    end
    if (te_part_reg[3]) begin
      ring_value_reg <= te_reg;
    end
  end

  // Take the range and compare it with MTIE(n) a slice per clock, from the
  // bottom up, so the top slice decides unless it is equal. MTIE(n) is
  // written a clock after the top slice.
  assign range_top = range_reg[MTIE_WIDTH-1:TOP_LSB];
  assign mtie_top = mtie_selected[MTIE_WIDTH-1:TOP_LSB];
  assign mtie_greater = (range_top > mtie_top) || (range_top == mtie_top && mtie_greater_reg);

  always @(posedge clk) begin
    if (state_reg == STATE_MAXIMUM && deque_done) begin
      maximum_reg <= deque_extreme;
    end
    if (state_reg == STATE_MINIMUM && deque_done) begin
      minimum_reg <= deque_extreme;
    end
    for (slice = 0; slice < TE_SLICES; slice = slice + 1) begin
      if (range_part_reg[slice]) begin
        range_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] <=
            maximum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] - minimum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] -
            {{(SLICE_WIDTH - 1) {1'b0}}, (slice == 0) ? 1'b0 : range_borrow_reg};
        range_borrow_reg <= slice_borrow(maximum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                         minimum_reg[slice*SLICE_WIDTH+:SLICE_WIDTH],
                                         (slice == 0) ? 1'b0 : range_borrow_reg);
      end
    end
    if (mtie_part_reg[2]) begin
      mtie_greater_reg <= mtie_greater;
    end
    for (slice = 0; slice < 2; slice = slice + 1) begin
      if (mtie_part_reg[slice]) begin
        mtie_greater_reg <= (range_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] > mtie_selected[slice*SLICE_WIDTH+:SLICE_WIDTH]) ||
                            (range_reg[slice*SLICE_WIDTH+:SLICE_WIDTH] == mtie_selected[slice*SLICE_WIDTH+:SLICE_WIDTH] &&
                             (slice != 0) && mtie_greater_reg);
      end
    end
  end

  // Start the sub-engines on entry to their states
  reg entered_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      entered_reg <= 1'b0;
    end else begin
      entered_reg <= !((state_reg == STATE_SQUARE && !square_done) ||
                       (state_reg == STATE_MAXIMUM && !deque_done) ||
                       (state_reg == STATE_MINIMUM && !deque_done) ||
                       (state_reg == STATE_FETCH && !fetch_done) ||
                       (state_reg == STATE_TDEV && !square_done));
    end
  end

  assign append = (state_reg == STATE_APPEND);
  assign deque_start = entered_reg && (state_reg == STATE_MAXIMUM || state_reg == STATE_MINIMUM);
  assign fetch = entered_reg && (state_reg == STATE_FETCH);
  assign square_start = entered_reg && (state_reg == STATE_SQUARE || state_reg == STATE_TDEV);
  assign square_target = (state_reg == STATE_SQUARE) ? SQUARES_TARGET : select_reg;
  assign square_operand = (state_reg == STATE_SQUARE) ?
                          {{(PREFIX_WIDTH - STEP_WIDTH) {1'b0}}, tie_magnitude_reg} : fetch_magnitude;

  hl_wnd_ring u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .append    (append),
      .value     (ring_value_reg),
      .position  (samples_reg[INDEX_WIDTH-1:0]),
      .fetch     (fetch),
      .select    (select_reg),
      .fetch_done(fetch_done),
      .magnitude (fetch_magnitude)
  );

  hl_wnd_deque u_deque (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (deque_start),
      .select (select_reg),
      .minimum(state_reg == STATE_MINIMUM),
      .value  (te_reg),
      .index  (index_reg[INDEX_WIDTH-1:0]),
      .done   (deque_done),
      .extreme(deque_extreme)
  );

  hl_wnd_tdev u_tdev (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (square_start),
      .target     (square_target),
      .operand    (square_operand),
      .done       (square_done),
      .tdev_sums  (tdev_sums),
      .tie_squares(tie_squares)
  );

  genvar flat;
  generate
    for (flat = 0; flat < N_COUNT; flat = flat + 1) begin : g_mtie
      assign mtie[flat*MTIE_WIDTH+:MTIE_WIDTH] = mtie_reg[flat];
    end
  endgenerate

  assign busy = (state_reg != STATE_IDLE);
  assign samples = samples_reg;
  assign samples_less = samples_less_reg;
  assign missing = missing_reg;
  assign te = te_reg;
  assign tie_sum = tie_sum_reg;

endmodule
