// Encoder block store

`include "mgw_defs.vh"

module mgw_enc_store (
    input               clk,
    input               rst_n,
    input               read,
    input               read_slot,
    input      [   2:0] read_column,
    input               write,
    input               write_slot,
    input      [   2:0] write_row,
    input      [2047:0] write_data,
    output reg [2047:0] read_tiles
);

  localparam integer BANKS = `MGW_SC_TILES;
  localparam integer SIDE = `MGW_SC_ROWS / `MGW_SC_TILES;
  localparam integer TILE_W = SIDE * SIDE;
  localparam integer ROW_W = `MGW_SC_ROWS;

  reg [2:0] column_reg;
  wire [BANKS*TILE_W-1:0] bank_data;

  // Remember which tile column the banks return
  always @(posedge clk) begin
    if (!rst_n) begin
      column_reg <= 3'd0;
    end else if (read) begin
      column_reg <= read_column;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [2:0] BANK = bank;

      // Place tile (r, c) in bank (r + c) mod 8 at address {slot, r}
      wire [2:0] read_row = BANK - read_column;
      wire [2:0] write_column = BANK - write_row;
      // Give every bank an address net of its own and select it by the read alone, because the
      // shared slot bit loaded all eight macros late from the stream inputs. A write never meets a
      // read, so the choice needs no write term.
      (* keep *) wire [3:0] address = read ? {read_slot, read_row} : {write_slot, write_row};

      // Skip the bank of tile (7, 0), which the encoder forwards from its own registers
      wire bank_read = read && !(read_row == 3'd7 && read_column == 3'd0);

      // Cut the tile out of the tile row, sixteen rows of sixteen columns
      reg [TILE_W-1:0] tile;
      integer y;
      always @* begin
        for (y = 0; y < SIDE; y = y + 1) begin
          tile[y*SIDE+:SIDE] = write_data[y*ROW_W+SIDE*write_column+:SIDE];
        end
      end

      mgw_ram_sp #(
          .DEPTH(2 * BANKS),
          .WIDTH(TILE_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_read || write),
          .we   (write),
          .addr (address),
          .wdata(tile),
          .rdata(bank_data[bank*TILE_W+:TILE_W])
      );
    end
  endgenerate

  // Put the returned tiles in tile-row order
  genvar row;
  generate
    for (row = 0; row < BANKS; row = row + 1) begin : g_row
      localparam [2:0] ROW = row;
      wire [2:0] source = ROW + column_reg;

      always @* begin
        read_tiles[row*TILE_W+:TILE_W] = bank_data[source*TILE_W+:TILE_W];
      end
    end
  endgenerate

endmodule
