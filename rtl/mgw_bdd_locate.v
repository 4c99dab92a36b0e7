// Closed-form locator of one attempt
`include "mgw_defs.vh"

module mgw_bdd_locate (
    input  wire                  clk,
    input  wire [`MGW_POS_W-1:0] in_s1,
    input  wire [`MGW_POS_W-1:0] in_s3,
    input  wire                  in_parity,
    output wire                  out_ok,
    output wire                  out_flip0_en,
    output wire [`MGW_POS_W-1:0] out_flip0_pos,
    output wire                  out_flip1_en,
    output wire [`MGW_POS_W-1:0] out_flip1_pos
);

  localparam integer SYM_W = `MGW_POS_W;
  localparam [SYM_W-1:0] POLY_LOW = 8'h1D;
  localparam [SYM_W-1:0] SYM_ZERO = {SYM_W{1'b0}};
  localparam [SYM_W-1:0] PARITY_POS = {SYM_W{1'b1}};

  // S1 table fields
  localparam integer S1_ROM_W = 3 * SYM_W;
  localparam integer S1_CUBE_LSB = 0;
  localparam integer S1_INV_CUBE_LSB = SYM_W;
  localparam integer S1_POS_LSB = 2 * SYM_W;

  // Root table fields
  localparam integer ROOT_ROM_W = 2 * SYM_W + 1;
  localparam integer ROOT_LOG0_LSB = 0;
  localparam integer ROOT_LOG1_LSB = SYM_W;
  localparam integer ROOT_SOLVABLE = 2 * SYM_W;

  // Error classes
  localparam integer CLASS_W = 2;
  localparam [CLASS_W-1:0] CLASS_FAIL = 2'd0;
  localparam [CLASS_W-1:0] CLASS_NONE = 2'd1;
  localparam [CLASS_W-1:0] CLASS_ONE = 2'd2;
  localparam [CLASS_W-1:0] CLASS_TWO = 2'd3;

  function [SYM_W-1:0] times_alpha;
    input [SYM_W-1:0] a;
    begin
      times_alpha = {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? POLY_LOW : SYM_ZERO);
    end
  endfunction

  function [SYM_W-1:0] gf_mul;
    input [SYM_W-1:0] a;
    input [SYM_W-1:0] b;
    integer i;
    reg [SYM_W-1:0] shifted;
    begin
      gf_mul  = SYM_ZERO;
      shifted = a;
      for (i = 0; i < SYM_W; i = i + 1) begin
        if (b[i]) gf_mul = gf_mul ^ shifted;
        shifted = times_alpha(shifted);
      end
    end
  endfunction

  // Position minus log, modulo 255
  function [SYM_W-1:0] sub_mod;
    input [SYM_W-1:0] position;
    input [SYM_W-1:0] log;
    reg [SYM_W:0] diff;
    begin
      diff = {1'b0, position} - {1'b0, log};
      // A borrow needs +255, which is -1 on the low byte
      sub_mod = diff[SYM_W] ? diff[SYM_W-1:0] - 1'b1 : diff[SYM_W-1:0];
    end
  endfunction

  // Look up cube, inverse cube and position of S1
  wire [S1_ROM_W-1:0] s1_data;

  mgw_bdd_s1_rom u_s1_rom (
      .addr(in_s1),
      .data(s1_data)
  );

  wire [SYM_W-1:0] numerator_next = in_s3 ^ s1_data[S1_CUBE_LSB+:SYM_W];
  wire             s1_zero_next = ~|in_s1;

  reg  [SYM_W-1:0] stage1_numerator_reg;
  reg  [SYM_W-1:0] stage1_inv_cube_reg;
  reg  [SYM_W-1:0] stage1_position_reg;
  reg              stage1_s1_zero_reg;
  reg              stage1_parity_reg;

  always @(posedge clk) begin
    stage1_numerator_reg <= numerator_next;
    stage1_inv_cube_reg  <= s1_data[S1_INV_CUBE_LSB+:SYM_W];
    stage1_position_reg  <= s1_data[S1_POS_LSB+:SYM_W];
    stage1_s1_zero_reg   <= s1_zero_next;
    stage1_parity_reg    <= in_parity;
  end

  // Form c = (S3 + S1^3) / S1^3
  wire [SYM_W-1:0] c_next = gf_mul(stage1_numerator_reg, stage1_inv_cube_reg);
  wire             single_next = ~|stage1_numerator_reg;

  reg  [SYM_W-1:0] stage2_c_reg;
  reg              stage2_single_reg;
  reg  [SYM_W-1:0] stage2_position_reg;
  reg              stage2_s1_zero_reg;
  reg              stage2_parity_reg;

  always @(posedge clk) begin
    stage2_c_reg        <= c_next;
    stage2_single_reg   <= single_next;
    stage2_position_reg <= stage1_position_reg;
    stage2_s1_zero_reg  <= stage1_s1_zero_reg;
    stage2_parity_reg   <= stage1_parity_reg;
  end

  // Solve the quadratic and classify
  wire [ROOT_ROM_W-1:0] root_data;

  mgw_bdd_root_rom u_root_rom (
      .addr(stage2_c_reg),
      .data(root_data)
  );

  reg [CLASS_W-1:0] class_next;

  always @* begin
    if (stage2_single_reg) class_next = stage2_s1_zero_reg ? CLASS_NONE : CLASS_ONE;
    else if (!stage2_s1_zero_reg && root_data[ROOT_SOLVABLE]) class_next = CLASS_TWO;
    else class_next = CLASS_FAIL;
  end

  reg [CLASS_W-1:0] stage3_class_reg;
  reg [  SYM_W-1:0] stage3_log0_reg;
  reg [  SYM_W-1:0] stage3_log1_reg;
  reg [  SYM_W-1:0] stage3_position_reg;
  reg               stage3_parity_reg;

  always @(posedge clk) begin
    stage3_class_reg    <= class_next;
    stage3_log0_reg     <= root_data[ROOT_LOG0_LSB+:SYM_W];
    stage3_log1_reg     <= root_data[ROOT_LOG1_LSB+:SYM_W];
    stage3_position_reg <= stage2_position_reg;
    stage3_parity_reg   <= stage2_parity_reg;
  end

  // Apply the overall parity rule
  wire [SYM_W-1:0] x1_pos = sub_mod(stage3_position_reg, stage3_log0_reg);
  wire [SYM_W-1:0] x2_pos = sub_mod(stage3_position_reg, stage3_log1_reg);

  reg              ok_next;
  reg              flip0_en_next;
  reg  [SYM_W-1:0] flip0_pos_next;
  reg              flip1_en_next;
  reg  [SYM_W-1:0] flip1_pos_next;

  always @* begin
    ok_next        = 1'b0;
    flip0_en_next  = 1'b0;
    flip0_pos_next = SYM_ZERO;
    flip1_en_next  = 1'b0;
    flip1_pos_next = SYM_ZERO;
    case (stage3_class_reg)
      CLASS_FAIL: ok_next = 1'b0;
      CLASS_NONE: begin
        ok_next = 1'b1;
        if (stage3_parity_reg) begin
          flip0_en_next  = 1'b1;
          flip0_pos_next = PARITY_POS;
        end
      end
      CLASS_ONE: begin
        ok_next        = 1'b1;
        flip0_en_next  = 1'b1;
        flip0_pos_next = stage3_position_reg;
        if (!stage3_parity_reg) begin
          flip1_en_next  = 1'b1;
          flip1_pos_next = PARITY_POS;
        end
      end
      CLASS_TWO: begin
        if (!stage3_parity_reg) begin
          ok_next        = 1'b1;
          flip0_en_next  = 1'b1;
          flip0_pos_next = x1_pos;
          flip1_en_next  = 1'b1;
          flip1_pos_next = x2_pos;
        end
      end
    endcase
  end

  reg             ok_reg;
  reg             flip0_en_reg;
  reg [SYM_W-1:0] flip0_pos_reg;
  reg             flip1_en_reg;
  reg [SYM_W-1:0] flip1_pos_reg;

  always @(posedge clk) begin
    ok_reg        <= ok_next;
    flip0_en_reg  <= flip0_en_next;
    flip0_pos_reg <= flip0_pos_next;
    flip1_en_reg  <= flip1_en_next;
    flip1_pos_reg <= flip1_pos_next;
  end

  assign out_ok        = ok_reg;
  assign out_flip0_en  = flip0_en_reg;
  assign out_flip0_pos = flip0_pos_reg;
  assign out_flip1_en  = flip1_en_reg;
  assign out_flip1_pos = flip1_pos_reg;

endmodule
