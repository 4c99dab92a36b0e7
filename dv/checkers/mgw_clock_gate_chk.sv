// Clock-gate checker

module mgw_clock_gate_chk (
    input logic clk,
    input logic enable_latch,
    input logic gclk
);

  // Hold the latched enable through the high phase
  always @(enable_latch) begin
    if ($time > 0 && clk === 1'b1)
      $error("clock-gate enable changed while the clock was high");
  end

  // Gate only ever passes the clock
  always @(gclk) begin
    if (gclk === 1'b1 && clk !== 1'b1) $error("gated clock high while the clock is low");
  end

endmodule

bind mgw_clock_gate mgw_clock_gate_chk u_clock_gate_chk (
    .clk         (clk),
    .enable_latch(enable_latch),
    .gclk        (gclk)
);
