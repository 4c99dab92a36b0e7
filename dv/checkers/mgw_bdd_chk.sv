// Decoder result checks
`include "mgw_defs.vh"

module mgw_bdd_chk #(
    parameter int HARD = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [    `MGW_N-1:0] in_y,
    input logic [`MGW_POS_W-1:0] in_lr,
    input logic                  out_valid,
    input logic                  a_ok,
    input logic                  a_flip0_en,
    input logic [`MGW_POS_W-1:0] a_flip0_pos,
    input logic                  a_flip1_en,
    input logic [`MGW_POS_W-1:0] a_flip1_pos,
    input logic                  b_ok,
    input logic                  b_flip0_en,
    input logic [`MGW_POS_W-1:0] b_flip0_pos,
    input logic                  b_flip1_en,
    input logic [`MGW_POS_W-1:0] b_flip1_pos
);

  localparam int LAT = `MGW_BDD_LAT;
  localparam int LR_HOLD = `MGW_BDD_LAT - `MGW_BDD_LR_OFS;
  localparam int N = `MGW_N;
  localparam int SYM_W = `MGW_POS_W;
  localparam logic [SYM_W-1:0] POLY_LOW = 8'h1D;

  function automatic logic [SYM_W-1:0] times_alpha(logic [SYM_W-1:0] a);
    return {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? POLY_LOW : '0);
  endfunction

  // Zero S1, zero S3 and even parity
  function automatic logic is_codeword(logic [N-1:0] word);
    logic [SYM_W-1:0] s1 = '0;
    logic [SYM_W-1:0] s3 = '0;
    logic [SYM_W-1:0] term1 = 8'h01;
    logic [SYM_W-1:0] term3 = 8'h01;
    for (int j = N - 2; j >= 0; j--) begin
      if (word[j]) begin
        s1 ^= term1;
        s3 ^= term3;
      end
      term1 = times_alpha(term1);
      term3 = times_alpha(times_alpha(times_alpha(term3)));
    end
    return s1 == '0 && s3 == '0 && !(^word);
  endfunction

  function automatic logic [N-1:0] flip_mask(logic en0, logic [SYM_W-1:0] pos0, logic en1,
                                             logic [SYM_W-1:0] pos1);
    logic [N-1:0] mask = '0;
    if (en0) mask[pos0] = 1'b1;
    if (en1) mask[pos1] = 1'b1;
    return mask;
  endfunction

  // Keep each input until its result appears
  logic [N-1:0] y_hist[LAT];

  always_ff @(posedge clk) begin
    y_hist[0] <= in_y;
    for (int i = 1; i < LAT; i++) y_hist[i] <= y_hist[i-1];
  end

  wire [N-1:0] y_out = y_hist[LAT-1];

  // Check the decoded word of attempt A
  logic a_clean;

  always_comb
    a_clean = is_codeword(y_out ^ flip_mask(a_flip0_en, a_flip0_pos, a_flip1_en, a_flip1_pos));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Latency and valid
  a_latency_fwd :
  assert property (rst_n && in_valid |-> ##LAT out_valid)
  else $error("mgw_bdd: valid input gave no output after %0d cycles", LAT);

  a_latency_back :
  assert property (rst_n && out_valid |-> $past(in_valid, LAT))
  else $error("mgw_bdd: output without a valid input %0d cycles earlier", LAT);

  a_reset_clears :
  assert property (disable iff (1'b0) !rst_n |=> !out_valid [* LAT])
  else $error("mgw_bdd: output within %0d cycles of a reset", LAT);

  // Attempt A
  a_ok_is_codeword :
  assert property (rst_n && out_valid && a_ok |-> a_clean)
  else $error("mgw_bdd: attempt A reported ok but its word is not a codeword");

  a_fail_no_flips :
  assert property (rst_n && out_valid && !a_ok |-> !a_flip0_en && !a_flip1_en)
  else $error("mgw_bdd: attempt A failed but flips a position");

  a_flips_distinct :
  assert property (rst_n && out_valid && a_flip0_en && a_flip1_en |-> a_flip0_pos != a_flip1_pos)
  else $error("mgw_bdd: attempt A flips position %0d twice", a_flip0_pos);

  // Attempt B
  if (HARD == 0) begin : g_soft
    logic [SYM_W-1:0] lr_hist[LR_HOLD];
    logic b_clean;

    always_ff @(posedge clk) begin
      lr_hist[0] <= in_lr;
      for (int i = 1; i < LR_HOLD; i++) lr_hist[i] <= lr_hist[i-1];
    end

    // Check the decoded word of attempt B, position b included
    wire [N-1:0] lr_mask = flip_mask(1'b1, lr_hist[LR_HOLD-1], 1'b0, '0);
    wire [N-1:0] b_mask = flip_mask(b_flip0_en, b_flip0_pos, b_flip1_en, b_flip1_pos);

    always_comb b_clean = is_codeword(y_out ^ lr_mask ^ b_mask);

    b_ok_is_codeword :
    assert property (rst_n && out_valid && b_ok |-> b_clean)
    else $error("mgw_bdd: attempt B reported ok but its word is not a codeword");

    b_fail_no_flips :
    assert property (rst_n && out_valid && !b_ok |-> !b_flip0_en && !b_flip1_en)
    else $error("mgw_bdd: attempt B failed but flips a position");

    b_flips_distinct :
    assert property (rst_n && out_valid && b_flip0_en && b_flip1_en |-> b_flip0_pos != b_flip1_pos)
    else $error("mgw_bdd: attempt B flips position %0d twice", b_flip0_pos);
  end else begin : g_hard
    // The hard build ignores the least reliable position
    wire unused_lr = ^in_lr;

    b_quiet :
    assert property (!b_ok && !b_flip0_en && !b_flip1_en && b_flip0_pos == '0 && b_flip1_pos == '0)
    else $error("mgw_bdd: hard build drives an attempt B output");
  end

endmodule

bind mgw_bdd mgw_bdd_chk #(
    .HARD(HARD)
) u_mgw_bdd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_y       (in_y),
    .in_lr      (in_lr),
    .out_valid  (out_valid),
    .a_ok       (a_ok),
    .a_flip0_en (a_flip0_en),
    .a_flip0_pos(a_flip0_pos),
    .a_flip1_en (a_flip1_en),
    .a_flip1_pos(a_flip1_pos),
    .b_ok       (b_ok),
    .b_flip0_en (b_flip0_en),
    .b_flip0_pos(b_flip0_pos),
    .b_flip1_en (b_flip1_en),
    .b_flip1_pos(b_flip1_pos)
);
