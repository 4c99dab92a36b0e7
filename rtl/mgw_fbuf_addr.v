// Stripe bank addresses

`include "mgw_defs.vh"

module mgw_fbuf_addr (
    input  [           $clog2(`MGW_STRIPES)-1:0] stripe,
    input                                        column,
    output [`MGW_BANKS*$clog2(`MGW_STRIPES)-1:0] addr
);

  localparam ADDR_W = $clog2(`MGW_STRIPES);

  // Skew each bank
  // Tile (R, C) sits in bank R + C at address R, so a column stripe C finds tile row b - C
  // in bank b. The subtraction wraps in four bits.
  genvar b;
  generate
    for (b = 0; b < `MGW_BANKS; b = b + 1) begin : g_bank
      localparam [ADDR_W-1:0] BANK = b;
      assign addr[b*ADDR_W+:ADDR_W] = column ? BANK - stripe : stripe;
    end
  endgenerate

endmodule
