// Staircase row check

`include "mgw_defs.vh"

module mgw_eg_stair_check (
    input                                          clk,
    input                                          rst_n,
    input                                          tile_valid,
    input  [                                  2:0] tile_row,
    input                                          bank,
    input  [`MGW_SC_TILES*`MGW_TILE*`MGW_TILE-1:0] tile,
    output                                         bad_valid,
    output                                         bad
);

  localparam integer TILE = `MGW_TILE;
  localparam integer COLUMNS = `MGW_SC_ROWS;
  localparam integer SYM_W = `MGW_POS_W;
  localparam integer PART_W = 2 * SYM_W + 1;
  localparam integer BANK_W = COLUMNS * PART_W;
  localparam [SYM_W-1:0] POLY_LOW = 8'h1D;

  // Multiply by alpha
  function [SYM_W-1:0] times_alpha;
    input [SYM_W-1:0] a;
    begin
      times_alpha = {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? POLY_LOW : {SYM_W{1'b0}});
    end
  endfunction

  function [SYM_W-1:0] alpha_power;
    input integer e;
    integer m;
    begin
      alpha_power = {{(SYM_W - 1) {1'b0}}, 1'b1};
      for (m = 0; m < e % 255; m = m + 1) alpha_power = times_alpha(alpha_power);
    end
  endfunction

  // Give the taps of a product by alpha^e, bit 8k + b set when alpha^(b + e) has bit k
  function [SYM_W*SYM_W-1:0] scale_taps;
    input integer e;
    integer k;
    integer b;
    reg [SYM_W-1:0] weight;
    begin
      for (b = 0; b < SYM_W; b = b + 1) begin
        weight = alpha_power(b + e);
        for (k = 0; k < SYM_W; k = k + 1) scale_taps[k*SYM_W+b] = weight[k];
      end
    end
  endfunction

  // Give the taps of a tile column, bit 16k + a set when alpha^(step (15 - a)) has bit k
  function [SYM_W*TILE-1:0] column_taps;
    input integer step;
    integer k;
    integer a;
    reg [SYM_W-1:0] weight;
    begin
      for (a = 0; a < TILE; a = a + 1) begin
        weight = alpha_power(step * (TILE - 1 - a));
        for (k = 0; k < SYM_W; k = k + 1) column_taps[k*TILE+a] = weight[k];
      end
    end
  endfunction

  // Multiply by a constant power of alpha
  function [SYM_W-1:0] scale;
    input [SYM_W-1:0] x;
    input [SYM_W*SYM_W-1:0] taps;
    integer k;
    begin
      for (k = 0; k < SYM_W; k = k + 1) scale[k] = ^(x & taps[k*SYM_W+:SYM_W]);
    end
  endfunction

  // The accumulators step by Horner's rule, one tile row of 16 positions at a time, so the sum
  // after tile row 7 is alpha^-127 times S1 and alpha^-126 times S3 (the powers of position
  // 127). The check scales the 16 sums it reads back, not the 128 it updates.
  localparam [SYM_W*SYM_W-1:0] STEP_S1 = scale_taps(TILE);
  localparam [SYM_W*SYM_W-1:0] STEP_S3 = scale_taps(3 * TILE);
  localparam [SYM_W*SYM_W-1:0] FINAL_S1 = scale_taps(127);
  localparam [SYM_W*SYM_W-1:0] FINAL_S3 = scale_taps(126);
  localparam [SYM_W*TILE-1:0] COLUMN_S1 = column_taps(1);
  localparam [SYM_W*TILE-1:0] COLUMN_S3 = column_taps(3);

  // Two banks of column sums, {parity, S3, S1} per codeword
  // They are separate vectors rather than an array, because every sum of a bank updates at once
  // and synthesis must not take the banks for a memory.
  reg [BANK_W-1:0] even_sums_reg;
  reg [BANK_W-1:0] odd_sums_reg;
  reg [TILE*PART_W-1:0] check_reg;
  reg check_valid_reg;
  reg bad_valid_reg;
  reg bad_reg;

  wire [BANK_W-1:0] sums_next;
  wire [TILE*PART_W-1:0] check_next;
  wire [BANK_W-1:0] other_bank = bank ? even_sums_reg : odd_sums_reg;
  wire [TILE*PART_W-1:0] other_part = other_bank[tile_row*TILE*PART_W+:TILE*PART_W];
  wire [BANK_W-1:0] own_bank = bank ? odd_sums_reg : even_sums_reg;
  wire first_row = (tile_row == 3'd0);

  genvar r;
  genvar k;
  genvar a;
  generate

    // Add column r of the tile row to codeword r of the pair ahead
    for (r = 0; r < COLUMNS; r = r + 1) begin : g_column
      wire [  TILE-1:0] bits;
      wire [ SYM_W-1:0] add_s1;
      wire [ SYM_W-1:0] add_s3;
      wire [PART_W-1:0] old = first_row ? {PART_W{1'b0}} : own_bank[r*PART_W+:PART_W];

      for (a = 0; a < TILE; a = a + 1) begin : g_bit
        assign bits[a] = tile[(r/TILE)*TILE*TILE+a*TILE+(r%TILE)];
      end

      for (k = 0; k < SYM_W; k = k + 1) begin : g_tap
        assign add_s1[k] = ^(bits & COLUMN_S1[k*TILE+:TILE]);
        assign add_s3[k] = ^(bits & COLUMN_S3[k*TILE+:TILE]);
      end

      assign sums_next[r*PART_W+:PART_W] = {
        old[PART_W-1] ^ (^bits),
        scale(old[2*SYM_W-1:SYM_W], STEP_S3) ^ add_s3,
        scale(old[SYM_W-1:0], STEP_S1) ^ add_s1
      };
    end

    // Complete the 16 codewords of this tile row with their own rows
    for (a = 0; a < TILE; a = a + 1) begin : g_row
      wire [COLUMNS-1:0] row_bits;
      wire [SYM_W-1:0] s1;
      wire [SYM_W-1:0] s3;
      wire parity;
      wire [PART_W-1:0] part = other_part[a*PART_W+:PART_W];

      for (r = 0; r < COLUMNS; r = r + 1) begin : g_bit
        assign row_bits[r] = tile[(r/TILE)*TILE*TILE+a*TILE+(r%TILE)];
      end

      mgw_syndrome u_syndrome (
          .y     ({row_bits, {COLUMNS{1'b0}}}),
          .s1    (s1),
          .s3    (s3),
          .parity(parity)
      );

      assign check_next[a*PART_W+:PART_W] = {
        part[PART_W-1] ^ parity,
        scale(part[2*SYM_W-1:SYM_W], FINAL_S3) ^ s3,
        scale(part[SYM_W-1:0], FINAL_S1) ^ s1
      };
    end
  endgenerate

  // Update the bank of this block's copy
  always @(posedge clk) begin
    if (tile_valid && !bank) begin
      even_sums_reg <= sums_next;
    end
    if (tile_valid && bank) begin
      odd_sums_reg <= sums_next;
    end
  end

  // Register the codeword sums, then test them for zero
  always @(posedge clk) begin
    if (!rst_n) begin
      check_valid_reg <= 1'b0;
      bad_valid_reg   <= 1'b0;
    end else begin
      check_valid_reg <= tile_valid;
      bad_valid_reg   <= check_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tile_valid) begin
      check_reg <= check_next;
    end
    if (check_valid_reg) begin
      bad_reg <= |check_reg;
    end
  end

  assign bad_valid = bad_valid_reg;
  assign bad = bad_reg;

endmodule
