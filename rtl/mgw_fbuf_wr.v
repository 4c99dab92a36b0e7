// Frame store write networks

`include "mgw_defs.vh"

module mgw_fbuf_wr #(
    parameter HARD = 0
) (
    input                                            clk,
    input                                            rst_n,
    input  [    `MGW_BANKS*$clog2(`MGW_STRIPES)-1:0] ch_wr_stripe,
    input  [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_wr_data,
    input                                            eng_out_valid,
    input  [                         `MGW_SET_W-1:0] eng_out_set,
    input                                            eng_out_column,
    input  [               $clog2(`MGW_STRIPES)-1:0] eng_out_stripe,
    input  [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_out_st,
    output [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_write_data,
    output                                           st_next_valid,
    output [                         `MGW_SET_W-1:0] st_next_set,
    output                                           st_next_column,
    output [               $clog2(`MGW_STRIPES)-1:0] st_next_stripe,
    output [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] st_write_data
);

  localparam STRIPE_W = $clog2(`MGW_STRIPES);
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_STRIPE_W = `MGW_STRIPES * `MGW_N * CH_W;
  localparam ST_STRIPE_W = `MGW_STRIPES * `MGW_N * ST_W;
  localparam SLICE_W = `MGW_TILE * `MGW_TILE;
  localparam ST_SLICES = ST_W;

  wire [CH_STRIPE_W-1:0] ch_tiles;
  wire [CH_STRIPE_W-1:0] ch_banks;
  wire [ST_STRIPE_W-1:0] st_tiles;
  wire [ST_STRIPE_W-1:0] st_banks;
  wire [ST_STRIPE_W-1:0] st_tile_slices;
  wire [ST_STRIPE_W-1:0] st_bank_slices;
  wire [`MGW_BANKS*ST_SLICES-1:0] tile_columns;
  wire [ST_SLICES*`MGW_BANKS*STRIPE_W-1:0] tile_stripes;

  reg tile_valid_reg;
  reg [`MGW_SET_W-1:0] tile_set_reg;
  reg tile_column_reg;
  reg [STRIPE_W-1:0] tile_stripe_reg;
  reg [ST_STRIPE_W-1:0] tile_data_reg;

  // Keep equal data bits apart
  // Write-back bits that the engine always makes equal would otherwise share one register,
  // whose net then reaches the macros of all 16 banks.
  (* keep *) reg [CH_STRIPE_W-1:0] ch_data_reg;
  (* keep *) reg [ST_STRIPE_W-1:0] st_data_reg;

  // Skew the ingress stripe
  mgw_fbuf_xpose #(
      .CELL_W  (CH_W),
      .TO_LANES(0),
      .COLUMNS (1)
  ) u_ch_xpose (
      .column  (1'b0),
      .data_in (ch_wr_data),
      .data_out(ch_tiles)
  );

  mgw_fbuf_rot #(
      .WORD_W (`MGW_TILE * `MGW_TILE * CH_W),
      .INVERSE(1),
      .AMOUNTS(`MGW_BANKS)
  ) u_ch_rot (
      .amount  (ch_wr_stripe),
      .data_in (ch_tiles),
      .data_out(ch_banks)
  );

  // Register the ingress write
  // Every data register of the write paths loads each cycle, because a RAM takes it only in the
  // cycle after a valid write, with the write enable. A load enable would put one valid net on
  // all of them.
  always @(posedge clk) begin
    ch_data_reg <= ch_banks;
  end

  // Track the write-back
  // The bank copies below leave reset a cycle after rst_n is released, so the valid is held low
  // for that cycle as well. A write-back taken then would be steered by their reset values.
  (* keep *) reg valid_rst_n_reg;

  always @(posedge clk) begin
    valid_rst_n_reg <= rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n || !valid_rst_n_reg) begin
      tile_valid_reg <= 1'b0;
    end else begin
      tile_valid_reg <= eng_out_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_set_reg    <= {`MGW_SET_W{1'b0}};
      tile_column_reg <= 1'b0;
      tile_stripe_reg <= {STRIPE_W{1'b0}};
    end else begin
      tile_set_reg    <= eng_out_set;
      tile_column_reg <= eng_out_column;
      tile_stripe_reg <= eng_out_stripe;
    end
  end

  always @(posedge clk) begin
    tile_data_reg <= eng_out_st;
  end

  // Regroup the write-back into tiles
  mgw_fbuf_xpose #(
      .CELL_W  (ST_W),
      .TO_LANES(0),
      .COLUMNS (`MGW_BANKS * ST_SLICES)
  ) u_st_xpose (
      .column  (tile_columns),
      .data_in (tile_data_reg),
      .data_out(st_tiles)
  );

  // Copy the column flag and stripe into every slice of every bank
  // A slice is 256 bits of a tile or bank word. Synthesis must not merge the copies, because a
  // merged copy puts one select net back across the networks of all 16 banks. For the same
  // reason each bank resets its copies from its own register of rst_n.
  genvar b;
  genvar s;
  generate
    for (b = 0; b < `MGW_BANKS; b = b + 1) begin : g_bank
      (* keep *) reg bank_rst_n_reg;

      always @(posedge clk) begin
        bank_rst_n_reg <= rst_n;
      end

      for (s = 0; s < ST_SLICES; s = s + 1) begin : g_slice
        localparam WORD_BIT = (b * ST_SLICES + s) * SLICE_W;
        localparam SLICE_BIT = (s * `MGW_BANKS + b) * SLICE_W;

        (* keep *) reg tile_column_copy_reg;
        (* keep *) reg [STRIPE_W-1:0] tile_stripe_copy_reg;

        always @(posedge clk) begin
          if (!bank_rst_n_reg) begin
            tile_column_copy_reg <= 1'b0;
            tile_stripe_copy_reg <= {STRIPE_W{1'b0}};
          end else begin
            tile_column_copy_reg <= eng_out_column;
            tile_stripe_copy_reg <= eng_out_stripe;
          end
        end

        assign tile_columns[b*ST_SLICES+s] = tile_column_copy_reg;
        assign tile_stripes[(s*`MGW_BANKS+b)*STRIPE_W+:STRIPE_W] = tile_stripe_copy_reg;
        assign st_tile_slices[SLICE_BIT+:SLICE_W] = st_tiles[WORD_BIT+:SLICE_W];
        assign st_banks[WORD_BIT+:SLICE_W] = st_bank_slices[SLICE_BIT+:SLICE_W];
      end
    end

    // Skew the write-back, one rotator a slice
    for (s = 0; s < ST_SLICES; s = s + 1) begin : g_st_rot
      mgw_fbuf_rot #(
          .WORD_W (SLICE_W),
          .INVERSE(1),
          .AMOUNTS(`MGW_BANKS)
      ) u_rot (
          .amount  (tile_stripes[s*`MGW_BANKS*STRIPE_W+:`MGW_BANKS*STRIPE_W]),
          .data_in (st_tile_slices[s*`MGW_BANKS*SLICE_W+:`MGW_BANKS*SLICE_W]),
          .data_out(st_bank_slices[s*`MGW_BANKS*SLICE_W+:`MGW_BANKS*SLICE_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    st_data_reg <= st_banks;
  end

  // Hand the write-back to the RAM controls a cycle ahead of its data
  assign ch_write_data  = ch_data_reg;
  assign st_next_valid  = tile_valid_reg;
  assign st_next_set    = tile_set_reg;
  assign st_next_column = tile_column_reg;
  assign st_next_stripe = tile_stripe_reg;
  assign st_write_data  = st_data_reg;

endmodule
