// Bank skew proof harness

`include "mgw_defs.vh"

module mgw_fbuf_skew_fv (
    input logic       clk,
    input logic [3:0] stripe,
    input logic       column
);

  localparam int BANKS = `MGW_BANKS;
  localparam int ADDR_W = 4;
  localparam int WORD_W = 2 * ADDR_W;

  logic [BANKS*ADDR_W-1:0] addr;
  logic [BANKS*WORD_W-1:0] tiles_in;
  logic [BANKS*WORD_W-1:0] banks;
  logic [BANKS*WORD_W-1:0] stored;
  logic [BANKS*WORD_W-1:0] tiles_out;
  logic [BANKS-1:0] seen;
  logic skew_ok;
  logic write_ok;
  logic read_ok;

  // Skew the address in each bank column
  for (genvar b = 0; b < BANKS; b++) begin : g_column
    mgw_fbuf_addr #(
        .BANK(b)
    ) u_addr (
        .stripe(stripe),
        .column(column),
        .addr  (addr[b*ADDR_W+:ADDR_W])
    );
  end

  // Label each tile of the stripe with its coordinates
  // Word k of a lane is tile k along the codeword: tile (stripe, k) of a row stripe and tile
  // (k, stripe) of a column stripe.
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      if (column) tiles_in[k*WORD_W+:WORD_W] = {ADDR_W'(k), stripe};
      else tiles_in[k*WORD_W+:WORD_W] = {stripe, ADDR_W'(k)};
    end
  end

  // Rotate the write-back as a lane end does
  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(1)
  ) u_write_rot (
      .amount  (stripe[2:0]),
      .level8  ({BANKS{stripe[3]}}),
      .data_in (tiles_in),
      .data_out(banks)
  );

  // Hold each tile where the placement rule puts it
  // Bank b at address a holds tile (a, b - a), so the read side is fed the rule, not the
  // write-back.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [ADDR_W-1:0] a;
      a = addr[b*ADDR_W+:ADDR_W];
      stored[b*WORD_W+:WORD_W] = {a, ADDR_W'(ADDR_W'(b) - a)};
    end
  end

  // Rotate the read as a lane end does
  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(0)
  ) u_read_rot (
      .amount  (stripe[2:0]),
      .level8  ({BANKS{stripe[3]}}),
      .data_in (stored),
      .data_out(tiles_out)
  );

  // Check each bank once a stripe, the write placement and the read order
  always_comb begin
    seen = '0;
    skew_ok = 1'b1;
    write_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      logic [ADDR_W-1:0] a;
      logic [ADDR_W-1:0] tile_row;
      logic [ADDR_W-1:0] tile_column;
      a = addr[b*ADDR_W+:ADDR_W];
      tile_row = a;
      tile_column = ADDR_W'(b) - a;
      if (column) begin
        skew_ok = skew_ok && (tile_column == stripe);
        seen[tile_row] = 1'b1;
      end else begin
        skew_ok = skew_ok && (tile_row == stripe);
        seen[tile_column] = 1'b1;
      end
      write_ok = write_ok && (banks[b*WORD_W+:WORD_W] == {tile_row, tile_column});
    end
    read_ok = (tiles_out == tiles_in);
  end

  always_ff @(posedge clk) begin
    assert (skew_ok);
    assert (seen == {BANKS{1'b1}});
    assert (write_ok);
    assert (read_ok);
  end

endmodule
