// Demapper point energies
`include "mgw_dm_defs.vh"

module mgw_dm_energy (
    input                                                  clk,
    input                                                  apply,
    input  [                           `MGW_DM_MAGS_W-1:0] mag,
    input  [`MGW_DM_POINTS*`MGW_DM_DIMS*`MGW_DM_IDX_W-1:0] act_index,
    output [                       `MGW_DM_ENERGIES_W-1:0] act_energy
);

  localparam DIMS = `MGW_DM_DIMS;
  localparam MAGS = `MGW_DM_MAGS;
  localparam MAG_W = `MGW_DM_MAG_W;
  localparam IDX_W = `MGW_DM_IDX_W;
  localparam POINTS = `MGW_DM_POINTS;
  localparam ENERGY_W = `MGW_DM_ENERGY_W;
  localparam SQUARE_W = 2 * MAG_W;
  localparam SQUARES_W = DIMS * MAGS * SQUARE_W;

  reg  [         SQUARES_W-1:0] act_square_reg;
  wire [         SQUARES_W-1:0] square_next;
  reg  [`MGW_DM_ENERGIES_W-1:0] energy_reg;
  wire [`MGW_DM_ENERGIES_W-1:0] energy_next;

  // Square a magnitude by shifts and adds
  // The six partial products are summed as a balanced tree, because the square sits in the
  // cycle that applies a commit.
  function [SQUARE_W-1:0] square;
    input [MAG_W-1:0] value;
    reg [SQUARE_W-1:0] term[0:MAG_W-1];
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
        term[bit_index] = value[bit_index] ? ({{MAG_W{1'b0}}, value} << bit_index) : {SQUARE_W{1'b0}};
      end
      square = ((term[0] + term[1]) + (term[2] + term[3])) + (term[4] + term[5]);
    end
  endfunction

  // Square the shadow magnitudes
  genvar magnitude;
  generate
    for (magnitude = 0; magnitude < DIMS * MAGS; magnitude = magnitude + 1) begin : g_square
      assign square_next[magnitude*SQUARE_W+:SQUARE_W] = square(mag[magnitude*MAG_W+:MAG_W]);
    end
  endgenerate

  // Take the squares with the applied table
  // No reset, because the squares change only with the applied copy, which has none.
  always @(posedge clk) begin
    if (apply) begin
      act_square_reg <= square_next;
    end
  end

  // Sum the squared magnitudes of each point
  genvar entry;
  generate
    for (entry = 0; entry < POINTS; entry = entry + 1) begin : g_energy
      wire [   IDX_W-1:0] index_xi = act_index[(entry*DIMS+0)*IDX_W+:IDX_W];
      wire [   IDX_W-1:0] index_xq = act_index[(entry*DIMS+1)*IDX_W+:IDX_W];
      wire [   IDX_W-1:0] index_yi = act_index[(entry*DIMS+2)*IDX_W+:IDX_W];
      wire [   IDX_W-1:0] index_yq = act_index[(entry*DIMS+3)*IDX_W+:IDX_W];
      wire [SQUARE_W-1:0] square_xi = act_square_reg[(0*MAGS+index_xi)*SQUARE_W+:SQUARE_W];
      wire [SQUARE_W-1:0] square_xq = act_square_reg[(1*MAGS+index_xq)*SQUARE_W+:SQUARE_W];
      wire [SQUARE_W-1:0] square_yi = act_square_reg[(2*MAGS+index_yi)*SQUARE_W+:SQUARE_W];
      wire [SQUARE_W-1:0] square_yq = act_square_reg[(3*MAGS+index_yq)*SQUARE_W+:SQUARE_W];
      wire [  SQUARE_W:0] sum_x = {1'b0, square_xi} + {1'b0, square_xq};
      wire [  SQUARE_W:0] sum_y = {1'b0, square_yi} + {1'b0, square_yq};

      assign energy_next[entry*ENERGY_W+:ENERGY_W] = {1'b0, sum_x} + {1'b0, sum_y};
    end
  endgenerate

  // Register the energies one edge after the applied table
  always @(posedge clk) begin
    energy_reg <= energy_next;
  end

  assign act_energy = energy_reg;

endmodule
