// Ingress LLR scaler

`include "mgw_defs.vh"

module mgw_in_scale #(
    parameter HARD = 0
) (
    input                                          clk,
    input                                          in_valid,
    input  [`MGW_LLR_PER_BEAT*`MGW_IN_W(HARD)-1:0] in_data,
    input                                          scale_load,
    input  [                     `MGW_SCALE_W-1:0] scale,
    output [`MGW_LLR_PER_BEAT*`MGW_CH_W(HARD)-1:0] out_ch
);

  localparam integer LLRS = `MGW_LLR_PER_BEAT;
  localparam integer IN_W = `MGW_IN_W(HARD);
  localparam integer CH_W = `MGW_CH_W(HARD);
  localparam integer SCALE_W = `MGW_SCALE_W;
  localparam integer FRACTION = 4;
  localparam integer ABS_W = 6;
  localparam integer MAG_W = 3;
  localparam integer PRODUCT_W = ABS_W + SCALE_W;
  localparam integer SCALE_COPIES = 32;
  localparam integer COPY_LLRS = LLRS / SCALE_COPIES;
  localparam [PRODUCT_W-1:0] ROUND = 1 << (FRACTION - 1);
  localparam integer LOW_W = FRACTION + MAG_W;
  localparam integer SUM_W = LOW_W + 2;
  localparam [MAG_W-1:0] MAG_MAX = `MGW_MAG_MAX;

  // Keep the most significant one bit
  function [SCALE_W-1:0] top_one;
    input [SCALE_W-1:0] value;
    integer i;
    reg higher;
    begin
      top_one = {SCALE_W{1'b0}};
      higher  = 1'b0;
      for (i = SCALE_W - 1; i >= 0; i = i - 1) begin
        top_one[i] = value[i] && !higher;
        higher = higher || value[i];
      end
    end
  endfunction

  // Shift by a one-hot amount
  function [PRODUCT_W-1:0] shifted;
    input [ABS_W-1:0] value;
    input [SCALE_W-1:0] shift;
    integer i;
    begin
      shifted = {PRODUCT_W{1'b0}};
      for (i = 0; i < SCALE_W; i = i + 1) begin
        shifted = shifted | ({PRODUCT_W{shift[i]}} & ({{SCALE_W{1'b0}}, value} << i));
      end
    end
  endfunction

  generate
    if (HARD) begin : g_hard

      reg [LLRS-1:0] bit_reg;
      reg [LLRS-1:0] bit_delay_reg;

      // Leave the scale unused, because the hard build stores the input bit.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_scale = scale_load ^ (^scale);
      /* verilator lint_on UNUSEDSIGNAL */

      // Register the hard bits
      always @(posedge clk) begin
        if (in_valid) begin
          bit_reg <= in_data;
        end
      end

      // Delay them to the soft build's two stages
      always @(posedge clk) begin
        bit_delay_reg <= bit_reg;
      end

      assign out_ch = bit_delay_reg;

    end else begin : g_soft

      wire [SCALE_W-1:0] first_one = top_one(scale);
      wire [SCALE_W-1:0] second_one = top_one(scale & ~first_one);
      wire [SCALE_W-1:0] third_one = top_one(scale & ~first_one & ~second_one);
      wire [SCALE_COPIES*SCALE_W-1:0] firsts;
      wire [SCALE_COPIES*SCALE_W-1:0] seconds;
      wire [SCALE_COPIES*SCALE_W-1:0] thirds;

      // Latch the frame's scale as three one-hot shifts
      // Every group of 16 LLRs has its own copy, because one copy would drive the shifts of all
      // 512 LLRs. Synthesis must not merge the copies.
      genvar copy;
      for (copy = 0; copy < SCALE_COPIES; copy = copy + 1) begin : g_copy
        (* keep *)reg [SCALE_W-1:0] first_reg;
        (* keep *)reg [SCALE_W-1:0] second_reg;
        (* keep *)reg [SCALE_W-1:0] third_reg;

        always @(posedge clk) begin
          if (scale_load) begin
            first_reg  <= first_one;
            second_reg <= second_one;
            third_reg  <= third_one;
          end
        end

        assign firsts[copy*SCALE_W+:SCALE_W]  = first_reg;
        assign seconds[copy*SCALE_W+:SCALE_W] = second_reg;
        assign thirds[copy*SCALE_W+:SCALE_W]  = third_reg;
      end

      genvar n;
      for (n = 0; n < LLRS; n = n + 1) begin : g_llr

        wire [IN_W-1:0] x = in_data[n*IN_W+:IN_W];
        wire [ABS_W-1:0] abs_value = x[IN_W-1] ? -x : x;

        reg sign_reg;
        reg [ABS_W-1:0] abs_reg;
        reg sum_sign_reg;
        reg sum_over_reg;
        reg [MAG_W-1:0] sum_mag_reg;
        wire [MAG_W-1:0] magnitude;

        // Register sign and magnitude
        always @(posedge clk) begin
          if (in_valid) begin
            sign_reg <= x[IN_W-1];
            abs_reg  <= abs_value;
          end
        end

        // Add the shifted copies and round
        wire [SCALE_W-1:0] first = firsts[(n/COPY_LLRS)*SCALE_W+:SCALE_W];
        wire [SCALE_W-1:0] second = seconds[(n/COPY_LLRS)*SCALE_W+:SCALE_W];
        wire [SCALE_W-1:0] third = thirds[(n/COPY_LLRS)*SCALE_W+:SCALE_W];

        wire [PRODUCT_W-1:0] term_first = shifted(abs_reg, first);
        wire [PRODUCT_W-1:0] term_second = shifted(abs_reg, second);
        wire [PRODUCT_W-1:0] term_third = shifted(abs_reg, third);

        // Add only the parts below the limit, because the magnitude is 7 at the most and any
        // part above the limit saturates it. This keeps the carry chain to 9 bits. The fraction
        // bits only carry into the magnitude.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SUM_W-1:0] low_sum = {2'b00, term_first[LOW_W-1:0]} + {2'b00, term_second[LOW_W-1:0]} +
            {2'b00, term_third[LOW_W-1:0]} + ROUND[SUM_W-1:0];
        /* verilator lint_on UNUSEDSIGNAL */
        wire high = |{
          term_first[PRODUCT_W-1:LOW_W], term_second[PRODUCT_W-1:LOW_W], term_third[PRODUCT_W-1:LOW_W]
        };

        // Register the rounded sum and its overflow
        always @(posedge clk) begin
          sum_sign_reg <= sign_reg;
          sum_over_reg <= high || (|low_sum[SUM_W-1:LOW_W]);
          sum_mag_reg  <= low_sum[FRACTION+:MAG_W];
        end

        // Saturate to the largest magnitude
        assign magnitude = sum_over_reg ? MAG_MAX : sum_mag_reg;

        assign out_ch[n*CH_W+:CH_W] = {sum_sign_reg, magnitude};

      end

    end
  endgenerate

endmodule
