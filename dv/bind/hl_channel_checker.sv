// Channel wrapper checker

module hl_channel_checker #(
  parameter int TOKEN_BOUND = 64
) (
  input logic clk,
  input logic rst_n,
  input logic flush,
  input logic apply_token,
  input logic token_out,
  input logic offset_error,
  input logic channel_idle,
  input logic active_enable,
  input logic capture_busy
);

  logic in_flight;
  int   failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("hl_channel_checker: %s failed", name);
  endfunction

  // Track the apply token from entry to the last stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight <= 1'b0;
    end else if (apply_token) begin
      in_flight <= 1'b1;
    end else if (token_out) begin
      in_flight <= 1'b0;
    end
  end

  // The token leaves within a bounded time
  token_progress :
  assert property (@(posedge clk) disable iff (!rst_n || flush) apply_token |-> ##[1:TOKEN_BOUND] token_out)
  else fail("token_progress");

  // Tokens leave only after entering, and one at a time
  token_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) token_out |-> in_flight)
  else fail("token_after_apply");
  no_apply_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) apply_token |-> !in_flight)
  else fail("no_apply_in_flight");

  // The offset is judged by the state at the apply, so idle holds while the token travels
  idle_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) apply_token || in_flight |=> $stable(channel_idle))
  else fail("idle_held");
  offset_error_with_token :
  assert property (@(posedge clk) disable iff (!rst_n) offset_error |-> in_flight)
  else fail("offset_error_with_token");

  // Outside a token's hold the idle flag shows a disabled channel with nothing in capture
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    channel_idle && $past(!apply_token && !in_flight) |-> !active_enable && !capture_busy)
  else fail("idle_quiet");

endmodule
