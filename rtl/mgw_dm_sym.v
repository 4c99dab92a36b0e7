// Demapper symbol unit

`include "mgw_dm_defs.vh"

module mgw_dm_sym #(
    parameter HARD = 0
) (
    input wire clk,

    input wire [    `MGW_DM_SYM_W-1:0] sym,
    input wire [   `MGW_DM_MAGS_W-1:0] mag,
    input wire [  `MGW_DM_PICKS_W-1:0] pick,
    input wire [`MGW_DM_PART_ES_W-1:0] energy,
    input wire [  `MGW_DM_SHIFT_W-1:0] shift,

    output wire [`MGW_DM_UNIT_OUT_W(HARD)-1:0] result,
    output wire [            `MGW_DM_BITS-1:0] sat
);

  localparam integer DIMS = `MGW_DM_DIMS;
  localparam integer MAGS = `MGW_DM_MAGS;
  localparam integer POINTS = `MGW_DM_POINTS;
  localparam integer BITS = `MGW_DM_BITS;
  localparam integer COMP_W = `MGW_DM_COMP_W;
  localparam integer MAG_W = `MGW_DM_MAG_W;
  localparam integer PICK_W = `MGW_DM_PICK_W;
  localparam integer PICK_SIGN = `MGW_DM_PICK_SIGN;
  localparam integer CUT = `MGW_DM_CUT;
  localparam integer PART_E_W = `MGW_DM_PART_E_W;
  localparam integer PROD_W = `MGW_DM_PROD_W;
  localparam integer METRIC_W = `MGW_DM_METRIC_W;
  localparam integer DIFF_W = `MGW_DM_DIFF_W;
  localparam integer LLR_W = `MGW_DM_LLR_W;

  // Two metrics differ by at most 196 + 8 * 224 = 1,988, so |D| fits in 11 bits.
  localparam integer ABS_W = DIFF_W - 1;
  localparam integer LEVEL_W = LLR_W - 1;

  // Products are kept as magnitudes, floor(|y| * a / 2^CUT), with the sign of y beside them.
  // The exact product |y| * a is at most 128 * 56 = 7,168.
  localparam integer FULL_W = 13;
  localparam integer SIZE_W = PROD_W - 1;

  localparam integer CARRY_TOP = METRIC_W - 2;

  // Reduce three words to a sum word and a carry word, the carry word in the upper half
  // The carry word leaves out its lowest bit, which is always 0, for the caller to fill.
  function [2*METRIC_W-2:0] compress;
    input [METRIC_W-1:0] x;
    input [METRIC_W-1:0] y;
    input [METRIC_W-1:0] z;
    begin
      compress[METRIC_W-1:0] = x ^ y ^ z;
      compress[2*METRIC_W-2:METRIC_W] = (x[CARRY_TOP:0] & y[CARRY_TOP:0])
          | (x[CARRY_TOP:0] & z[CARRY_TOP:0]) | (y[CARRY_TOP:0] & z[CARRY_TOP:0]);
    end
  endfunction

  // Form the cut product magnitudes of every dimension and magnitude
  wire [DIMS*MAGS*SIZE_W-1:0] product_next;
  reg  [DIMS*MAGS*SIZE_W-1:0] product_reg;
  reg  [            DIMS-1:0] negative_y_reg;

  genvar dim;
  genvar index;
  generate
    for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_dim
      wire [COMP_W-1:0] component = sym[dim*COMP_W+:COMP_W];
      wire [COMP_W-1:0] component_size = component[COMP_W-1] ? {COMP_W{1'b0}} - component
                                                              : component;
      wire [FULL_W-1:0] y = {{(FULL_W - COMP_W) {1'b0}}, component_size};

      for (index = 0; index < MAGS; index = index + 1) begin : g_mag
        wire [MAG_W-1:0] a = mag[(dim*MAGS+index)*MAG_W+:MAG_W];
        // The bits below the cut only carry into the kept ones.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [FULL_W-1:0] full = ({FULL_W{a[0]}} & y) + ({FULL_W{a[1]}} & (y << 1))
            + ({FULL_W{a[2]}} & (y << 2)) + ({FULL_W{a[3]}} & (y << 3))
            + ({FULL_W{a[4]}} & (y << 4)) + ({FULL_W{a[5]}} & (y << 5));
        /* verilator lint_on UNUSEDSIGNAL */

        assign product_next[(dim*MAGS+index)*SIZE_W+:SIZE_W] = full[FULL_W-1:CUT];
      end

      always @(posedge clk) begin
        negative_y_reg[dim] <= component[COMP_W-1];
      end
    end
  endgenerate

  always @(posedge clk) begin
    product_reg <= product_next;
  end

  // Select and sum the signed terms of every point
  // A term -c * y * a is negative when the point's sign equals the sign of y. A negative term is
  // taken as the inverted magnitude plus one, the ones being added as separate bits.
  // Every term enters with its top bit inverted, which makes it an unsigned number 2^8 too large.
  // The metrics are thus kept 4 * 2^8 too large, which makes them unsigned and changes neither
  // their order nor their differences.
  wire [POINTS*METRIC_W-1:0] metric_next;
  reg  [POINTS*METRIC_W-1:0] metric_reg;

  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_point
      wire [PART_E_W-1:0] e = energy[point*PART_E_W+:PART_E_W];
      wire [    DIMS-1:0] minus;
      wire [METRIC_W-1:0] term                                 [0:DIMS-1];

      for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_term
        wire [PICK_W-1:0] field = pick[(point*DIMS+dim)*PICK_W+:PICK_W];
        wire [SIZE_W-1:0] taken[0:MAGS];

        // Take the picked product, the pick being one-hot
        assign taken[0] = {SIZE_W{1'b0}};
        for (index = 0; index < MAGS; index = index + 1) begin : g_choice
          assign taken[index+1] = taken[index]
              | ({SIZE_W{field[index]}} & product_reg[(dim*MAGS+index)*SIZE_W+:SIZE_W]);
        end

        assign minus[dim] = field[PICK_SIGN] == negative_y_reg[dim];
        assign term[dim] = {
          {(METRIC_W - SIZE_W - 1) {1'b0}}, ~minus[dim], taken[MAGS] ^ {SIZE_W{minus[dim]}}
        };
      end

      // Compress the energy and the four terms to two words
      // The ones of the negative terms go into the free lowest bits of the carry words.
      wire [METRIC_W-1:0] energy_word = {{(METRIC_W - PART_E_W) {1'b0}}, e};
      wire [METRIC_W-1:0] minus_word = {{(METRIC_W - 1) {1'b0}}, minus[1]};
      wire [2*METRIC_W-2:0] first = compress(term[0], term[1], term[2]);
      wire [2*METRIC_W-2:0] second = compress(term[3], energy_word, minus_word);
      wire [METRIC_W-1:0] first_carry = {first[2*METRIC_W-2:METRIC_W], minus[0]};
      wire [METRIC_W-1:0] second_carry = {second[2*METRIC_W-2:METRIC_W], minus[3]};
      wire [2*METRIC_W-2:0] third = compress(
          first[METRIC_W-1:0], first_carry, second[METRIC_W-1:0]
      );
      wire [METRIC_W-1:0] third_carry = {third[2*METRIC_W-2:METRIC_W], minus[2]};
      wire [2*METRIC_W-2:0] fourth = compress(third[METRIC_W-1:0], third_carry, second_carry);
      wire [METRIC_W-1:0] left = fourth[METRIC_W-1:0];
      wire [METRIC_W-1:0] right = {fourth[2*METRIC_W-2:METRIC_W], 1'b0};

      // Add the two words
      assign metric_next[point*METRIC_W+:METRIC_W] = left + right;
    end
  endgenerate

  always @(posedge clk) begin
    metric_reg <= metric_next;
  end

  generate
    if (HARD == 0) begin : g_soft
      localparam integer WIDE_W = ABS_W + CUT + 2;
      wire [ BITS*DIFF_W-1:0] diff;
      reg  [        BITS-1:0] negative_reg;
      reg  [  BITS*ABS_W-1:0] magnitude_reg;
      reg  [        BITS-1:0] sign_reg;
      reg  [        BITS-1:0] sat_reg;
      reg  [BITS*LEVEL_W-1:0] level_reg;
      reg  [        BITS-1:0] out_sat_reg;
      reg  [  BITS*LLR_W-1:0] llr_reg;

      // Find the minima of every label bit and their differences
      mgw_dm_minima u_minima (
          .clk      (clk),
          .in_metric(metric_reg),
          .out_diff (diff)
      );

      // Scale every difference back by 2^(CUT + 1), then round it by the output shift, halves up,
      // and saturate
      // Shifting 2|D| leaves |D| / 2^(sh-1) with the half in bit 0, so the rounding is a short
      // increment after the shifter instead of a full-width add in front of it.
      genvar bit_index;
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_bit
        wire [DIFF_W-1:0] d = diff[bit_index*DIFF_W+:DIFF_W];
        wire [ABS_W-1:0] d_negated = {ABS_W{1'b0}} - d[ABS_W-1:0];
        wire [ABS_W-1:0] magnitude = magnitude_reg[bit_index*ABS_W+:ABS_W];
        wire [WIDE_W-1:0] scaled = {magnitude, {(CUT + 2) {1'b0}}} >> shift;
        wire saturated = (|scaled[WIDE_W-1:LEVEL_W+1]) || (&scaled[LEVEL_W:0]);
        wire [LEVEL_W-1:0] rounded = scaled[LEVEL_W:1] + {{(LEVEL_W - 1) {1'b0}}, scaled[0]};
        wire [LEVEL_W-1:0] level = level_reg[bit_index*LEVEL_W+:LEVEL_W];
        wire [LLR_W-1:0] level_wide = {1'b0, level};

        always @(posedge clk) begin
          negative_reg[bit_index] <= d[DIFF_W-1];
          magnitude_reg[bit_index*ABS_W+:ABS_W] <= d[DIFF_W-1] ? d_negated : d[ABS_W-1:0];

          sign_reg[bit_index] <= negative_reg[bit_index];
          sat_reg[bit_index] <= saturated;
          level_reg[bit_index*LEVEL_W+:LEVEL_W] <= saturated ? {LEVEL_W{1'b1}} : rounded;

          out_sat_reg[bit_index] <= sat_reg[bit_index];
          llr_reg[bit_index*LLR_W+:LLR_W] <= sign_reg[bit_index] ? {LLR_W{1'b0}} - level_wide
                                                                 : level_wide;
        end
      end

      assign result = llr_reg;
      assign sat = out_sat_reg;
    end else begin : g_hard
      // The hard build has no output shift.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_shift = ^shift;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [BITS-1:0] label;

      // Take the label of the smallest metric
      mgw_dm_argmin u_argmin (
          .clk      (clk),
          .in_metric(metric_reg),
          .out_label(label)
      );

      assign result = label;
      assign sat = {BITS{1'b0}};
    end
  endgenerate

endmodule
