// Bank rotator

`include "mgw_defs.vh"

module mgw_fbuf_rot #(
    parameter WORD_W  = 256,
    parameter INVERSE = 0,
    parameter AMOUNTS = 1
) (
    input  [AMOUNTS*$clog2(`MGW_BANKS)-1:0] amount,
    input  [         `MGW_BANKS*WORD_W-1:0] data_in,
    output [         `MGW_BANKS*WORD_W-1:0] data_out
);

  localparam WORDS = `MGW_BANKS;
  localparam LEVELS = $clog2(`MGW_BANKS);

  wire [WORDS*WORD_W-1:0] level[0:LEVELS];

  assign level[0] = data_in;

  // Rotate by one power of two a level
  // The forward rotation gives word k from word k + amount, the inverse from word k - amount.
  // With one amount per word, every mux of word position k takes copy k, and the copies must
  // hold the same value.
  genvar n;
  genvar k;
  generate
    for (n = 0; n < LEVELS; n = n + 1) begin : g_level
      for (k = 0; k < WORDS; k = k + 1) begin : g_word
        localparam STEP = 1 << n;
        localparam SOURCE = INVERSE ? (k + WORDS - STEP) % WORDS : (k + STEP) % WORDS;
        localparam COPY = (AMOUNTS == 1) ? 0 : k;
        assign level[n+1][k*WORD_W+:WORD_W] = amount[COPY*LEVELS+n] ?
            level[n][SOURCE*WORD_W+:WORD_W] : level[n][k*WORD_W+:WORD_W];
      end
    end
  endgenerate

  assign data_out = level[LEVELS];

endmodule
