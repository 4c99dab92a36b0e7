// Frame store

`include "mgw_defs.vh"

module mgw_fbuf #(
    parameter HARD = 0
) (
    input                                            clk,
    input                                            rst_n,
    input                                            ch_wr_valid,
    input  [                         `MGW_SET_W-1:0] ch_wr_set,
    input  [               $clog2(`MGW_STRIPES)-1:0] ch_wr_stripe,
    input                                            ch_wr_stair,
    input                                            ch_wr_half,
    input  [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_wr_data,
    input                                            rd_req_valid,
    input  [                         `MGW_TAG_W-1:0] rd_req_tag,
    output                                           eng_in_valid,
    output [                         `MGW_TAG_W-1:0] eng_in_tag,
    output [           `MGW_STRIPES*`MGW_LANE_W-1:0] eng_in_lane,
    output [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] eng_in_ch,
    output [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_in_st,
    input                                            eng_out_valid,
    // Only the fields that place a stripe steer a write-back, and only the stripe, mode and
    // pair parity of the early tag.
    // verilator lint_off UNUSEDSIGNAL
    input  [                         `MGW_TAG_W-1:0] eng_out_tag,
    input  [                         `MGW_TAG_W-1:0] eng_out_tag_early,
    // verilator lint_on UNUSEDSIGNAL
    input  [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_out_st,
    input                                            eg_rd_valid,
    input  [                         `MGW_SET_W-1:0] eg_rd_set,
    input  [               $clog2(`MGW_STRIPES)-1:0] eg_rd_stripe,
    input                                            eg_rd_stair,
    input                                            eg_rd_half,
    output                                           eg_rd_data_valid,
    output [                `MGW_STRIPES*`MGW_N-1:0] eg_rd_h,
    input                                            fill_start,
    input                                            fill_abort,
    output [                         `MGW_SET_W-1:0] fill_set,
    output                                           fill_free,
    input                                            dec_start,
    input  [                         `MGW_SET_W-1:0] dec_start_set,
    input                                            dec_drop,
    input  [                         `MGW_SET_W-1:0] dec_drop_set,
    output [                          `MGW_SETS-1:0] st_busy,
    input                                            eg_launch,
    input  [                         `MGW_SET_W-1:0] eg_launch_set,
    input                                            eg_drain,
    input  [                         `MGW_SET_W-1:0] eg_drain_set
);

  localparam BANKS = `MGW_BANKS;
  localparam LANES = `MGW_STRIPES;
  localparam TILE = `MGW_TILE;
  localparam CELLS = TILE * TILE;
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_LANE_W = `MGW_N * CH_W;
  localparam ST_LANE_W = `MGW_N * ST_W;
  localparam CH_ROW_W = TILE * CH_W;
  localparam ST_ROW_W = TILE * ST_W;
  localparam TAG_STAGES = `MGW_FB_REQ_LEAD + `MGW_FB_RD_LAT;
  localparam LANE_STAGE = `MGW_FB_REQ_LEAD + 1;
  localparam EG_STAGES = `MGW_EG_RD_LAT;
  localparam STRIPE_W = $clog2(`MGW_STRIPES);

  // Set allocator
  mgw_alloc u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_start   (fill_start),
      .fill_abort   (fill_abort),
      .fill_set     (fill_set),
      .fill_free    (fill_free),
      .dec_start    (dec_start),
      .dec_start_set(dec_start_set),
      .dec_drop     (dec_drop),
      .dec_drop_set (dec_drop_set),
      .eg_launch    (eg_launch),
      .eg_launch_set(eg_launch_set),
      .eg_drain     (eg_drain),
      .eg_drain_set (eg_drain_set),
      .st_busy      (st_busy)
  );

  // Carry the engine tag and the egress valid
  // These registers leave reset a cycle after rst_n rises, as the bank columns do, so a request
  // the columns drop is dropped here too.
  reg rst_n_reg;
  reg [TAG_STAGES:1] tag_valid_reg;
  reg [`MGW_TAG_W-1:0] tag_reg[1:TAG_STAGES];
  reg [EG_STAGES:1] eg_valid_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n || !rst_n_reg) begin
      tag_valid_reg <= {TAG_STAGES{1'b0}};
      eg_valid_reg  <= {EG_STAGES{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[TAG_STAGES-1:1], rd_req_valid};
      eg_valid_reg  <= {eg_valid_reg[EG_STAGES-1:1], eg_rd_valid};
    end
  end

  always @(posedge clk) begin : p_tag
    integer stage;
    tag_reg[1] <= rd_req_tag;
    for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign eng_in_valid     = tag_valid_reg[TAG_STAGES];
  assign eng_in_tag       = tag_reg[TAG_STAGES];
  assign eg_rd_data_valid = eg_valid_reg[EG_STAGES];

  // Crossing between bank columns and lane ends
  // Row a of bank column b's tile is word b of lane a, in both directions.
  wire [BANKS*CELLS*CH_W-1:0] column_ch;
  wire [BANKS*CELLS*ST_W-1:0] column_st;
  wire [BANKS*CELLS*ST_W-1:0] column_wb;
  wire [BANKS*CELLS*CH_W-1:0] column_ingress;
  wire [BANKS*CELLS-1:0] column_h;
  wire [LANES*CH_LANE_W-1:0] lane_ch;
  wire [LANES*ST_LANE_W-1:0] lane_st;
  wire [LANES*ST_LANE_W-1:0] lane_wb;

  // RAM enables, bit s*16 + b for set s in bank column b, and addresses likewise
  // Only the checkers read them.
  // verilator lint_off UNUSEDSIGNAL
  wire [`MGW_SETS*BANKS-1:0] ch_ram_en;
  wire [`MGW_SETS*BANKS-1:0] st_ram_en;
  wire [`MGW_SETS*BANKS*STRIPE_W-1:0] ch_ram_addr;
  wire [`MGW_SETS*BANKS*STRIPE_W-1:0] st_ram_addr;
  // verilator lint_on UNUSEDSIGNAL

  genvar a;
  genvar b;
  genvar s;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_cross
      for (a = 0; a < TILE; a = a + 1) begin : g_row
        localparam CELL = b * CELLS + a * TILE;
        localparam WORD = a * LANES * TILE + b * TILE;
        localparam BANK_ORDER = (a * BANKS + b) * TILE;

        assign lane_ch[WORD*CH_W+:CH_ROW_W] = column_ch[CELL*CH_W+:CH_ROW_W];
        assign lane_st[WORD*ST_W+:ST_ROW_W] = column_st[CELL*ST_W+:ST_ROW_W];
        assign column_wb[CELL*ST_W+:ST_ROW_W] = lane_wb[WORD*ST_W+:ST_ROW_W];
        assign column_ingress[CELL*CH_W+:CH_ROW_W] = ch_wr_data[BANK_ORDER*CH_W+:CH_ROW_W];
        assign eg_rd_h[BANK_ORDER+:TILE] = column_h[CELL+:TILE];
      end
    end

    // Bank columns
    for (b = 0; b < BANKS; b = b + 1) begin : g_column
      wire [`MGW_SETS-1:0] column_ch_en;
      wire [`MGW_SETS-1:0] column_st_en;
      wire [`MGW_SETS*STRIPE_W-1:0] column_ch_addr;
      wire [`MGW_SETS*STRIPE_W-1:0] column_st_addr;

      mgw_fbuf_col #(
          .HARD(HARD),
          .BANK(b)
      ) u_column (
          .clk            (clk),
          .rst_n          (rst_n),
          .rd_req_valid   (rd_req_valid),
          .rd_req_set     (rd_req_tag[`MGW_TAG_SET]),
          .rd_req_column  (rd_req_tag[`MGW_TAG_COL]),
          .rd_req_stripe  (rd_req_tag[`MGW_TAG_STRIPE]),
          .rd_req_stair   (rd_req_tag[`MGW_TAG_STAIR]),
          .rd_req_pair    (rd_req_tag[`MGW_TAG_PAIR]),
          .rd_req_first_lo(rd_req_tag[`MGW_TAG_FIRST_LO]),
          .rd_req_first_hi(rd_req_tag[`MGW_TAG_FIRST_HI]),
          .wb_valid       (eng_out_valid),
          .wb_set         (eng_out_tag[`MGW_TAG_SET]),
          .wb_column      (eng_out_tag[`MGW_TAG_COL]),
          .wb_stripe      (eng_out_tag[`MGW_TAG_STRIPE]),
          .wb_stair       (eng_out_tag[`MGW_TAG_STAIR]),
          .wb_pair        (eng_out_tag[`MGW_TAG_PAIR]),
          .wb_we_lo       (eng_out_tag[`MGW_TAG_WE_LO]),
          .wb_we_hi       (eng_out_tag[`MGW_TAG_WE_HI]),
          .wb_rows        (column_wb[b*CELLS*ST_W+:CELLS*ST_W]),
          .ch_wr_valid    (ch_wr_valid),
          .ch_wr_set      (ch_wr_set),
          .ch_wr_stripe   (ch_wr_stripe),
          .ch_wr_stair    (ch_wr_stair),
          .ch_wr_half     (ch_wr_half),
          .ch_wr_word     (column_ingress[b*CELLS*CH_W+:CELLS*CH_W]),
          .eg_rd_valid    (eg_rd_valid),
          .eg_rd_set      (eg_rd_set),
          .eg_rd_stripe   (eg_rd_stripe),
          .eg_rd_stair    (eg_rd_stair),
          .eg_rd_half     (eg_rd_half),
          .rd_ch_rows     (column_ch[b*CELLS*CH_W+:CELLS*CH_W]),
          .rd_st_rows     (column_st[b*CELLS*ST_W+:CELLS*ST_W]),
          .eg_rd_h        (column_h[b*CELLS+:CELLS]),
          .ch_ram_en      (column_ch_en),
          .st_ram_en      (column_st_en),
          .ch_ram_addr    (column_ch_addr),
          .st_ram_addr    (column_st_addr)
      );

      for (s = 0; s < `MGW_SETS; s = s + 1) begin : g_set
        assign ch_ram_en[s*BANKS+b] = column_ch_en[s];
        assign st_ram_en[s*BANKS+b] = column_st_en[s];
        assign ch_ram_addr[(s*BANKS+b)*STRIPE_W+:STRIPE_W] = column_ch_addr[s*STRIPE_W+:STRIPE_W];
        assign st_ram_addr[(s*BANKS+b)*STRIPE_W+:STRIPE_W] = column_st_addr[s*STRIPE_W+:STRIPE_W];
      end
    end

    // Lane ends
    // Only the pair parity reaches them.
    // verilator lint_off UNUSEDSIGNAL
    wire [`MGW_SC_BLOCK_W-1:0] read_pair = tag_reg[LANE_STAGE][`MGW_TAG_PAIR];
    wire [`MGW_SC_BLOCK_W-1:0] early_pair = eng_out_tag_early[`MGW_TAG_PAIR];
    // verilator lint_on UNUSEDSIGNAL

    for (a = 0; a < LANES; a = a + 1) begin : g_lane
      mgw_fbuf_lane #(
          .HARD(HARD)
      ) u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .rd_valid   (tag_valid_reg[LANE_STAGE]),
          .rd_stripe  (tag_reg[LANE_STAGE][`MGW_TAG_STRIPE]),
          .rd_stair   (tag_reg[LANE_STAGE][`MGW_TAG_STAIR]),
          .rd_odd     (read_pair[0]),
          .rd_lane    (tag_reg[LANE_STAGE][`MGW_TAG_LANE]),
          .rd_ch_words(lane_ch[a*CH_LANE_W+:CH_LANE_W]),
          .rd_st_words(lane_st[a*ST_LANE_W+:ST_LANE_W]),
          .wb_stripe  (eng_out_tag_early[`MGW_TAG_STRIPE]),
          .wb_stair   (eng_out_tag_early[`MGW_TAG_STAIR]),
          .wb_odd     (early_pair[0]),
          .wb_st      (eng_out_st[a*ST_LANE_W+:ST_LANE_W]),
          .eng_in_ch  (eng_in_ch[a*CH_LANE_W+:CH_LANE_W]),
          .eng_in_st  (eng_in_st[a*ST_LANE_W+:ST_LANE_W]),
          .eng_in_lane(eng_in_lane[a*`MGW_LANE_W+:`MGW_LANE_W]),
          .wb_words   (lane_wb[a*ST_LANE_W+:ST_LANE_W])
      );
    end
  endgenerate

endmodule
