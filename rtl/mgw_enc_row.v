// Row encoder

`include "mgw_defs.vh"

module mgw_enc_row (
    input  [`MGW_K-1:0] info,
    output [`MGW_N-1:0] code
);

  localparam integer K = `MGW_K;
  localparam integer PARITY_W = `MGW_N - `MGW_K - 1;
  localparam integer EXTEND = `MGW_N - 1;

  // Generator polynomial of the narrow-sense BCH(255,239) code without its x^16 term
  localparam [PARITY_W-1:0] GENERATOR = 16'h6F63;

  // Select the information bits that feed one parity position
  // Information position j is the term x^(254-j), so the walk starts at x^16 mod g(x) for
  // position 238 and multiplies by x once for every position towards 0. The overall parity
  // takes an information bit when the bit and its remainder hold an odd number of ones.
  function [K-1:0] parity_mask;
    input integer target;
    integer position;
    reg [PARITY_W-1:0] remainder;
    begin
      parity_mask = {K{1'b0}};
      remainder   = GENERATOR;
      for (position = K - 1; position >= 0; position = position - 1) begin
        if (target == EXTEND) begin
          parity_mask[position] = ~^remainder;
        end else begin
          parity_mask[position] = remainder[EXTEND-1-target];
        end
        remainder = {remainder[PARITY_W-2:0], 1'b0} ^ (remainder[PARITY_W-1] ? GENERATOR : {PARITY_W{1'b0}});
      end
    end
  endfunction

  assign code[K-1:0] = info;

  // Form the parity positions
  genvar target;
  generate
    for (target = K; target < `MGW_N; target = target + 1) begin : g_parity
      localparam [K-1:0] MASK = parity_mask(target);
      assign code[target] = ^(info & MASK);
    end
  endgenerate

endmodule
