// Demapper label-bit minima

`include "mgw_dm_defs.vh"

module mgw_dm_minima (
    input wire clk,

    input wire [`MGW_DM_POINTS*`MGW_DM_METRIC_W-1:0] in_metric,

    output wire [`MGW_DM_BITS*`MGW_DM_DIFF_W-1:0] out_diff
);

  localparam integer W = `MGW_DM_METRIC_W;
  localparam integer DIFF_W = `MGW_DM_DIFF_W;
  localparam integer BITS = `MGW_DM_BITS;

  // The labels form an 8 by 8 grid, the low three bits picking the column and the high three the
  // row. The minima of the columns serve the low label bits and those of the rows the high ones,
  // so both halves of every bit come from 8 line minima and shared pairs of them.
  localparam integer SIDE = 8;
  localparam integer LOW = 0;
  localparam integer HIGH = 1;

  function [W-1:0] smaller;
    input [W-1:0] a;
    input [W-1:0] b;
    begin
      smaller = (b < a) ? b : a;
    end
  endfunction

  // Reduce every column and every row to two quarter minima
  wire [2*SIDE*2*W-1:0] quarter_next;
  reg  [2*SIDE*2*W-1:0] quarter_reg;

  genvar part;
  genvar line;
  genvar half;
  generate
    for (part = LOW; part <= HIGH; part = part + 1) begin : g_part
      for (line = 0; line < SIDE; line = line + 1) begin : g_line
        for (half = 0; half < 2; half = half + 1) begin : g_half
          wire [W-1:0] m[0:3];

          genvar step;
          for (step = 0; step < 4; step = step + 1) begin : g_step
            localparam integer OTHER = 4 * half + step;
            localparam integer LABEL = (part == LOW) ? OTHER * SIDE + line : line * SIDE + OTHER;
            assign m[step] = in_metric[LABEL*W+:W];
          end

          assign quarter_next[((part*SIDE+line)*2+half)*W+:W] = smaller(
              smaller(m[0], m[1]), smaller(m[2], m[3])
          );
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    quarter_reg <= quarter_next;
  end

  // Finish every line minimum and pair the lines
  // Pairs 0 to 3 join lines that differ in index bit 0, which serve index bits 1 and 2; pairs 4 to 7
  // join lines that differ in index bit 1, which serve index bit 0.
  wire [2*SIDE*W-1:0] pair_next;
  reg  [2*SIDE*W-1:0] pair_reg;

  generate
    for (part = LOW; part <= HIGH; part = part + 1) begin : g_pair_part
      wire [W-1:0] line_min[0:SIDE-1];

      for (line = 0; line < SIDE; line = line + 1) begin : g_line_min
        assign line_min[line] = smaller(
            quarter_reg[((part*SIDE+line)*2)*W+:W], quarter_reg[((part*SIDE+line)*2+1)*W+:W]
        );
      end

      assign pair_next[(part*SIDE+0)*W+:W] = smaller(line_min[0], line_min[1]);
      assign pair_next[(part*SIDE+1)*W+:W] = smaller(line_min[2], line_min[3]);
      assign pair_next[(part*SIDE+2)*W+:W] = smaller(line_min[4], line_min[5]);
      assign pair_next[(part*SIDE+3)*W+:W] = smaller(line_min[6], line_min[7]);
      assign pair_next[(part*SIDE+4)*W+:W] = smaller(line_min[0], line_min[2]);
      assign pair_next[(part*SIDE+5)*W+:W] = smaller(line_min[4], line_min[6]);
      assign pair_next[(part*SIDE+6)*W+:W] = smaller(line_min[1], line_min[3]);
      assign pair_next[(part*SIDE+7)*W+:W] = smaller(line_min[5], line_min[7]);
    end
  endgenerate

  always @(posedge clk) begin
    pair_reg <= pair_next;
  end

  // Take the minima over each value of every label bit
  // Bit b of value v sits at (b * 2 + v); the low part gives bits 0 to 2, the high part 3 to 5.
  wire [2*BITS*W-1:0] bit_min_next;
  reg  [2*BITS*W-1:0] bit_min_reg;

  generate
    for (part = LOW; part <= HIGH; part = part + 1) begin : g_bit_part
      wire [W-1:0] pm[0:SIDE-1];

      for (line = 0; line < SIDE; line = line + 1) begin : g_pm
        assign pm[line] = pair_reg[(part*SIDE+line)*W+:W];
      end

      assign bit_min_next[((3*part+0)*2+0)*W+:W] = smaller(pm[4], pm[5]);
      assign bit_min_next[((3*part+0)*2+1)*W+:W] = smaller(pm[6], pm[7]);
      assign bit_min_next[((3*part+1)*2+0)*W+:W] = smaller(pm[0], pm[2]);
      assign bit_min_next[((3*part+1)*2+1)*W+:W] = smaller(pm[1], pm[3]);
      assign bit_min_next[((3*part+2)*2+0)*W+:W] = smaller(pm[0], pm[1]);
      assign bit_min_next[((3*part+2)*2+1)*W+:W] = smaller(pm[2], pm[3]);
    end
  endgenerate

  always @(posedge clk) begin
    bit_min_reg <= bit_min_next;
  end

  // Subtract the bit-0 minimum from the bit-1 minimum
  reg [BITS*DIFF_W-1:0] diff_reg;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_diff
      always @(posedge clk) begin
        diff_reg[bit_index*DIFF_W+:DIFF_W] <= bit_min_reg[(bit_index*2+1)*W+:W]
                                              - bit_min_reg[(bit_index*2)*W+:W];
      end
    end
  endgenerate

  assign out_diff = diff_reg;

endmodule
