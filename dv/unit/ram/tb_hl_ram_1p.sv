// One-port RAM wrapper unit test

module tb_hl_ram_1p_case #(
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

  logic                  enable;
  logic                  write;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0]      wr_data;
  logic [WIDTH-1:0]      rd_data;

  logic [WIDTH-1:0] model [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  int               checks;

  hl_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .clk    (clk),
    .enable (enable),
    .write  (write),
    .addr   (addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_address();
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  // Check the word of the last read, which holds until a write or the next
  // read, then update the model at each edge
  always @(posedge clk) begin
    if (expected_valid) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        $error("%s: rd_data %h, expected %h", NAME, rd_data, expected);
      end
    end

    if (enable && write) begin
      model[addr] = wr_data;
      expected_valid = 1'b0;
    end else if (enable) begin
      expected = model[addr];
      expected_valid = 1'b1;
    end
  end

  task automatic idle();
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    wr_data = '0;
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  task automatic write_word(input logic [ADDR_WIDTH-1:0] address, input logic [WIDTH-1:0] data);
    enable = 1'b1;
    write = 1'b1;
    addr = address;
    wr_data = data;
  endtask

  task automatic read_word(input logic [ADDR_WIDTH-1:0] address);
    enable = 1'b1;
    write = 1'b0;
    addr = address;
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
      write_word(ADDR_WIDTH'(index), random_word());
      step();
    end

    // Read every word back and hold it for a clock
    $display("%s: read back and hold", NAME);
    for (int index = 0; index < DEPTH; index++) begin
      idle();
      read_word(ADDR_WIDTH'(index));
      step();
      idle();
      step();
    end

    // Read right after a write to the same word
    $display("%s: read after write", NAME);
    for (int index = 0; index < 64; index++) begin
      address = random_address();
      idle();
      write_word(address, random_word());
      step();
      idle();
      read_word(address);
      step();
    end

    // Drive random reads, writes and idle clocks
    $display("%s: %0d random clocks", NAME, RANDOM_CYCLES);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      idle();
      case ($urandom_range(3))
        0: write_word(random_address(), random_word());
        1, 2: read_word(random_address());
        default: ;
      endcase
      step();
    end

    idle();
    step();
    step();
    if (checks < DEPTH) begin
      errors++;
      $error("%s: only %0d checks", NAME, checks);
    end
    $display("%s: %0d checks, %0d errors", NAME, checks, errors);
    done = 1'b1;
  end

endmodule

module tb_hl_ram_1p;

  localparam int CASES = 6;

  logic clk;
  logic [CASES-1:0] done;
  int errors [CASES];
  int total_errors;

  initial clk = 1'b0;
  always #1.0415 clk = ~clk;

  // Flip-flop array
  tb_hl_ram_1p_case #(
    .NAME ("flops_128x32"),
    .DEPTH(128),
    .WIDTH(32),
    .SEED (11)
  ) u_flops (
    .clk   (clk),
    .done  (done[0]),
    .errors(errors[0])
  );

  // Queue words on the 256-word, 256-bit part
  tb_hl_ram_1p_case #(
    .NAME ("macro_256x244"),
    .DEPTH(256),
    .WIDTH(244),
    .SEED (12)
  ) u_queue (
    .clk   (clk),
    .done  (done[1]),
    .errors(errors[1])
  );

  // Record words on the 64-word, 256-bit part
  tb_hl_ram_1p_case #(
    .NAME ("macro_64x256"),
    .DEPTH(64),
    .WIDTH(256),
    .SEED (13)
  ) u_records (
    .clk   (clk),
    .done  (done[2]),
    .errors(errors[2])
  );

  // Table words on the 128-word, 64-bit part
  tb_hl_ram_1p_case #(
    .NAME ("macro_96x64"),
    .DEPTH(96),
    .WIDTH(64),
    .SEED (14)
  ) u_table (
    .clk   (clk),
    .done  (done[3]),
    .errors(errors[3])
  );

  // Calibration bins on the 256-word, 32-bit part
  tb_hl_ram_1p_case #(
    .NAME ("macro_192x25"),
    .DEPTH(192),
    .WIDTH(25),
    .SEED (15)
  ) u_calibration (
    .clk   (clk),
    .done  (done[4]),
    .errors(errors[4])
  );

  // Two rows and two columns of the 2,048-word part
  tb_hl_ram_1p_case #(
    .NAME ("macro_4096x64"),
    .DEPTH(4096),
    .WIDTH(64),
    .RANDOM_CYCLES(8000),
    .SEED (16)
  ) u_deep (
    .clk   (clk),
    .done  (done[5]),
    .errors(errors[5])
  );

  initial begin
    wait (&done);
    total_errors = 0;
    foreach (errors[index]) total_errors += errors[index];
    if (total_errors == 0) begin
      $display("PASS tb_hl_ram_1p");
    end else begin
      $error("FAIL tb_hl_ram_1p: %0d errors", total_errors);
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "FAIL tb_hl_ram_1p: timeout");
  end

endmodule
