// Rotator half-swap selects

`include "mgw_defs.vh"

module mgw_fbuf_level8 #(
    parameter INVERSE = 0
) (
    input                             stair,
    input                             odd,
    input  [$clog2(`MGW_STRIPES)-1:0] stripe,
    output [          `MGW_BANKS-1:0] level8
);

  localparam STRIPE_W = $clog2(`MGW_STRIPES);
  localparam WORDS = `MGW_BANKS;

  // Choose the half swap of every word
  // A product stripe swaps all words alike. A pair stripe wraps each word inside its block's
  // half and swaps the halves, because B_{p-1} lies in the other bank half from B_p and its
  // tiles give the first 128 positions. The forward select belongs to codeword word w and the
  // inverse select to bank k.
  genvar k;
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_word
      localparam integer PLACE = k % 8;
      localparam [15:0] WRAPS = INVERSE ? (16'h00fe << PLACE) : (16'hff00 >> PLACE);

      // Look up, for each stripe, whether this word wraps inside its half
      wire wrap = WRAPS[{1'b0, stripe[2:0]}];

      assign level8[k] = stair ? wrap ^ !odd : stripe[STRIPE_W-1];
    end
  endgenerate

endmodule
