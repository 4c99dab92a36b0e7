// Bank address skew

`include "mgw_defs.vh"

module mgw_fbuf_addr #(
    parameter BANK = 0
) (
    input                             stair,
    input  [          `MGW_SET_W-1:0] set,
    input                             column,
    input  [$clog2(`MGW_STRIPES)-1:0] stripe,
    input  [     `MGW_SC_BLOCK_W-1:0] pair,
    output [$clog2(`MGW_STRIPES)-1:0] addr,
    output [          `MGW_SET_W-1:0] bank_set,
    output                            transpose,
    output                            high
);

  localparam ADDR_W = $clog2(`MGW_STRIPES);
  localparam [ADDR_W-1:0] BANK_INDEX = BANK;
  localparam BANK_HALF = BANK_INDEX[ADDR_W-1];

  // Find the tile of a product stripe in this bank
  // Tile (R, C) sits in bank R + C at address R, so column stripe C finds tile row BANK - C
  // here. The subtraction wraps in four bits.
  wire [ADDR_W-1:0] product_addr = column ? BANK_INDEX - stripe : stripe;

  // Pick the block of a pair stripe in this bank
  // The bank half of block p holds tile row t of B_p, the other half tile column t of B_{p-1},
  // whose tile row is BANK - t within the half.
  wire [3:1] previous = pair[3:1] - {2'b00, !pair[0]};
  wire [2:0] tile_row = BANK_INDEX[2:0] - stripe[2:0];

  assign high = BANK_HALF == pair[0];

  wire [ADDR_W-1:0] stair_addr = high ? {pair[3], stripe[2:0]} : {previous[3], tile_row};
  wire [`MGW_SET_W-1:0] stair_set = high ? pair[2:1] : previous[2:1];

  assign addr      = stair ? stair_addr : product_addr;
  assign bank_set  = stair ? stair_set : set;
  assign transpose = stair ? !high : column;

endmodule
