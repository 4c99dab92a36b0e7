// Bank address skew

`include "mgw_defs.vh"

module mgw_fbuf_addr #(
    parameter BANK = 0
) (
    input  [$clog2(`MGW_STRIPES)-1:0] stripe,
    input                             column,
    output [$clog2(`MGW_STRIPES)-1:0] addr
);

  localparam ADDR_W = $clog2(`MGW_STRIPES);
  localparam [ADDR_W-1:0] BANK_INDEX = BANK;

  // Find the tile of the stripe in this bank
  // Tile (R, C) sits in bank R + C at address R, so column stripe C finds tile row BANK - C
  // here. The subtraction wraps in four bits.
  assign addr = column ? BANK_INDEX - stripe : stripe;

endmodule
