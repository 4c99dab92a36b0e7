// Demapper symbol unit

`include "mgw_dm_defs.vh"

module mgw_dm_sym #(
    parameter HARD = 0
) (
    input wire clk,

    input wire [     `MGW_DM_SYM_W-1:0] sym,
    input wire [    `MGW_DM_MAGS_W-1:0] mag,
    input wire [     `MGW_DM_TAB_W-1:0] tab,
    input wire [`MGW_DM_ENERGIES_W-1:0] energy,
    input wire [   `MGW_DM_SHIFT_W-1:0] shift,

    output wire [`MGW_DM_UNIT_OUT_W(HARD)-1:0] result,
    output wire [            `MGW_DM_BITS-1:0] sat
);

  localparam integer DIMS = `MGW_DM_DIMS;
  localparam integer MAGS = `MGW_DM_MAGS;
  localparam integer POINTS = `MGW_DM_POINTS;
  localparam integer BITS = `MGW_DM_BITS;
  localparam integer COMP_W = `MGW_DM_COMP_W;
  localparam integer MAG_W = `MGW_DM_MAG_W;
  localparam integer IDX_W = `MGW_DM_IDX_W;
  localparam integer ENTRY_W = `MGW_DM_ENTRY_W;
  localparam integer ENERGY_W = `MGW_DM_ENERGY_W;
  localparam integer PROD_W = `MGW_DM_PROD_W;
  localparam integer METRIC_W = `MGW_DM_METRIC_W;
  localparam integer DIFF_W = `MGW_DM_DIFF_W;
  localparam integer LLR_W = `MGW_DM_LLR_W;

  // Two metrics differ by at most 4 * 2 * 128 * 126 = 129,024, so |D| fits in 17 bits.
  localparam integer ABS_W = DIFF_W - 1;
  localparam integer LEVEL_W = LLR_W - 1;

  // Products are kept as magnitudes |y| * a, at most 128 * 63, with the sign of y beside them.
  // The metric sums are formed at half weight, the energy's lowest bit set aside.
  localparam integer SIZE_W = PROD_W - 1;
  localparam integer SUM_W = METRIC_W - 1;

  // The final add of every metric is split in two parts. The carry from the lower part is added to
  // the upper part in the next stage, which has time to spare.
  localparam integer HIGH_W = 8;
  localparam integer LOW_W = METRIC_W - HIGH_W;

  // Reduce three words to a sum word and a carry word, the carry word in the upper half
  // The carry word leaves out its lowest bit, which is always 0, for the caller to fill.
  function [2*SUM_W-2:0] compress;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [SUM_W-1:0] z;
    begin
      compress[SUM_W-1:0] = x ^ y ^ z;
      compress[2*SUM_W-2:SUM_W] = (x[SUM_W-2:0] & y[SUM_W-2:0]) | (x[SUM_W-2:0] & z[SUM_W-2:0])
          | (y[SUM_W-2:0] & z[SUM_W-2:0]);
    end
  endfunction

  // Form the product magnitudes of every dimension and magnitude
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
      wire [SIZE_W-1:0] y = {{(SIZE_W - COMP_W) {1'b0}}, component_size};

      for (index = 0; index < MAGS; index = index + 1) begin : g_mag
        wire [MAG_W-1:0] a = mag[(dim*MAGS+index)*MAG_W+:MAG_W];

        assign product_next[(dim*MAGS+index)*SIZE_W+:SIZE_W] =
            ({SIZE_W{a[0]}} & y) + ({SIZE_W{a[1]}} & (y << 1)) + ({SIZE_W{a[2]}} & (y << 2))
            + ({SIZE_W{a[3]}} & (y << 3)) + ({SIZE_W{a[4]}} & (y << 4))
            + ({SIZE_W{a[5]}} & (y << 5));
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
  // Every term enters with its top bit inverted, which makes it an unsigned number 2^13 too
  // large. The metrics are thus kept 4 * 2 * 2^13 = 2^16 too large, which makes them unsigned and
  // changes neither their order nor their differences.
  wire [POINTS*METRIC_W-1:0] part_next;
  reg  [POINTS*METRIC_W-1:0] part_reg;
  wire [          POINTS-1:0] carry_next;
  reg  [          POINTS-1:0] carry_reg;
  wire [POINTS*METRIC_W-1:0] metric;

  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_point
      wire [ ENTRY_W-1:0] entry = tab[point*ENTRY_W+:ENTRY_W];
      wire [ENERGY_W-1:0] e = energy[point*ENERGY_W+:ENERGY_W];
      wire [    DIMS-1:0] minus;
      wire [   SUM_W-1:0] term                                 [0:DIMS-1];

      for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_term
        wire [IDX_W-1:0] j = entry[4*dim+:IDX_W];
        wire [SIZE_W-1:0] choice[0:MAGS-1];

        for (index = 0; index < MAGS; index = index + 1) begin : g_choice
          assign choice[index] = product_reg[(dim*MAGS+index)*SIZE_W+:SIZE_W];
        end

        wire [SIZE_W-1:0] size = choice[j];

        assign minus[dim] = entry[4*dim+3] == negative_y_reg[dim];
        assign term[dim] = {
          {(SUM_W - SIZE_W - 1) {1'b0}}, ~minus[dim], size ^ {SIZE_W{minus[dim]}}
        };
      end

      // Compress the energy and the four terms to two words, at half weight
      // The ones of the negative terms go into the free lowest bits of the carry words.
      wire [SUM_W-1:0] energy_half = {{(SUM_W - ENERGY_W + 1) {1'b0}}, e[ENERGY_W-1:1]};
      wire [SUM_W-1:0] minus_word = {{(SUM_W - 1) {1'b0}}, minus[1]};
      wire [2*SUM_W-2:0] first = compress(term[0], term[1], term[2]);
      wire [2*SUM_W-2:0] second = compress(term[3], energy_half, minus_word);
      wire [2*SUM_W-2:0] third = compress(
          first[SUM_W-1:0], {first[2*SUM_W-2:SUM_W], minus[0]}, second[SUM_W-1:0]
      );
      wire [2*SUM_W-2:0] fourth = compress(
          third[SUM_W-1:0], {third[2*SUM_W-2:SUM_W], minus[2]}, {second[2*SUM_W-2:SUM_W], minus[3]}
      );
      wire [METRIC_W-1:0] left = {fourth[SUM_W-1:0], e[0]};
      wire [METRIC_W-1:0] right = {fourth[2*SUM_W-2:SUM_W], 2'b00};

      // Add both parts apart, keeping the lower carry
      wire [LOW_W:0] low_sum = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};
      wire [HIGH_W-1:0] high_sum = left[METRIC_W-1:LOW_W] + right[METRIC_W-1:LOW_W];

      assign part_next[point*METRIC_W+:METRIC_W] = {high_sum, low_sum[LOW_W-1:0]};
      assign carry_next[point] = low_sum[LOW_W];

      // Finish the metric with the lower carry
      wire [METRIC_W-1:0] part = part_reg[point*METRIC_W+:METRIC_W];

      assign metric[point*METRIC_W+:METRIC_W] = {
        part[METRIC_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, carry_reg[point]}, part[LOW_W-1:0]
      };
    end
  endgenerate

  always @(posedge clk) begin
    part_reg  <= part_next;
    carry_reg <= carry_next;
  end

  generate
    if (HARD == 0) begin : g_soft
      wire [ BITS*DIFF_W-1:0] diff;
      reg  [        BITS-1:0] negative_reg;
      reg  [  BITS*ABS_W-1:0] magnitude_reg;
      reg  [        BITS-1:0] sign_reg;
      reg  [        BITS-1:0] sat_reg;
      reg  [BITS*LEVEL_W-1:0] level_reg;
      reg  [        BITS-1:0] out_sat_reg;
      reg  [  BITS*LLR_W-1:0] llr_reg;

      // Find the half minima of every label bit and their differences
      mgw_dm_minima u_minima (
          .clk      (clk),
          .in_metric(metric),
          .out_diff (diff)
      );

      // Round every difference by the output shift, halves up, and saturate
      // Shifting 2|D| leaves |D| / 2^(sh-1) with the half in bit 0, so the rounding is a short
      // increment after the shifter instead of a full-width add in front of it.
      genvar bit_index;
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_bit
        wire [DIFF_W-1:0] d = diff[bit_index*DIFF_W+:DIFF_W];
        wire [ABS_W-1:0] d_negated = {ABS_W{1'b0}} - d[ABS_W-1:0];
        wire [ABS_W-1:0] magnitude = magnitude_reg[bit_index*ABS_W+:ABS_W];
        wire [ABS_W:0] scaled = {magnitude, 1'b0} >> shift;
        wire saturated = (|scaled[ABS_W:LEVEL_W+1]) || (&scaled[LEVEL_W:0]);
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
          .in_metric(metric),
          .out_label(label)
      );

      assign result = label;
      assign sat = {BITS{1'b0}};
    end
  endgenerate

endmodule
