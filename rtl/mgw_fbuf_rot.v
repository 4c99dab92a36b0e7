// Bank rotator

`include "mgw_defs.vh"

module mgw_fbuf_rot #(
    parameter WORD_W  = 256,
    parameter INVERSE = 0
) (
    input  [                  2:0] amount,
    input  [       `MGW_BANKS-1:0] level8,
    input  [`MGW_BANKS*WORD_W-1:0] data_in,
    output [`MGW_BANKS*WORD_W-1:0] data_out
);

  localparam WORDS = `MGW_BANKS;

  wire [WORDS*WORD_W-1:0] level[0:3];

  assign level[0] = data_in;

  // Rotate by 1, 2 and 4 words
  genvar n;
  genvar k;
  generate
    for (n = 0; n < 3; n = n + 1) begin : g_level
      for (k = 0; k < WORDS; k = k + 1) begin : g_word
        localparam STEP = 1 << n;
        localparam SOURCE = INVERSE ? (k + WORDS - STEP) % WORDS : (k + STEP) % WORDS;
        assign level[n+1][k*WORD_W+:WORD_W] = amount[n] ?
            level[n][SOURCE*WORD_W+:WORD_W] : level[n][k*WORD_W+:WORD_W];
      end
    end

    // Swap halves where each word asks
    // Level 8 takes a select bit per output word, because the staircase mode needs a different
    // half swap for each word.
    for (k = 0; k < WORDS; k = k + 1) begin : g_half
      localparam SOURCE = (k + WORDS / 2) % WORDS;
      assign data_out[k*WORD_W+:WORD_W] = level8[k] ?
          level[3][SOURCE*WORD_W+:WORD_W] : level[3][k*WORD_W+:WORD_W];
    end
  endgenerate

endmodule
