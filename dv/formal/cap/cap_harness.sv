// Capture proof harness

`include "hl_defs.vh"

module cap_harness (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 flush,
    input logic [       `HL_LINES*`HL_TAPS-1:0] tap_data,
    input logic                                 apply_token,
    input logic                                 pending_enable,
    input logic                                 table_ready,
    input logic                                 active_version,
    input logic [ `HL_LINES*`HL_CODE_WIDTH-1:0] active_window,
    input logic [`HL_LINES*`HL_GUARD_WIDTH-1:0] active_guard,
    input logic                                 cal_enable,
    input logic                                 cal_falling
);

  localparam int LINES = `HL_LINES;
  localparam int CODE_WIDTH = `HL_CODE_WIDTH;

  `include "hl_cap_instance.svh"

  // Reset in the first step only
  logic first_step = 1'b1;

  always_ff @(posedge clk) begin
    first_step <= 1'b0;
  end

  // Keep apply tokens apart, as the register block sends one per apply
  logic previous_token;

  always_ff @(posedge clk) begin
    previous_token <= apply_token;
  end

  always_comb begin
    assume (rst_n == !first_step);
    if (previous_token) begin
      assume (!apply_token);
    end
  end

  // Remember the outputs of the clock before, and six clocks of busy
  logic       previous_valid;
  logic       previous_held;
  logic       previous_falling;
  logic [5:0] quiet;

  always_ff @(posedge clk) begin
    previous_valid <= rst_n && edge_valid;
    previous_held <= edge_held;
    previous_falling <= edge_falling;
    quiet <= {quiet[4:0], !rst_n || !busy};
  end

  // The held edge never meets a new one and follows its first edge
  always_ff @(posedge clk) begin
    if (!first_step) begin
      assert (!(u_cap.hold_valid_reg && |u_cap.assembled_reg));
      assert (!(edge_valid && edge_held) || (previous_valid && !previous_held));
      assert (!(edge_valid && edge_held) || previous_falling != edge_falling);
      assert (!(token_out && edge_valid && edge_held));
      assert (miss_count != 2'd3);
      assert (!(|quiet) || (!edge_valid && !token_out));
      assert (!u_cap.live_reg[0] || (busy && active_enable));
    end
  end

`ifdef CAP_KEY_ORDER
  // Sum the order key of the edge on the outputs
  localparam int KEY_WIDTH = CODE_WIDTH + 4;

  logic [KEY_WIDTH-1:0] edge_key;
  logic [KEY_WIDTH-1:0] previous_key;

  always_comb begin
    edge_key = '0;
    for (int line = 0; line < LINES; line++) begin
      edge_key = edge_key + (edge_late[line] ? KEY_WIDTH'(0) : KEY_WIDTH'(256)) +
          KEY_WIDTH'(edge_code[line*CODE_WIDTH+:CODE_WIDTH]);
    end
  end

  always_ff @(posedge clk) begin
    previous_key <= edge_key;
  end

  // The held edge has the smaller key, or the same key and the falling edge
  always_ff @(posedge clk) begin
    if (!first_step && edge_valid && edge_held) begin
      assert (previous_key > edge_key || (previous_key == edge_key && !previous_falling));
    end
  end

  // Reach held edges behind a rising and behind a falling first edge
  always_ff @(posedge clk) begin
    if (!first_step) begin
      cover (edge_valid && edge_held && edge_falling);
      cover (edge_valid && edge_held && !edge_falling);
    end
  end
`endif

endmodule
