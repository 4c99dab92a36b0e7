// Tile and lane reordering

`include "mgw_defs.vh"

module mgw_fbuf_xpose #(
    parameter CELL_W   = 1,
    parameter TO_LANES = 1,
    parameter COLUMNS  = 1
) (
    input  [                              COLUMNS-1:0] column,
    input  [`MGW_BANKS*`MGW_TILE*`MGW_TILE*CELL_W-1:0] data_in,
    output [`MGW_BANKS*`MGW_TILE*`MGW_TILE*CELL_W-1:0] data_out
);

  localparam TILE = `MGW_TILE;
  localparam TILES = `MGW_BANKS;
  localparam GROUPS = (COLUMNS == 1) ? 1 : COLUMNS / TILES;

  // Map cells between tile order and lane order
  // Tile order holds cell (a, b) of tile k at k*256 + a*16 + b. Lane order holds lane a,
  // position 16k + b at a*256 + k*16 + b for rows, and swaps a and b inside the tile for columns.
  // With copies of the column flag, each tile has GROUPS of them, and copy k*GROUPS + g serves
  // the major positions a of group g in tile k.
  genvar a;
  genvar k;
  genvar b;
  generate
    for (a = 0; a < TILE; a = a + 1) begin : g_major
      for (k = 0; k < TILES; k = k + 1) begin : g_tile
        for (b = 0; b < TILE; b = b + 1) begin : g_minor
          localparam LANE_ROW = a * TILES * TILE + k * TILE + b;
          localparam TILE_ROW = k * TILE * TILE + a * TILE + b;
          localparam TILE_COLUMN = k * TILE * TILE + b * TILE + a;
          localparam LANE_COLUMN = b * TILES * TILE + k * TILE + a;
          localparam COPY = (COLUMNS == 1) ? 0 : k * GROUPS + a * GROUPS / TILE;
          if (TO_LANES) begin : g_lanes
            assign data_out[LANE_ROW*CELL_W+:CELL_W] = column[COPY] ?
                data_in[TILE_COLUMN*CELL_W+:CELL_W] : data_in[TILE_ROW*CELL_W+:CELL_W];
          end else begin : g_tiles
            assign data_out[TILE_ROW*CELL_W+:CELL_W] = column[COPY] ?
                data_in[LANE_COLUMN*CELL_W+:CELL_W] : data_in[LANE_ROW*CELL_W+:CELL_W];
          end
        end
      end
    end
  endgenerate

endmodule
