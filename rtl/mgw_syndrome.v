// Codeword syndromes and parity
`include "mgw_defs.vh"

module mgw_syndrome (
    input  wire [255:0] y,
    output wire [  7:0] s1,
    output wire [  7:0] s3,
    output wire         parity
);

  localparam integer SYM_W = `MGW_POS_W;
  localparam integer BCH_N = `MGW_N - 1;
  localparam integer BIT_SEL_W = 3;
  localparam [SYM_W-1:0] POLY_LOW = 8'h1D;

  // Multiply by alpha
  function [SYM_W-1:0] times_alpha;
    input [SYM_W-1:0] a;
    begin
      times_alpha = {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? POLY_LOW : {SYM_W{1'b0}});
    end
  endfunction

  // Select positions whose weight alpha^(step*(254-j)) has bit k set
  function [BCH_N-1:0] tap_mask;
    input integer step;
    input [BIT_SEL_W-1:0] k;
    integer j;
    integer m;
    reg [SYM_W-1:0] weight;
    begin
      tap_mask = {BCH_N{1'b0}};
      weight   = {{(SYM_W - 1) {1'b0}}, 1'b1};
      for (j = BCH_N - 1; j >= 0; j = j - 1) begin
        tap_mask[j] = weight[k];
        for (m = 0; m < step; m = m + 1) weight = times_alpha(weight);
      end
    end
  endfunction

  genvar k;
  generate
    for (k = 0; k < SYM_W; k = k + 1) begin : g_bit
      localparam [BCH_N-1:0] S1_TAPS = tap_mask(1, k);
      localparam [BCH_N-1:0] S3_TAPS = tap_mask(3, k);
      assign s1[k] = ^(y[BCH_N-1:0] & S1_TAPS);
      assign s3[k] = ^(y[BCH_N-1:0] & S3_TAPS);
    end
  endgenerate

  assign parity = ^y;

endmodule
