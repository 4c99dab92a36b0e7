// Clock gate

module mgw_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg enable_latch;

  // Latch the enable while the clock is low
  // A latch rather than a flop keeps an enable that settles late from cutting the high phase short.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & enable_latch;

endmodule
