// Egress row check

`include "mgw_defs.vh"

module mgw_eg_check (
    input  [`MGW_STRIPES*`MGW_N-1:0] rows,
    output [       `MGW_STRIPES-1:0] bad
);

  localparam integer ROWS = `MGW_STRIPES;
  localparam integer N = `MGW_N;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row

      wire [`MGW_POS_W-1:0] s1;
      wire [`MGW_POS_W-1:0] s3;
      wire parity;

      // Compute the syndromes of one row
      mgw_syndrome u_syndrome (
          .y     (rows[r*N+:N]),
          .s1    (s1),
          .s3    (s3),
          .parity(parity)
      );

      assign bad[r] = (|s1) || (|s3) || parity;

    end
  endgenerate

endmodule
