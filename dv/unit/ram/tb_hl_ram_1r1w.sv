// RAM wrapper unit test

module tb_hl_ram_1r1w_case #(
  parameter string NAME = "ram",
  parameter int DEPTH = 64,
  parameter int WIDTH = 16,
  parameter int RANDOM_CYCLES = 4000,
  parameter int SEED = 1
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0]      wr_data;
  logic [WIDTH-1:0]      wr_mask;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0]      rd_data;

  logic [WIDTH-1:0] model [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int               checks;

  hl_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .wr_mask(wr_mask),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] alternate_mask();
    logic [WIDTH-1:0] mask;
    for (int index = 0; index < WIDTH; index++) begin
      mask[index] = index[0];
    end
    return mask;
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_address();
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  // Check the output, then update the model at each edge
  always @(posedge clk) begin
    if (expected_valid) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        $error("%s: rd_data %h, expected %h", NAME, rd_data, expected);
      end
    end

    if (rd_en) begin
      expected = model[rd_addr];
      expected_valid = 1'b1;
    end

    if (wr_en) begin
      model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  task automatic idle();
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wr_mask = '0;
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  task automatic write(input logic [ADDR_WIDTH-1:0] address, input logic [WIDTH-1:0] data,
                       input logic [WIDTH-1:0] mask);
    wr_en = 1'b1;
    wr_addr = address;
    wr_data = data;
    wr_mask = mask;
  endtask

  task automatic read(input logic [ADDR_WIDTH-1:0] address);
    rd_en = 1'b1;
    rd_addr = address;
  endtask

  initial begin
    logic [ADDR_WIDTH-1:0] address;

    done = 1'b0;
    errors = 0;
    checks = 0;
    expected_valid = 1'b0;
    void'($urandom(SEED));
    idle();
    step();

    // Fill every word so that both simulators start from known contents
    $display("%s: %0d x %0d, fill", NAME, DEPTH, WIDTH);
    for (int index = 0; index < DEPTH; index++) begin
      idle();
      write(ADDR_WIDTH'(index), random_word(), '1);
      step();
    end

    // Read every word back, one read every other clock to see the output hold
    $display("%s: read back and hold", NAME);
    for (int index = 0; index < DEPTH; index++) begin
      idle();
      read(ADDR_WIDTH'(index));
      step();
      idle();
      write(ADDR_WIDTH'(index), random_word(), '1);
      step();
    end

    // Write under alternating and random masks
    $display("%s: masked writes", NAME);
    for (int index = 0; index < 64; index++) begin
      address = random_address();
      idle();
      write(address, random_word(), (index % 3 == 0) ? alternate_mask() : random_word());
      step();
      idle();
      read(address);
      step();
    end

    // Read and write one address in the same clock
    $display("%s: read during write", NAME);
    for (int index = 0; index < 64; index++) begin
      address = random_address();
      idle();
      read(address);
      write(address, random_word(), random_word());
      step();
      idle();
      read(address);
      step();
    end

    // Drive random traffic, often on the same address
    $display("%s: %0d random clocks", NAME, RANDOM_CYCLES);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      idle();
      address = random_address();
      if ($urandom_range(3) != 0) begin
        write(address, random_word(), random_word());
      end
      if ($urandom_range(3) != 0) begin
        read(($urandom_range(3) == 0) ? address : random_address());
      end
      step();
    end

    idle();
    step();
    step();
    $display("%s: %0d checks, %0d errors", NAME, checks, errors);
    done = 1'b1;
  end

endmodule

module tb_hl_ram_1r1w;

  localparam int CASES = 5;

  logic clk;
  logic [CASES-1:0] done;
  int errors [CASES];
  int total_errors;

  initial clk = 1'b0;
  always #1.0415 clk = ~clk;

  // Flip-flop array
  tb_hl_ram_1r1w_case #(
    .NAME ("flops_64x16"),
    .DEPTH(64),
    .WIDTH(16),
    .SEED (11)
  ) u_flops (
    .clk   (clk),
    .done  (done[0]),
    .errors(errors[0])
  );

  // Array of a table
  tb_hl_ram_1r1w_case #(
    .NAME ("array_96x64"),
    .DEPTH(96),
    .WIDTH(64),
    .SEED (12)
  ) u_macro_one (
    .clk   (clk),
    .done  (done[1]),
    .errors(errors[1])
  );

  // Deep array
  tb_hl_ram_1r1w_case #(
    .NAME ("array_1024x64"),
    .DEPTH(1024),
    .WIDTH(64),
    .SEED (13)
  ) u_macro_rows (
    .clk   (clk),
    .done  (done[2]),
    .errors(errors[2])
  );

  // Odd depth and width
  tb_hl_ram_1r1w_case #(
    .NAME ("array_200x100"),
    .DEPTH(200),
    .WIDTH(100),
    .SEED (14)
  ) u_macro_grid (
    .clk   (clk),
    .done  (done[3]),
    .errors(errors[3])
  );

  // Array of exactly 4,096 bits
  tb_hl_ram_1r1w_case #(
    .NAME ("flops_128x32"),
    .DEPTH(128),
    .WIDTH(32),
    .SEED (15)
  ) u_flops_limit (
    .clk   (clk),
    .done  (done[4]),
    .errors(errors[4])
  );

  initial begin
    wait (&done);
    total_errors = 0;
    foreach (errors[index]) total_errors += errors[index];
    if (total_errors == 0) begin
      $display("PASS tb_hl_ram_1r1w");
    end else begin
      $error("FAIL tb_hl_ram_1r1w: %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "FAIL tb_hl_ram_1r1w: timeout");
  end

endmodule
