// Frame store read networks

`include "mgw_defs.vh"

module mgw_fbuf_rd #(
    parameter HARD = 0
) (
    input                                                                 clk,
    input                                                                 rst_n,
    input                                                                 rd_valid,
    input  [                                              `MGW_TAG_W-1:0] rd_tag,
    input                                                                 eg_rd_valid,
    input  [                                              `MGW_SET_W-1:0] eg_rd_set,
    input  [                                    $clog2(`MGW_STRIPES)-1:0] eg_rd_stripe,
    input  [`MGW_SETS*`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_CH_W(HARD)-1:0] ch_rdata,
    input  [`MGW_SETS*`MGW_BANKS*`MGW_TILE*`MGW_TILE*`MGW_ST_W(HARD)-1:0] st_rdata,
    output                                                                eng_in_valid,
    output [                                              `MGW_TAG_W-1:0] eng_in_tag,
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

  // Engine request
  reg ram_valid_reg;
  reg [`MGW_TAG_W-1:0] ram_tag_reg;
  reg select_valid_reg;
  reg [`MGW_TAG_W-1:0] select_tag_reg;
  reg rotate_valid_reg;
  reg [`MGW_TAG_W-1:0] rotate_tag_reg;
  reg out_valid_reg;
  reg [`MGW_TAG_W-1:0] out_tag_reg;

  // Engine data, one word per bank
  wire [CH_STRIPE_W-1:0] select_ch;
  wire [ST_STRIPE_W-1:0] select_st;
  wire [CH_STRIPE_W-1:0] rotate_ch;
  wire [ST_STRIPE_W-1:0] rotate_st;
  wire [CH_STRIPE_W-1:0] ch_tiles;
  wire [ST_STRIPE_W-1:0] st_tiles;
  wire [CH_STRIPE_W-1:0] ch_lanes;
  wire [ST_STRIPE_W-1:0] st_lanes;
  wire [BANKS*STRIPE_W-1:0] select_ch_stripes;
  wire [BANKS*STRIPE_W-1:0] select_st_stripes;
  wire [BANKS-1:0] rotate_ch_columns;
  wire [BANKS-1:0] rotate_st_columns;

  // Egress request
  reg eg_access_valid_reg;
  reg [`MGW_SET_W-1:0] eg_access_set_reg;
  reg [STRIPE_W-1:0] eg_access_stripe_reg;
  reg eg_ram_valid_reg;
  reg [STRIPE_W-1:0] eg_ram_stripe_reg;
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
      eg_access_valid_reg  <= 1'b0;
      eg_access_set_reg    <= {`MGW_SET_W{1'b0}};
      eg_access_stripe_reg <= {STRIPE_W{1'b0}};
      eg_ram_valid_reg     <= 1'b0;
      eg_ram_stripe_reg    <= {STRIPE_W{1'b0}};
      eg_select_valid_reg  <= 1'b0;
      eg_out_valid_reg     <= 1'b0;
    end else begin
      eg_access_valid_reg  <= eg_rd_valid;
      eg_access_set_reg    <= eg_rd_set;
      eg_access_stripe_reg <= eg_rd_stripe;
      eg_ram_valid_reg     <= eg_access_valid_reg;
      eg_ram_stripe_reg    <= eg_access_stripe_reg;
      eg_select_valid_reg  <= eg_ram_valid_reg;
      eg_out_valid_reg     <= eg_select_valid_reg;
    end
  end

  // Run every stage of a bank from its own copy of the controls
  // Bank b holds RAM word b, rotated word b and tile b of the lane order. Synthesis must not
  // merge the copies, because a merged copy puts one enable or select net back across all 16
  // banks.
  genvar b;
  genvar a;
  genvar i;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      (* keep *) reg ram_ch_valid_reg;
      (* keep *) reg ram_st_valid_reg;
      (* keep *) reg [`MGW_SET_W-1:0] ram_ch_set_reg;
      (* keep *) reg [`MGW_SET_W-1:0] ram_st_set_reg;
      (* keep *) reg select_ch_valid_reg;
      (* keep *) reg select_st_valid_reg;
      (* keep *) reg [STRIPE_W-1:0] select_ch_stripe_reg;
      (* keep *) reg [STRIPE_W-1:0] select_st_stripe_reg;
      (* keep *) reg rotate_ch_valid_reg;
      (* keep *) reg rotate_st_valid_reg;
      (* keep *) reg rotate_ch_column_reg;
      (* keep *) reg rotate_st_column_reg;
      (* keep *) reg eg_ram_bank_valid_reg;
      (* keep *) reg [`MGW_SET_W-1:0] eg_ram_bank_set_reg;
      (* keep *) reg eg_select_bank_valid_reg;
      (* keep *) reg [STRIPE_W-1:0] eg_select_bank_stripe_reg;

      reg [CH_WORD_W-1:0] select_ch_reg;
      reg [ST_WORD_W-1:0] select_st_reg;
      reg [CH_WORD_W-1:0] rotate_ch_reg;
      reg [ST_WORD_W-1:0] rotate_st_reg;
      reg [CH_WORD_W-1:0] out_ch_reg;
      reg [ST_WORD_W-1:0] out_st_reg;
      reg [CELLS-1:0] eg_select_h_reg;
      reg [CELLS-1:0] eg_out_h_reg;

      wire [ST_WORD_W-1:0] eg_ram_st;
      wire [CELLS-1:0] eg_ram_h;
      wire [CH_WORD_W-1:0] ch_lane_group;
      wire [ST_WORD_W-1:0] st_lane_group;
      wire [CELLS-1:0] eg_row_group;

      // Copy the controls
      always @(posedge clk) begin
        if (!rst_n) begin
          ram_ch_valid_reg          <= 1'b0;
          ram_st_valid_reg          <= 1'b0;
          ram_ch_set_reg            <= {`MGW_SET_W{1'b0}};
          ram_st_set_reg            <= {`MGW_SET_W{1'b0}};
          select_ch_valid_reg       <= 1'b0;
          select_st_valid_reg       <= 1'b0;
          select_ch_stripe_reg      <= {STRIPE_W{1'b0}};
          select_st_stripe_reg      <= {STRIPE_W{1'b0}};
          rotate_ch_valid_reg       <= 1'b0;
          rotate_st_valid_reg       <= 1'b0;
          rotate_ch_column_reg      <= 1'b0;
          rotate_st_column_reg      <= 1'b0;
          eg_ram_bank_valid_reg     <= 1'b0;
          eg_ram_bank_set_reg       <= {`MGW_SET_W{1'b0}};
          eg_select_bank_valid_reg  <= 1'b0;
          eg_select_bank_stripe_reg <= {STRIPE_W{1'b0}};
        end else begin
          ram_ch_valid_reg          <= rd_valid;
          ram_st_valid_reg          <= rd_valid;
          ram_ch_set_reg            <= rd_tag[`MGW_TAG_SET];
          ram_st_set_reg            <= rd_tag[`MGW_TAG_SET];
          select_ch_valid_reg       <= ram_valid_reg;
          select_st_valid_reg       <= ram_valid_reg;
          select_ch_stripe_reg      <= ram_tag_reg[`MGW_TAG_STRIPE];
          select_st_stripe_reg      <= ram_tag_reg[`MGW_TAG_STRIPE];
          rotate_ch_valid_reg       <= select_valid_reg;
          rotate_st_valid_reg       <= select_valid_reg;
          rotate_ch_column_reg      <= select_tag_reg[`MGW_TAG_COL];
          rotate_st_column_reg      <= select_tag_reg[`MGW_TAG_COL];
          eg_ram_bank_valid_reg     <= eg_access_valid_reg;
          eg_ram_bank_set_reg       <= eg_access_set_reg;
          eg_select_bank_valid_reg  <= eg_ram_valid_reg;
          eg_select_bank_stripe_reg <= eg_ram_stripe_reg;
        end
      end

      // Select the set
      always @(posedge clk) begin
        if (ram_ch_valid_reg) begin
          select_ch_reg <= ch_rdata[ram_ch_set_reg*CH_STRIPE_W+b*CH_WORD_W+:CH_WORD_W];
        end
        if (ram_st_valid_reg) begin
          select_st_reg <= st_rdata[ram_st_set_reg*ST_STRIPE_W+b*ST_WORD_W+:ST_WORD_W];
        end
      end

      assign select_ch[b*CH_WORD_W+:CH_WORD_W] = select_ch_reg;
      assign select_st[b*ST_WORD_W+:ST_WORD_W] = select_st_reg;
      assign select_ch_stripes[b*STRIPE_W+:STRIPE_W] = select_ch_stripe_reg;
      assign select_st_stripes[b*STRIPE_W+:STRIPE_W] = select_st_stripe_reg;

      // Register the rotated word
      always @(posedge clk) begin
        if (select_ch_valid_reg) begin
          rotate_ch_reg <= ch_tiles[b*CH_WORD_W+:CH_WORD_W];
        end
        if (select_st_valid_reg) begin
          rotate_st_reg <= st_tiles[b*ST_WORD_W+:ST_WORD_W];
        end
      end

      assign rotate_ch[b*CH_WORD_W+:CH_WORD_W] = rotate_ch_reg;
      assign rotate_st[b*ST_WORD_W+:ST_WORD_W] = rotate_st_reg;
      assign rotate_ch_columns[b] = rotate_ch_column_reg;
      assign rotate_st_columns[b] = rotate_st_column_reg;

      // Gather tile b of every lane
      for (a = 0; a < TILE; a = a + 1) begin : g_lane
        localparam LANE_CELL = a * BANKS * TILE + b * TILE;

        assign ch_lane_group[a*TILE*CH_W+:TILE*CH_W] = ch_lanes[LANE_CELL*CH_W+:TILE*CH_W];
        assign st_lane_group[a*TILE*ST_W+:TILE*ST_W] = st_lanes[LANE_CELL*ST_W+:TILE*ST_W];
        assign eg_row_group[a*TILE+:TILE] = eg_rows[LANE_CELL+:TILE];
        assign eng_in_ch[LANE_CELL*CH_W+:TILE*CH_W] = out_ch_reg[a*TILE*CH_W+:TILE*CH_W];
        assign eng_in_st[LANE_CELL*ST_W+:TILE*ST_W] = out_st_reg[a*TILE*ST_W+:TILE*ST_W];
        assign eg_rd_h[LANE_CELL+:TILE] = eg_out_h_reg[a*TILE+:TILE];
      end

      always @(posedge clk) begin
        if (rotate_ch_valid_reg) begin
          out_ch_reg <= ch_lane_group;
        end
        if (rotate_st_valid_reg) begin
          out_st_reg <= st_lane_group;
        end
      end

      // Pick the decisions of the set
      assign eg_ram_st = st_rdata[eg_ram_bank_set_reg*ST_STRIPE_W+b*ST_WORD_W+:ST_WORD_W];

      for (i = 0; i < CELLS; i = i + 1) begin : g_cell
        assign eg_ram_h[i] = eg_ram_st[i*ST_W+`MGW_ST_H];
      end

      always @(posedge clk) begin
        if (eg_ram_bank_valid_reg) begin
          eg_select_h_reg <= eg_ram_h;
        end
      end

      assign eg_select_h[b*CELLS+:CELLS] = eg_select_h_reg;
      assign eg_select_stripes[b*STRIPE_W+:STRIPE_W] = eg_select_bank_stripe_reg;

      always @(posedge clk) begin
        if (eg_select_bank_valid_reg) begin
          eg_out_h_reg <= eg_row_group;
        end
      end
    end
  endgenerate

  // Rotate banks into tile order
  mgw_fbuf_rot #(
      .WORD_W (CH_WORD_W),
      .INVERSE(0),
      .AMOUNTS(BANKS)
  ) u_ch_rot (
      .amount  (select_ch_stripes),
      .data_in (select_ch),
      .data_out(ch_tiles)
  );

  mgw_fbuf_rot #(
      .WORD_W (ST_WORD_W),
      .INVERSE(0),
      .AMOUNTS(BANKS)
  ) u_st_rot (
      .amount  (select_st_stripes),
      .data_in (select_st),
      .data_out(st_tiles)
  );

  // Transpose column tiles into lanes
  mgw_fbuf_xpose #(
      .CELL_W  (CH_W),
      .TO_LANES(1),
      .COLUMNS (BANKS)
  ) u_ch_xpose (
      .column  (rotate_ch_columns),
      .data_in (rotate_ch),
      .data_out(ch_lanes)
  );

  mgw_fbuf_xpose #(
      .CELL_W  (ST_W),
      .TO_LANES(1),
      .COLUMNS (BANKS)
  ) u_st_xpose (
      .column  (rotate_st_columns),
      .data_in (rotate_st),
      .data_out(st_lanes)
  );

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
