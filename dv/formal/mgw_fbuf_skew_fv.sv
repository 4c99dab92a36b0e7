// Bank skew proof harness

`include "mgw_defs.vh"

module mgw_fbuf_skew_fv (
    input logic       clk,
    input logic       stair,
    input logic [3:0] pair,
    input logic [3:0] stripe,
    input logic       column,
    input logic [1:0] set,
    input logic       half
);

  localparam int BANKS = `MGW_BANKS;
  localparam int HALF_BANKS = BANKS / 2;
  localparam int ADDR_W = 4;
  localparam int WORD_W = 1 + 3 * ADDR_W;

  // Tile labels are {staircase, block, tile row, tile column}
  typedef logic [WORD_W-1:0] label_t;

  function automatic label_t label(input logic mode, input logic [3:0] block, input logic [3:0] row,
                                   input logic [3:0] col);
    return {mode, block, row, col};
  endfunction

  logic [BANKS*ADDR_W-1:0] addr;
  logic [BANKS*2-1:0] bank_set;
  logic [BANKS-1:0] transpose;
  logic [BANKS-1:0] high;
  logic [BANKS-1:0] read_level8;
  logic [BANKS-1:0] write_level8;
  logic [BANKS*WORD_W-1:0] tiles_in;
  logic [BANKS*WORD_W-1:0] banks;
  logic [BANKS*WORD_W-1:0] stored;
  logic [BANKS*WORD_W-1:0] tiles_out;
  logic [3:0] previous;
  logic [BANKS-1:0] seen;
  logic placement_ok;
  logic write_ok;
  logic read_ok;

  assign previous = pair - 4'd1;

  // Skew the address, pick the set and orient the tile in each bank column
  for (genvar b = 0; b < BANKS; b++) begin : g_column
    mgw_fbuf_addr #(
        .BANK(b)
    ) u_addr (
        .stair    (stair),
        .set      (set),
        .column   (column),
        .stripe   (stripe),
        .pair     (pair),
        .addr     (addr[b*ADDR_W+:ADDR_W]),
        .bank_set (bank_set[b*2+:2]),
        .transpose(transpose[b]),
        .high     (high[b])
    );
  end

  // Give the lane end's half swaps
  mgw_fbuf_level8 #(
      .INVERSE(0)
  ) u_read_level8 (
      .stair (stair),
      .odd   (pair[0]),
      .stripe(stripe),
      .level8(read_level8)
  );

  mgw_fbuf_level8 #(
      .INVERSE(1)
  ) u_write_level8 (
      .stair (stair),
      .odd   (pair[0]),
      .stripe(stripe),
      .level8(write_level8)
  );

  // Label each tile of the stripe in codeword order
  // Word k of a product lane is tile (stripe, k) of a row stripe and tile (k, stripe) of a column
  // stripe. Words 0 to 7 of pair stripe t are tiles (k, t) of B_{p-1} and words 8 to 15 tiles
  // (t, k - 8) of B_p.
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      if (stair && k < HALF_BANKS) begin
        tiles_in[k*WORD_W+:WORD_W] = label(1'b1, previous, 4'(k), {1'b0, stripe[2:0]});
      end else if (stair) begin
        tiles_in[k*WORD_W+:WORD_W] = label(1'b1, pair, {1'b0, stripe[2:0]}, 4'(k - HALF_BANKS));
      end else if (column) begin
        tiles_in[k*WORD_W+:WORD_W] = label(1'b0, 4'd0, 4'(k), stripe);
      end else begin
        tiles_in[k*WORD_W+:WORD_W] = label(1'b0, 4'd0, stripe, 4'(k));
      end
    end
  end

  // Hold each tile where the placement rule puts it
  // Product bank b at address a holds tile (a, b - a). Bank b of set s at address a holds tile
  // (r, (b - r) mod 8) of block 8 a[3] + 2 s + b[3], with r = a[2:0]. The read side is fed the
  // rule, not the write-back.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [ADDR_W-1:0] a;
      logic [2:0] r;
      logic [2:0] c;
      a = addr[b*ADDR_W+:ADDR_W];
      r = a[2:0];
      c = 3'(b) - r;
      if (stair) begin
        stored[b*WORD_W+:WORD_W] =
            label(1'b1, {a[3], bank_set[b*2+:2], 1'(b / HALF_BANKS)}, {1'b0, r}, {1'b0, c});
      end else begin
        stored[b*WORD_W+:WORD_W] = label(1'b0, 4'd0, a, 4'(b) - a);
      end
    end
  end

  // Rotate the write-back as a lane end does
  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(1)
  ) u_write_rot (
      .amount  (stripe[2:0]),
      .level8  (write_level8),
      .data_in (tiles_in),
      .data_out(banks)
  );

  // Rotate the read as a lane end does
  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(0)
  ) u_read_rot (
      .amount  (stripe[2:0]),
      .level8  (read_level8),
      .data_in (stored),
      .data_out(tiles_out)
  );

  // Check the sets, orientations and banks of the stripe
  // Every word of the stripe comes from its own bank, so the 16 labels found in the banks are
  // the 16 words of the lane. A pair stripe takes B_p, untransposed, from the half p[0].
  always_comb begin
    seen = '0;
    placement_ok = 1'b1;
    write_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      label_t held;
      held = stored[b*WORD_W+:WORD_W];
      for (int k = 0; k < BANKS; k++) begin
        if (held == tiles_in[k*WORD_W+:WORD_W]) seen[k] = 1'b1;
      end
      if (stair) begin
        placement_ok = placement_ok && (high[b] == ((b / HALF_BANKS) == pair[0])) &&
            (transpose[b] == !high[b]) &&
            (bank_set[b*2+:2] == (high[b] ? pair[2:1] : previous[2:1]));
      end else begin
        placement_ok = placement_ok && (transpose[b] == column) && (bank_set[b*2+:2] == set);
      end
      write_ok = write_ok && (banks[b*WORD_W+:WORD_W] == held);
    end
    read_ok = (tiles_out == tiles_in);
  end

  always_ff @(posedge clk) begin
    assert (placement_ok);
    assert (seen == {BANKS{1'b1}});
    assert (write_ok);
    assert (read_ok);
  end

  // Take one tile row of a block as ingress writes and egress reads it
  // Tile row r of block 8 slot + 2 s + h uses the eight banks of half h at address {slot, r},
  // tile column c in bank 8h + (r + c) mod 8. The same half swaps, with the parity taken as 1 - h,
  // put it in column order and back.
  logic [BANKS*WORD_W-1:0] row_banks;
  logic [BANKS*WORD_W-1:0] row_columns;
  logic [BANKS*WORD_W-1:0] row_back;
  logic [BANKS-1:0] row_read_level8;
  logic [BANKS-1:0] row_write_level8;
  logic [BANKS-1:0] row_seen;
  logic row_ok;
  logic row_back_ok;
  wire [2:0] tile_row = stripe[2:0];
  wire [3:0] row_block = {stripe[3], set, half};

  mgw_fbuf_level8 #(
      .INVERSE(0)
  ) u_row_read_level8 (
      .stair (1'b1),
      .odd   (!half),
      .stripe({1'b0, tile_row}),
      .level8(row_read_level8)
  );

  mgw_fbuf_level8 #(
      .INVERSE(1)
  ) u_row_write_level8 (
      .stair (1'b1),
      .odd   (!half),
      .stripe({1'b0, tile_row}),
      .level8(row_write_level8)
  );

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [2:0] c;
      c = 3'(b) - tile_row;
      if ((b / HALF_BANKS) == half) begin
        row_banks[b*WORD_W+:WORD_W] = label(1'b1, row_block, {1'b0, tile_row}, {1'b0, c});
      end else begin
        row_banks[b*WORD_W+:WORD_W] = '0;
      end
    end
  end

  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(0)
  ) u_row_read_rot (
      .amount  (tile_row),
      .level8  (row_read_level8),
      .data_in (row_banks),
      .data_out(row_columns)
  );

  mgw_fbuf_rot #(
      .WORD_W (WORD_W),
      .INVERSE(1)
  ) u_row_write_rot (
      .amount  (tile_row),
      .level8  (row_write_level8),
      .data_in (row_columns),
      .data_out(row_back)
  );

  // Check that words 0 to 7 are tiles 0 to 7 of the row, each from its own bank of the half
  always_comb begin
    row_ok   = 1'b1;
    row_seen = '0;
    for (int c = 0; c < HALF_BANKS; c++) begin
      row_ok = row_ok &&
          (row_columns[c*WORD_W+:WORD_W] == label(1'b1, row_block, {1'b0, tile_row}, 4'(c)));
    end
    for (int b = 0; b < BANKS; b++) begin
      if ((b / HALF_BANKS) == half) begin
        for (int c = 0; c < HALF_BANKS; c++) begin
          if (row_banks[b*WORD_W+:WORD_W] == row_columns[c*WORD_W+:WORD_W]) row_seen[b] = 1'b1;
        end
      end
    end
    row_back_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if ((b / HALF_BANKS) == half) begin
        row_back_ok = row_back_ok && (row_back[b*WORD_W+:WORD_W] == row_banks[b*WORD_W+:WORD_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    assert (row_ok);
    assert (row_seen == (half ? 16'hff00 : 16'h00ff));
    assert (row_back_ok);
  end

endmodule
