// Bounded-distance decoder of one lane
`include "mgw_defs.vh"

module mgw_bdd #(
    parameter integer HARD = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [    `MGW_N-1:0] in_y,
    input  wire [`MGW_POS_W-1:0] in_lr,
    output wire                  out_valid,
    output wire                  a_ok,
    output wire                  a_flip0_en,
    output wire [`MGW_POS_W-1:0] a_flip0_pos,
    output wire                  a_flip1_en,
    output wire [`MGW_POS_W-1:0] a_flip1_pos,
    output wire                  b_ok,
    output wire                  b_flip0_en,
    output wire [`MGW_POS_W-1:0] b_flip0_pos,
    output wire                  b_flip1_en,
    output wire [`MGW_POS_W-1:0] b_flip1_pos
);

  localparam integer SYM_W = `MGW_POS_W;
  localparam integer LAT = `MGW_BDD_LAT;
  localparam integer POS_ROM_W = 2 * SYM_W;
  localparam integer POS_S1_LSB = 0;
  localparam integer POS_S3_LSB = SYM_W;

  // Valid pipeline
  reg  [LAT-1:0] valid_reg;
  wire [LAT-1:0] valid_next = {valid_reg[LAT-2:0], in_valid};

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {LAT{1'b0}};
    else valid_reg <= valid_next;
  end

  assign out_valid = valid_reg[LAT-1];

  // Compute syndromes of y
  wire [SYM_W-1:0] s1_next;
  wire [SYM_W-1:0] s3_next;
  wire             parity_next;

  mgw_syndrome u_syndrome (
      .y     (in_y),
      .s1    (s1_next),
      .s3    (s3_next),
      .parity(parity_next)
  );

  reg [SYM_W-1:0] stage1_s1_reg;
  reg [SYM_W-1:0] stage1_s3_reg;
  reg             stage1_parity_reg;

  always @(posedge clk) begin
    stage1_s1_reg     <= s1_next;
    stage1_s3_reg     <= s3_next;
    stage1_parity_reg <= parity_next;
  end

  // Wait for the least reliable position
  // The one wait stage here and the four locator stages are fixed to MGW_BDD_LR_OFS = 2 and
  // MGW_BDD_LAT = 7, so a change to either constant needs a change of structure.
  reg [SYM_W-1:0] stage2_s1_reg;
  reg [SYM_W-1:0] stage2_s3_reg;
  reg             stage2_parity_reg;

  always @(posedge clk) begin
    stage2_s1_reg     <= stage1_s1_reg;
    stage2_s3_reg     <= stage1_s3_reg;
    stage2_parity_reg <= stage1_parity_reg;
  end

  // Attempt A
  reg [SYM_W-1:0] a_s1_reg;
  reg [SYM_W-1:0] a_s3_reg;
  reg             a_parity_reg;

  always @(posedge clk) begin
    a_s1_reg     <= stage2_s1_reg;
    a_s3_reg     <= stage2_s3_reg;
    a_parity_reg <= stage2_parity_reg;
  end

  mgw_bdd_locate u_locate_a (
      .clk          (clk),
      .in_s1        (a_s1_reg),
      .in_s3        (a_s3_reg),
      .in_parity    (a_parity_reg),
      .out_ok       (a_ok),
      .out_flip0_en (a_flip0_en),
      .out_flip0_pos(a_flip0_pos),
      .out_flip1_en (a_flip1_en),
      .out_flip1_pos(a_flip1_pos)
  );

  // Attempt B
  generate
    if (HARD == 0) begin : g_soft
      wire [POS_ROM_W-1:0] lr_terms;

      mgw_bdd_pos_rom u_pos_rom (
          .addr(in_lr),
          .data(lr_terms)
      );

      // Flip position b in the syndromes
      wire [SYM_W-1:0] b_s1_next = stage2_s1_reg ^ lr_terms[POS_S1_LSB+:SYM_W];
      wire [SYM_W-1:0] b_s3_next = stage2_s3_reg ^ lr_terms[POS_S3_LSB+:SYM_W];
      wire             b_parity_next = ~stage2_parity_reg;

      reg  [SYM_W-1:0] b_s1_reg;
      reg  [SYM_W-1:0] b_s3_reg;
      reg              b_parity_reg;

      always @(posedge clk) begin
        b_s1_reg     <= b_s1_next;
        b_s3_reg     <= b_s3_next;
        b_parity_reg <= b_parity_next;
      end

      mgw_bdd_locate u_locate_b (
          .clk          (clk),
          .in_s1        (b_s1_reg),
          .in_s3        (b_s3_reg),
          .in_parity    (b_parity_reg),
          .out_ok       (b_ok),
          .out_flip0_en (b_flip0_en),
          .out_flip0_pos(b_flip0_pos),
          .out_flip1_en (b_flip1_en),
          .out_flip1_pos(b_flip1_pos)
      );
    end else begin : g_hard
      // The hard build has no attempt B, so the least reliable position has no reader
      wire unused_lr = ^in_lr;

      assign b_ok        = 1'b0;
      assign b_flip0_en  = 1'b0;
      assign b_flip0_pos = {SYM_W{1'b0}};
      assign b_flip1_en  = 1'b0;
      assign b_flip1_pos = {SYM_W{1'b0}};
    end
  endgenerate

endmodule
