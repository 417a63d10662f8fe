// Measurement accumulator testbench

`timescale 1ns / 1ps

`include "hl_msr_defs.vh"

module tb_hl_msr_acc;

  localparam integer VALUE_WIDTH = `HL_MSR_RESULT_WIDTH;
  localparam integer COUNT_WIDTH = `HL_MSR_COUNT_WIDTH;
  localparam integer SUM_WIDTH = `HL_MSR_SUM_WIDTH;
  localparam integer SQUARES_WIDTH = `HL_MSR_SQUARES_WIDTH;
  localparam integer LATENCY = `HL_MSR_ACC_LATENCY;
  localparam integer FULL_RUN = 1 << 24;
  localparam longint unsigned WATCHDOG = 64'd80_000_000;

  localparam logic [VALUE_WIDTH-1:0] LARGEST = {1'b0, {(VALUE_WIDTH - 1) {1'b1}}};
  localparam logic [VALUE_WIDTH-1:0] SMALLEST = {1'b1, {(VALUE_WIDTH - 1) {1'b0}}};
  localparam logic [VALUE_WIDTH-1:0] LARGEST_NEGATIVE = {1'b1, {(VALUE_WIDTH - 2) {1'b0}}, 1'b1};

  // Closed forms of the two uniform runs, from exact integer arithmetic
  localparam logic [SUM_WIDTH-1:0] SUM_ALL_SMALLEST = 72'h80_0000_0000_0000_0000;
  localparam logic [SQUARES_WIDTH-1:0] SQUARES_ALL_SMALLEST = 120'h40_0000_0000_0000_0000_0000_0000_0000;
  localparam logic [SUM_WIDTH-1:0] SUM_ALL_LARGEST = 72'h7F_FFFF_FFFF_FF00_0000;
  localparam logic [SQUARES_WIDTH-1:0] SQUARES_ALL_LARGEST = 120'h3F_FFFF_FFFF_FF00_0000_0000_0100_0000;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     clear;
  logic                     valid;
  logic [  VALUE_WIDTH-1:0] value;
  wire  [  COUNT_WIDTH-1:0] count;
  wire  [    SUM_WIDTH-1:0] sum;
  wire  [SQUARES_WIDTH-1:0] squares;
  wire  [  VALUE_WIDTH-1:0] minimum;
  wire  [  VALUE_WIDTH-1:0] maximum;

  // Reference sums, twice as wide as any result can need
  logic signed [127:0] reference_sum;
  logic        [127:0] reference_squares;
  longint unsigned     reference_count;
  logic signed [VALUE_WIDTH-1:0] reference_minimum;
  logic signed [VALUE_WIDTH-1:0] reference_maximum;

  longint unsigned cycles = 0;
  int errors = 0;
  int unsigned seed = 1;

  hl_msr_acc dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .valid  (valid),
      .value  (value),
      .count  (count),
      .sum    (sum),
      .squares(squares),
      .minimum(minimum),
      .maximum(maximum)
  );

  always #1.0416 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("tb_hl_msr_acc: watchdog after %0d clocks", cycles);
      $fatal(1);
    end
  end

  // Follow every accepted value with wide arithmetic
  always @(posedge clk) begin
    if (clear) begin
      reference_sum <= '0;
      reference_squares <= '0;
      reference_count <= 0;
      reference_minimum <= LARGEST;
      reference_maximum <= SMALLEST;
    end else if (valid) begin
      reference_sum <= reference_sum + 128'($signed(value));
      reference_squares <= reference_squares +
          128'($signed(128'($signed(value))) * $signed(128'($signed(value))));
      reference_count <= reference_count + 1;
      if ($signed(value) < reference_minimum) reference_minimum <= value;
      if ($signed(value) > reference_maximum) reference_maximum <= value;
    end
  end

  task automatic check_results(input string name);
    logic signed [127:0] sum_wide;
    sum_wide = 128'($signed(sum));
    if (count !== COUNT_WIDTH'(reference_count)) begin
      $error("%s: count %0d, expected %0d", name, count, reference_count);
      errors++;
    end
    if (sum_wide !== reference_sum) begin
      $error("%s: sum %h, expected %h", name, sum, reference_sum);
      errors++;
    end
    if ({8'd0, squares} !== reference_squares) begin
      $error("%s: sum of squares %h, expected %h", name, squares, reference_squares);
      errors++;
    end
    if (minimum !== reference_minimum || maximum !== reference_maximum) begin
      $error("%s: minimum %h maximum %h, expected %h and %h", name, minimum, maximum,
             reference_minimum, reference_maximum);
      errors++;
    end
  endtask

  // Clear, then give the accumulator a clock to take it
  task automatic start_run();
    @(negedge clk);
    clear = 1'b1;
    valid = 1'b0;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // Wait for the last value to pass every chunk, and no more
  task automatic finish_run();
    valid = 1'b0;
    repeat (LATENCY - 1) @(negedge clk);
  endtask

  function automatic logic [VALUE_WIDTH-1:0] draw_value(input int unsigned kind);
    case (kind % 6)
      0: return LARGEST;
      1: return SMALLEST;
      2: return LARGEST_NEGATIVE;
      3: return {$urandom, $urandom} & {VALUE_WIDTH{1'b1}};
      4: return VALUE_WIDTH'($signed($urandom_range(0, 2000)) - 1000);
      default: return {$urandom(), $urandom()} | {2'b01, {(VALUE_WIDTH - 2) {1'b0}}};
    endcase
  endfunction

  // Drive values, one per clock unless gaps are asked for
  task automatic drive_run(input string name, input int unsigned length, input int unsigned pattern,
                           input bit gaps);
    int unsigned given;
    $display("tb_hl_msr_acc: %s, %0d values", name, length);
    start_run();
    given = 0;
    while (given < length) begin
      if (gaps && ($urandom % 8 == 0)) begin
        valid = 1'b0;
      end else begin
        valid = 1'b1;
        case (pattern)
          0: value = SMALLEST;
          1: value = LARGEST;
          default: value = draw_value($urandom);
        endcase
        given++;
      end
      @(negedge clk);
      if (given % (1 << 22) == 0 && valid && given != 0) begin
        $display("tb_hl_msr_acc: %s, %0d values in", name, given);
      end
    end
    finish_run();
    check_results(name);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    valid = 1'b0;
    value = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Reset values, before any clear
    reference_count = 0;
    if (count !== '0 || sum !== '0 || squares !== '0 || minimum !== LARGEST || maximum !== SMALLEST) begin
      $error("reset: accumulator not empty");
      errors++;
    end

    // Short runs with gaps and back-to-back clears
    for (int run = 0; run < 40; run++) begin
      drive_run($sformatf("short run %0d", run), 1 + ($urandom % 300), 2, run % 2 == 1);
    end
    drive_run("empty run", 0, 2, 1'b0);

    // Full runs at the widest results
    drive_run("2^24 results of -2^47", FULL_RUN, 0, 1'b0);
    if (sum !== SUM_ALL_SMALLEST || squares !== SQUARES_ALL_SMALLEST || count !== COUNT_WIDTH'(FULL_RUN)) begin
      $error("2^24 results of -2^47: sum %h squares %h count %0d against the closed form", sum, squares, count);
      errors++;
    end
    drive_run("2^24 results of 2^47 - 1", FULL_RUN, 1, 1'b0);
    if (sum !== SUM_ALL_LARGEST || squares !== SQUARES_ALL_LARGEST || count !== COUNT_WIDTH'(FULL_RUN)) begin
      $error("2^24 results of 2^47 - 1: sum %h squares %h count %0d against the closed form", sum, squares, count);
      errors++;
    end
    drive_run("2^24 mixed results", FULL_RUN, 2, 1'b0);

    if (errors != 0) begin
      $error("tb_hl_msr_acc: FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_hl_msr_acc: PASSED after %0d clocks", cycles);
    $finish;
  end

endmodule
