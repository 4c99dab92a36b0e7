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
  localparam CELLS = `MGW_TILE * `MGW_TILE;
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_STRIPE_W = `MGW_BANKS * CELLS * CH_W;
  localparam ST_STRIPE_W = `MGW_BANKS * CELLS * ST_W;
  localparam H_STRIPE_W = `MGW_BANKS * CELLS;

  // Engine pipeline
  reg ram_valid_reg;
  reg [`MGW_TAG_W-1:0] ram_tag_reg;
  reg select_valid_reg;
  reg [`MGW_TAG_W-1:0] select_tag_reg;
  reg [CH_STRIPE_W-1:0] select_ch_reg;
  reg [ST_STRIPE_W-1:0] select_st_reg;
  reg rotate_valid_reg;
  reg [`MGW_TAG_W-1:0] rotate_tag_reg;
  reg [CH_STRIPE_W-1:0] rotate_ch_reg;
  reg [ST_STRIPE_W-1:0] rotate_st_reg;
  reg out_valid_reg;
  reg [`MGW_TAG_W-1:0] out_tag_reg;
  reg [CH_STRIPE_W-1:0] out_ch_reg;
  reg [ST_STRIPE_W-1:0] out_st_reg;

  wire [`MGW_SET_W-1:0] ram_set = ram_tag_reg[`MGW_TAG_SET];
  wire [STRIPE_W-1:0] select_stripe = select_tag_reg[`MGW_TAG_STRIPE];
  wire rotate_column = rotate_tag_reg[`MGW_TAG_COL];
  wire [CH_STRIPE_W-1:0] ch_tiles;
  wire [ST_STRIPE_W-1:0] st_tiles;
  wire [CH_STRIPE_W-1:0] ch_lanes;
  wire [ST_STRIPE_W-1:0] st_lanes;

  // Egress pipeline
  reg eg_access_valid_reg;
  reg [`MGW_SET_W-1:0] eg_access_set_reg;
  reg [STRIPE_W-1:0] eg_access_stripe_reg;
  reg eg_ram_valid_reg;
  reg [`MGW_SET_W-1:0] eg_ram_set_reg;
  reg [STRIPE_W-1:0] eg_ram_stripe_reg;
  reg eg_select_valid_reg;
  reg [STRIPE_W-1:0] eg_select_stripe_reg;
  reg [H_STRIPE_W-1:0] eg_select_h_reg;
  reg eg_out_valid_reg;
  reg [H_STRIPE_W-1:0] eg_out_h_reg;

  wire [ST_STRIPE_W-1:0] eg_ram_st;
  wire [H_STRIPE_W-1:0] eg_ram_h;
  wire [H_STRIPE_W-1:0] eg_tiles;
  wire [H_STRIPE_W-1:0] eg_rows;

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

  // Select the set
  always @(posedge clk) begin
    if (ram_valid_reg) begin
      select_ch_reg <= ch_rdata[ram_set*CH_STRIPE_W+:CH_STRIPE_W];
      select_st_reg <= st_rdata[ram_set*ST_STRIPE_W+:ST_STRIPE_W];
    end
  end

  // Rotate banks into tile order
  mgw_fbuf_rot #(
      .WORD_W (CELLS * CH_W),
      .INVERSE(0)
  ) u_ch_rot (
      .amount  (select_stripe),
      .data_in (select_ch_reg),
      .data_out(ch_tiles)
  );

  mgw_fbuf_rot #(
      .WORD_W (CELLS * ST_W),
      .INVERSE(0)
  ) u_st_rot (
      .amount  (select_stripe),
      .data_in (select_st_reg),
      .data_out(st_tiles)
  );

  always @(posedge clk) begin
    if (select_valid_reg) begin
      rotate_ch_reg <= ch_tiles;
      rotate_st_reg <= st_tiles;
    end
  end

  // Transpose column tiles into lanes
  mgw_fbuf_xpose #(
      .CELL_W  (CH_W),
      .TO_LANES(1)
  ) u_ch_xpose (
      .column  (rotate_column),
      .data_in (rotate_ch_reg),
      .data_out(ch_lanes)
  );

  mgw_fbuf_xpose #(
      .CELL_W  (ST_W),
      .TO_LANES(1)
  ) u_st_xpose (
      .column  (rotate_column),
      .data_in (rotate_st_reg),
      .data_out(st_lanes)
  );

  always @(posedge clk) begin
    if (rotate_valid_reg) begin
      out_ch_reg <= ch_lanes;
      out_st_reg <= st_lanes;
    end
  end

  assign eng_in_valid = out_valid_reg;
  assign eng_in_tag   = out_tag_reg;
  assign eng_in_ch    = out_ch_reg;
  assign eng_in_st    = out_st_reg;

  // Track the egress request
  // A request reaches the RAM one cycle after it is made, because the RAM controls are registered.
  always @(posedge clk) begin
    if (!rst_n) begin
      eg_access_valid_reg  <= 1'b0;
      eg_access_set_reg    <= {`MGW_SET_W{1'b0}};
      eg_access_stripe_reg <= {STRIPE_W{1'b0}};
      eg_ram_valid_reg     <= 1'b0;
      eg_ram_set_reg       <= {`MGW_SET_W{1'b0}};
      eg_ram_stripe_reg    <= {STRIPE_W{1'b0}};
      eg_select_valid_reg  <= 1'b0;
      eg_select_stripe_reg <= {STRIPE_W{1'b0}};
      eg_out_valid_reg     <= 1'b0;
    end else begin
      eg_access_valid_reg  <= eg_rd_valid;
      eg_access_set_reg    <= eg_rd_set;
      eg_access_stripe_reg <= eg_rd_stripe;
      eg_ram_valid_reg     <= eg_access_valid_reg;
      eg_ram_set_reg       <= eg_access_set_reg;
      eg_ram_stripe_reg    <= eg_access_stripe_reg;
      eg_select_valid_reg  <= eg_ram_valid_reg;
      eg_select_stripe_reg <= eg_ram_stripe_reg;
      eg_out_valid_reg     <= eg_select_valid_reg;
    end
  end

  // Pick the decisions of the set
  assign eg_ram_st = st_rdata[eg_ram_set_reg*ST_STRIPE_W+:ST_STRIPE_W];

  genvar i;
  generate
    for (i = 0; i < H_STRIPE_W; i = i + 1) begin : g_cell
      assign eg_ram_h[i] = eg_ram_st[i*ST_W+`MGW_ST_H];
    end
  endgenerate

  always @(posedge clk) begin
    if (eg_ram_valid_reg) begin
      eg_select_h_reg <= eg_ram_h;
    end
  end

  // Rotate and order by rows
  mgw_fbuf_rot #(
      .WORD_W (CELLS),
      .INVERSE(0)
  ) u_eg_rot (
      .amount  (eg_select_stripe_reg),
      .data_in (eg_select_h_reg),
      .data_out(eg_tiles)
  );

  mgw_fbuf_xpose #(
      .CELL_W  (1),
      .TO_LANES(1)
  ) u_eg_xpose (
      .column  (1'b0),
      .data_in (eg_tiles),
      .data_out(eg_rows)
  );

  always @(posedge clk) begin
    if (eg_select_valid_reg) begin
      eg_out_h_reg <= eg_rows;
    end
  end

  assign eg_rd_data_valid = eg_out_valid_reg;
  assign eg_rd_h          = eg_out_h_reg;

endmodule
