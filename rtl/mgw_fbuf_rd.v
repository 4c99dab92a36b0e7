// Frame store read networks

`include "mgw_defs.vh"

module mgw_fbuf_rd #(
    parameter HARD = 0
) (
    input                                                                 clk,
    input                                                                 rst_n,
    input                                                                 rd_next_valid,
    // Only the set, column and stripe fields go to the banks.
    // verilator lint_off UNUSEDSIGNAL
    input  [                                              `MGW_TAG_W-1:0] rd_next_tag,
    // verilator lint_on UNUSEDSIGNAL
    input                                                                 rd_valid,
    input  [                                              `MGW_TAG_W-1:0] rd_tag,
    input                                                                 eg_rd_valid,
    input  [                                              `MGW_SET_W-1:0] eg_rd_set,
    input  [                                    $clog2(`MGW_STRIPES)-1:0] eg_rd_stripe,
    input  [`MGW_SETS*`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_CH_W(HARD)-1:0] ch_rdata,
    input  [`MGW_SETS*`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_ST_W(HARD)-1:0] st_rdata,
    output                                                                eng_in_valid,
    output [                                              `MGW_TAG_W-1:0] eng_in_tag,
    output [                                `MGW_STRIPES*`MGW_LANE_W-1:0] eng_in_lane,
    output [                     `MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] eng_in_ch,
    output [                     `MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_in_st,
    output                                                                eg_rd_data_valid,
    output [                                     `MGW_STRIPES*`MGW_N-1:0] eg_rd_h
);

  localparam STRIPE_W = $clog2(`MGW_STRIPES);
  localparam BANKS = `MGW_BANKS;
  localparam TILE = `MGW_TILE;
  localparam CELLS = TILE * TILE;
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_WORD_W = CELLS * CH_W;
  localparam ST_WORD_W = CELLS * ST_W;
  localparam CH_STRIPE_W = BANKS * CH_WORD_W;
  localparam ST_STRIPE_W = BANKS * ST_WORD_W;
  localparam H_STRIPE_W = BANKS * CELLS;

  // Slices of a bank word, each with its own copy of the controls
  // Slice s of the lane order holds lanes s*TILE/SLICES to (s+1)*TILE/SLICES - 1 of one tile.
  localparam SLICE_W = CELLS;
  localparam CH_SLICES = CH_W;
  localparam ST_SLICES = ST_W;
  localparam CH_LANES = TILE / CH_SLICES;
  localparam ST_LANES = TILE / ST_SLICES;

  // Engine request
  reg ram_valid_reg;
  reg [`MGW_TAG_W-1:0] ram_tag_reg;
  reg select_valid_reg;
  reg [`MGW_TAG_W-1:0] select_tag_reg;
  reg rotate_valid_reg;
  reg [`MGW_TAG_W-1:0] rotate_tag_reg;
  reg out_valid_reg;
  reg [`MGW_TAG_W-1:0] out_tag_reg;

  // Engine data, slice-major for the rotators and bank-major for the transposes
  wire [CH_STRIPE_W-1:0] select_ch;
  wire [ST_STRIPE_W-1:0] select_st;
  wire [CH_STRIPE_W-1:0] ch_tiles;
  wire [ST_STRIPE_W-1:0] st_tiles;
  wire [CH_STRIPE_W-1:0] rotate_ch;
  wire [ST_STRIPE_W-1:0] rotate_st;
  wire [CH_STRIPE_W-1:0] ch_lanes;
  wire [ST_STRIPE_W-1:0] st_lanes;
  wire [CH_SLICES*BANKS*STRIPE_W-1:0] select_ch_stripes;
  wire [ST_SLICES*BANKS*STRIPE_W-1:0] select_st_stripes;
  wire [BANKS*CH_SLICES-1:0] rotate_ch_columns;
  wire [BANKS*ST_SLICES-1:0] rotate_st_columns;

  // Egress request
  reg eg_access_valid_reg;
  reg eg_ram_valid_reg;
  reg eg_select_valid_reg;
  reg eg_out_valid_reg;

  // Egress data, one word per bank
  wire [H_STRIPE_W-1:0] eg_select_h;
  wire [H_STRIPE_W-1:0] eg_tiles;
  wire [H_STRIPE_W-1:0] eg_rows;
  wire [BANKS*STRIPE_W-1:0] eg_select_stripes;

  // Track the engine request
  always @(posedge clk) begin
    if (!rst_n) begin
      ram_valid_reg    <= 1'b0;
      ram_tag_reg      <= {`MGW_TAG_W{1'b0}};
      select_valid_reg <= 1'b0;
      select_tag_reg   <= {`MGW_TAG_W{1'b0}};
      rotate_valid_reg <= 1'b0;
      rotate_tag_reg   <= {`MGW_TAG_W{1'b0}};
      out_valid_reg    <= 1'b0;
      out_tag_reg      <= {`MGW_TAG_W{1'b0}};
    end else begin
      ram_valid_reg    <= rd_valid;
      ram_tag_reg      <= rd_tag;
      select_valid_reg <= ram_valid_reg;
      select_tag_reg   <= ram_tag_reg;
      rotate_valid_reg <= select_valid_reg;
      rotate_tag_reg   <= select_tag_reg;
      out_valid_reg    <= rotate_valid_reg;
      out_tag_reg      <= rotate_tag_reg;
    end
  end

  // Track the egress request
  // A request reaches the RAM one cycle after it is made, because the RAM controls are registered.
  always @(posedge clk) begin
    if (!rst_n) begin
      eg_access_valid_reg <= 1'b0;
      eg_ram_valid_reg    <= 1'b0;
      eg_select_valid_reg <= 1'b0;
      eg_out_valid_reg    <= 1'b0;
    end else begin
      eg_access_valid_reg <= eg_rd_valid;
      eg_ram_valid_reg    <= eg_access_valid_reg;
      eg_select_valid_reg <= eg_ram_valid_reg;
      eg_out_valid_reg    <= eg_select_valid_reg;
    end
  end

  // Run every slice of every bank from its own copy of the controls
  // Bank b holds RAM word b, rotated word b and tile b of the lane order. Synthesis must not
  // merge the copies, because a merged copy puts one enable or select net back across all 16
  // banks.
  genvar b;
  genvar s;
  genvar a;
  genvar i;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      (* keep *) reg bank_rst_n_reg;
      (* keep *) reg bank_valid_reg;
      (* keep *) reg [`MGW_SET_W-1:0] bank_set_reg;
      (* keep *) reg [STRIPE_W-1:0] bank_stripe_reg;
      (* keep *) reg bank_column_reg;
      (* keep *) reg eg_bank_valid_reg;
      (* keep *) reg [`MGW_SET_W-1:0] eg_bank_set_reg;
      (* keep *) reg [STRIPE_W-1:0] eg_bank_stripe_reg;

      // Register the reset and the requests in the bank
      // These are the only registers that load across the die. The bank's copies leave reset a
      // cycle after rst_n rises, so the store takes no request in that cycle.
      always @(posedge clk) begin
        bank_rst_n_reg <= rst_n;
      end

      always @(posedge clk) begin
        if (!bank_rst_n_reg) begin
          bank_valid_reg     <= 1'b0;
          bank_set_reg       <= {`MGW_SET_W{1'b0}};
          bank_stripe_reg    <= {STRIPE_W{1'b0}};
          bank_column_reg    <= 1'b0;
          eg_bank_valid_reg  <= 1'b0;
          eg_bank_set_reg    <= {`MGW_SET_W{1'b0}};
          eg_bank_stripe_reg <= {STRIPE_W{1'b0}};
        end else begin
          bank_valid_reg     <= rd_next_valid;
          bank_set_reg       <= rd_next_tag[`MGW_TAG_SET];
          bank_stripe_reg    <= rd_next_tag[`MGW_TAG_STRIPE];
          bank_column_reg    <= rd_next_tag[`MGW_TAG_COL];
          eg_bank_valid_reg  <= eg_rd_valid;
          eg_bank_set_reg    <= eg_rd_set;
          eg_bank_stripe_reg <= eg_rd_stripe;
        end
      end

      // Channel slices
      for (s = 0; s < CH_SLICES; s = s + 1) begin : g_ch
        localparam WORD_BIT = b * CH_WORD_W + s * SLICE_W;
        localparam SLICE_BIT = (s * BANKS + b) * SLICE_W;

        wire [`MGW_SETS*SLICE_W-1:0] ram_data;
        wire [SLICE_W-1:0] lane_group;
        wire [SLICE_W-1:0] out_data;

        for (i = 0; i < `MGW_SETS; i = i + 1) begin : g_set
          assign ram_data[i*SLICE_W+:SLICE_W] = ch_rdata[i*CH_STRIPE_W+WORD_BIT+:SLICE_W];
        end

        mgw_fbuf_rd_slice #(
            .WORD_W(SLICE_W)
        ) u_slice (
            .clk          (clk),
            .bank_rst_n   (bank_rst_n_reg),
            .bank_valid   (bank_valid_reg),
            .bank_set     (bank_set_reg),
            .bank_stripe  (bank_stripe_reg),
            .bank_column  (bank_column_reg),
            .ram_data     (ram_data),
            .tile_data    (ch_tiles[SLICE_BIT+:SLICE_W]),
            .lane_data    (lane_group),
            .select_data  (select_ch[SLICE_BIT+:SLICE_W]),
            .select_stripe(select_ch_stripes[(s*BANKS+b)*STRIPE_W+:STRIPE_W]),
            .rotate_data  (rotate_ch[WORD_BIT+:SLICE_W]),
            .rotate_column(rotate_ch_columns[b*CH_SLICES+s]),
            .out_data     (out_data)
        );

        // Gather tile b of the slice's lanes
        for (a = 0; a < CH_LANES; a = a + 1) begin : g_lane
          localparam LANE_CELL = (s * CH_LANES + a) * BANKS * TILE + b * TILE;

          assign lane_group[a*TILE*CH_W+:TILE*CH_W]   = ch_lanes[LANE_CELL*CH_W+:TILE*CH_W];
          assign eng_in_ch[LANE_CELL*CH_W+:TILE*CH_W] = out_data[a*TILE*CH_W+:TILE*CH_W];
        end
      end

      // State slices
      for (s = 0; s < ST_SLICES; s = s + 1) begin : g_st
        localparam WORD_BIT = b * ST_WORD_W + s * SLICE_W;
        localparam SLICE_BIT = (s * BANKS + b) * SLICE_W;

        wire [`MGW_SETS*SLICE_W-1:0] ram_data;
        wire [SLICE_W-1:0] lane_group;
        wire [SLICE_W-1:0] out_data;

        for (i = 0; i < `MGW_SETS; i = i + 1) begin : g_set
          assign ram_data[i*SLICE_W+:SLICE_W] = st_rdata[i*ST_STRIPE_W+WORD_BIT+:SLICE_W];
        end

        mgw_fbuf_rd_slice #(
            .WORD_W(SLICE_W)
        ) u_slice (
            .clk          (clk),
            .bank_rst_n   (bank_rst_n_reg),
            .bank_valid   (bank_valid_reg),
            .bank_set     (bank_set_reg),
            .bank_stripe  (bank_stripe_reg),
            .bank_column  (bank_column_reg),
            .ram_data     (ram_data),
            .tile_data    (st_tiles[SLICE_BIT+:SLICE_W]),
            .lane_data    (lane_group),
            .select_data  (select_st[SLICE_BIT+:SLICE_W]),
            .select_stripe(select_st_stripes[(s*BANKS+b)*STRIPE_W+:STRIPE_W]),
            .rotate_data  (rotate_st[WORD_BIT+:SLICE_W]),
            .rotate_column(rotate_st_columns[b*ST_SLICES+s]),
            .out_data     (out_data)
        );

        // Gather tile b of the slice's lanes
        for (a = 0; a < ST_LANES; a = a + 1) begin : g_lane
          localparam LANE_CELL = (s * ST_LANES + a) * BANKS * TILE + b * TILE;

          assign lane_group[a*TILE*ST_W+:TILE*ST_W]   = st_lanes[LANE_CELL*ST_W+:TILE*ST_W];
          assign eng_in_st[LANE_CELL*ST_W+:TILE*ST_W] = out_data[a*TILE*ST_W+:TILE*ST_W];
        end
      end

      // Egress word
      (* keep *) reg eg_ram_valid_copy_reg;
      (* keep *) reg [`MGW_SET_W-1:0] eg_ram_set_copy_reg;
      (* keep *) reg [STRIPE_W-1:0] eg_ram_stripe_copy_reg;
      (* keep *) reg eg_select_valid_copy_reg;
      (* keep *) reg [STRIPE_W-1:0] eg_select_stripe_copy_reg;

      reg [CELLS-1:0] eg_select_h_reg;
      reg [CELLS-1:0] eg_out_h_reg;
      wire [ST_WORD_W-1:0] eg_ram_st;
      wire [CELLS-1:0] eg_ram_h;
      wire [CELLS-1:0] eg_row_group;

      // Pass the controls down the bank
      always @(posedge clk) begin
        if (!bank_rst_n_reg) begin
          eg_ram_valid_copy_reg     <= 1'b0;
          eg_ram_set_copy_reg       <= {`MGW_SET_W{1'b0}};
          eg_ram_stripe_copy_reg    <= {STRIPE_W{1'b0}};
          eg_select_valid_copy_reg  <= 1'b0;
          eg_select_stripe_copy_reg <= {STRIPE_W{1'b0}};
        end else begin
          eg_ram_valid_copy_reg     <= eg_bank_valid_reg;
          eg_ram_set_copy_reg       <= eg_bank_set_reg;
          eg_ram_stripe_copy_reg    <= eg_bank_stripe_reg;
          eg_select_valid_copy_reg  <= eg_ram_valid_copy_reg;
          eg_select_stripe_copy_reg <= eg_ram_stripe_copy_reg;
        end
      end

      // Pick the decisions of the set
      assign eg_ram_st = st_rdata[eg_ram_set_copy_reg*ST_STRIPE_W+b*ST_WORD_W+:ST_WORD_W];

      for (i = 0; i < CELLS; i = i + 1) begin : g_cell
        assign eg_ram_h[i] = eg_ram_st[i*ST_W+`MGW_ST_H];
      end

      always @(posedge clk) begin
        if (eg_ram_valid_copy_reg) begin
          eg_select_h_reg <= eg_ram_h;
        end
      end

      assign eg_select_h[b*CELLS+:CELLS] = eg_select_h_reg;
      assign eg_select_stripes[b*STRIPE_W+:STRIPE_W] = eg_select_stripe_copy_reg;

      // Gather tile b of every row
      for (a = 0; a < TILE; a = a + 1) begin : g_row
        localparam ROW_CELL = a * BANKS * TILE + b * TILE;

        assign eg_row_group[a*TILE+:TILE] = eg_rows[ROW_CELL+:TILE];
        assign eg_rd_h[ROW_CELL+:TILE] = eg_out_h_reg[a*TILE+:TILE];
      end

      always @(posedge clk) begin
        if (eg_select_valid_copy_reg) begin
          eg_out_h_reg <= eg_row_group;
        end
      end
    end

    // Rotate banks into tile order, one rotator a slice
    for (s = 0; s < CH_SLICES; s = s + 1) begin : g_ch_rot
      mgw_fbuf_rot #(
          .WORD_W (SLICE_W),
          .INVERSE(0),
          .AMOUNTS(BANKS)
      ) u_rot (
          .amount  (select_ch_stripes[s*BANKS*STRIPE_W+:BANKS*STRIPE_W]),
          .data_in (select_ch[s*BANKS*SLICE_W+:BANKS*SLICE_W]),
          .data_out(ch_tiles[s*BANKS*SLICE_W+:BANKS*SLICE_W])
      );
    end

    for (s = 0; s < ST_SLICES; s = s + 1) begin : g_st_rot
      mgw_fbuf_rot #(
          .WORD_W (SLICE_W),
          .INVERSE(0),
          .AMOUNTS(BANKS)
      ) u_rot (
          .amount  (select_st_stripes[s*BANKS*STRIPE_W+:BANKS*STRIPE_W]),
          .data_in (select_st[s*BANKS*SLICE_W+:BANKS*SLICE_W]),
          .data_out(st_tiles[s*BANKS*SLICE_W+:BANKS*SLICE_W])
      );
    end
  endgenerate

  // Transpose column tiles into lanes
  mgw_fbuf_xpose #(
      .CELL_W  (CH_W),
      .TO_LANES(1),
      .COLUMNS (BANKS * CH_SLICES)
  ) u_ch_xpose (
      .column  (rotate_ch_columns),
      .data_in (rotate_ch),
      .data_out(ch_lanes)
  );

  mgw_fbuf_xpose #(
      .CELL_W  (ST_W),
      .TO_LANES(1),
      .COLUMNS (BANKS * ST_SLICES)
  ) u_st_xpose (
      .column  (rotate_st_columns),
      .data_in (rotate_st),
      .data_out(st_lanes)
  );

  // Copy the lane controls into every lane
  generate
    for (i = 0; i < `MGW_STRIPES; i = i + 1) begin : g_lane_controls
      (* keep *) reg [`MGW_LANE_W-1:0] out_lane_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          out_lane_reg <= {`MGW_LANE_W{1'b0}};
        end else begin
          out_lane_reg <= rotate_tag_reg[`MGW_TAG_LANE];
        end
      end

      assign eng_in_lane[i*`MGW_LANE_W+:`MGW_LANE_W] = out_lane_reg;
    end
  endgenerate

  assign eng_in_valid = out_valid_reg;
  assign eng_in_tag   = out_tag_reg;

  // Rotate the decisions and order them by rows
  mgw_fbuf_rot #(
      .WORD_W (CELLS),
      .INVERSE(0),
      .AMOUNTS(BANKS)
  ) u_eg_rot (
      .amount  (eg_select_stripes),
      .data_in (eg_select_h),
      .data_out(eg_tiles)
  );

  mgw_fbuf_xpose #(
      .CELL_W  (1),
      .TO_LANES(1),
      .COLUMNS (1)
  ) u_eg_xpose (
      .column  (1'b0),
      .data_in (eg_tiles),
      .data_out(eg_rows)
  );

  assign eg_rd_data_valid = eg_out_valid_reg;

endmodule
