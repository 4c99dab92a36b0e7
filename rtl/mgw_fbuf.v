// Frame store

`include "mgw_defs.vh"

module mgw_fbuf #(
    parameter HARD = 0
) (
    input                                            clk,
    input                                            rst_n,
    input                                            ch_wr_valid,
    input  [                         `MGW_SET_W-1:0] ch_wr_set,
    input  [                       `MGW_BANKS*4-1:0] ch_wr_stripe,
    input  [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] ch_wr_data,
    input                                            rd_next_valid,
    // Only the set, column and stripe fields address the banks.
    // verilator lint_off UNUSEDSIGNAL
    input  [                         `MGW_TAG_W-1:0] rd_next_tag,
    // verilator lint_on UNUSEDSIGNAL
    input                                            rd_valid,
    input  [                         `MGW_TAG_W-1:0] rd_tag,
    output                                           eng_in_valid,
    output [                         `MGW_TAG_W-1:0] eng_in_tag,
    output [           `MGW_STRIPES*`MGW_LANE_W-1:0] eng_in_lane,
    output [`MGW_STRIPES*`MGW_N*`MGW_CH_W(HARD)-1:0] eng_in_ch,
    output [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_in_st,
    input                                            eng_out_valid,
    // Only the set, column and stripe fields steer a write-back.
    // verilator lint_off UNUSEDSIGNAL
    input  [                         `MGW_TAG_W-1:0] eng_out_tag,
    // verilator lint_on UNUSEDSIGNAL
    input  [`MGW_STRIPES*`MGW_N*`MGW_ST_W(HARD)-1:0] eng_out_st,
    input                                            eg_rd_valid,
    input  [                         `MGW_SET_W-1:0] eg_rd_set,
    input  [                                    3:0] eg_rd_stripe,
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

  localparam STRIPE_W = $clog2(`MGW_STRIPES);
  localparam CELLS = `MGW_TILE * `MGW_TILE;
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_STRIPE_W = `MGW_BANKS * CELLS * CH_W;
  localparam ST_STRIPE_W = `MGW_BANKS * CELLS * ST_W;
  localparam RAMS = `MGW_SETS * `MGW_BANKS;

  // Stripe networks
  wire [CH_STRIPE_W-1:0] ch_write_data;
  wire st_next_valid;
  wire [`MGW_SET_W-1:0] st_next_set;
  wire st_next_column;
  wire [STRIPE_W-1:0] st_next_stripe;
  wire [ST_STRIPE_W-1:0] st_write_data;

  // RAM ports
  wire [RAMS-1:0] ch_ram_en;
  wire [RAMS-1:0] ch_ram_we;
  wire [RAMS*STRIPE_W-1:0] ch_ram_addr;
  wire [RAMS-1:0] st_ram_en;
  wire [RAMS-1:0] st_ram_we;
  wire [RAMS*STRIPE_W-1:0] st_ram_addr;
  wire [`MGW_SETS*CH_STRIPE_W-1:0] ch_rdata;
  wire [`MGW_SETS*ST_STRIPE_W-1:0] st_rdata;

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

  // Write networks
  mgw_fbuf_wr #(
      .HARD(HARD)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .ch_wr_stripe  (ch_wr_stripe),
      .ch_wr_data    (ch_wr_data),
      .eng_out_valid (eng_out_valid),
      .eng_out_set   (eng_out_tag[`MGW_TAG_SET]),
      .eng_out_column(eng_out_tag[`MGW_TAG_COL]),
      .eng_out_stripe(eng_out_tag[`MGW_TAG_STRIPE]),
      .eng_out_st    (eng_out_st),
      .ch_write_data (ch_write_data),
      .st_next_valid (st_next_valid),
      .st_next_set   (st_next_set),
      .st_next_column(st_next_column),
      .st_next_stripe(st_next_stripe),
      .st_write_data (st_write_data)
  );

  wire [`MGW_BANKS*STRIPE_W-1:0] engine_addr;
  wire [`MGW_BANKS*STRIPE_W-1:0] st_write_addr;

  // Decode the set of each user
  wire [`MGW_SETS-1:0] ch_write_hit;
  wire [`MGW_SETS-1:0] st_write_hit;
  wire [`MGW_SETS-1:0] engine_hit;
  wire [`MGW_SETS-1:0] egress_hit;

  // Skew the bank addresses
  mgw_fbuf_addr u_engine_addr (
      .stripe(rd_next_tag[`MGW_TAG_STRIPE]),
      .column(rd_next_tag[`MGW_TAG_COL]),
      .addr  (engine_addr)
  );

  mgw_fbuf_addr u_st_write_addr (
      .stripe(st_next_stripe),
      .column(st_next_column),
      .addr  (st_write_addr)
  );

  // Register the reset in every bank
  // The RAM controls of a bank leave reset a cycle after rst_n rises, so the store takes no
  // request in that cycle. They also enter reset a cycle late, so rst_n masks the requests
  // before they fan out, and a request made in the first cycle of reset never reaches a RAM.
  wire [`MGW_BANKS-1:0] bank_rst_n;
  wire ch_write_request = ch_wr_valid && rst_n;
  wire st_write_request = st_next_valid && rst_n;
  wire engine_request = rd_next_valid && rst_n;
  wire egress_request = eg_rd_valid && rst_n;

  genvar s;
  genvar b;
  generate
    for (b = 0; b < `MGW_BANKS; b = b + 1) begin : g_bank_reset
      (* keep *) reg bank_rst_n_reg;

      always @(posedge clk) begin
        bank_rst_n_reg <= rst_n;
      end

      assign bank_rst_n[b] = bank_rst_n_reg;
    end
  endgenerate

  // Register the controls of every bank
  // Protocol gives every store one user a cycle, so the set alone picks the owner of a port.
  generate
    for (s = 0; s < `MGW_SETS; s = s + 1) begin : g_set
      localparam [`MGW_SET_W-1:0] SET = s;

      assign ch_write_hit[s] = ch_write_request && (ch_wr_set == SET);
      assign st_write_hit[s] = st_write_request && (st_next_set == SET);
      assign engine_hit[s]   = engine_request && (rd_next_tag[`MGW_TAG_SET] == SET);
      assign egress_hit[s]   = egress_request && (eg_rd_set == SET);

      for (b = 0; b < `MGW_BANKS; b = b + 1) begin : g_bank
        localparam RAM = s * `MGW_BANKS + b;

        // Keep a copy of the controls in every bank
        // Synthesis must not merge the copies, because a merged copy puts one select net back
        // across the macros of all 16 banks.
        (* keep *) reg ch_en_reg;
        (* keep *) reg ch_we_reg;
        (* keep *) reg [STRIPE_W-1:0] ch_addr_reg;
        (* keep *) reg st_en_reg;
        (* keep *) reg st_we_reg;
        (* keep *) reg [STRIPE_W-1:0] st_addr_reg;

        always @(posedge clk) begin
          if (!bank_rst_n[b]) begin
            ch_en_reg <= 1'b0;
            ch_we_reg <= 1'b0;
            st_en_reg <= 1'b0;
            st_we_reg <= 1'b0;
          end else begin
            ch_en_reg <= ch_write_hit[s] || engine_hit[s];
            ch_we_reg <= ch_write_hit[s];
            st_en_reg <= st_write_hit[s] || engine_hit[s] || egress_hit[s];
            st_we_reg <= st_write_hit[s];
          end
        end

        always @(posedge clk) begin
          ch_addr_reg <= ch_write_hit[s] ? ch_wr_stripe[b*STRIPE_W+:STRIPE_W] :
              engine_addr[b*STRIPE_W+:STRIPE_W];
          st_addr_reg <= st_write_hit[s] ? st_write_addr[b*STRIPE_W+:STRIPE_W] :
              egress_hit[s] ? eg_rd_stripe : engine_addr[b*STRIPE_W+:STRIPE_W];
        end

        assign ch_ram_en[RAM] = ch_en_reg;
        assign ch_ram_we[RAM] = ch_we_reg;
        assign ch_ram_addr[RAM*STRIPE_W+:STRIPE_W] = ch_addr_reg;
        assign st_ram_en[RAM] = st_en_reg;
        assign st_ram_we[RAM] = st_we_reg;
        assign st_ram_addr[RAM*STRIPE_W+:STRIPE_W] = st_addr_reg;
      end

      // Connect the stores of the set
      mgw_fbuf_bank #(
          .HARD(HARD)
      ) u_bank (
          .clk     (clk),
          .ch_en   (ch_ram_en[s*`MGW_BANKS+:`MGW_BANKS]),
          .ch_we   (ch_ram_we[s*`MGW_BANKS+:`MGW_BANKS]),
          .ch_addr (ch_ram_addr[s*`MGW_BANKS*STRIPE_W+:`MGW_BANKS*STRIPE_W]),
          .ch_wdata(ch_write_data),
          .ch_rdata(ch_rdata[s*CH_STRIPE_W+:CH_STRIPE_W]),
          .st_en   (st_ram_en[s*`MGW_BANKS+:`MGW_BANKS]),
          .st_we   (st_ram_we[s*`MGW_BANKS+:`MGW_BANKS]),
          .st_addr (st_ram_addr[s*`MGW_BANKS*STRIPE_W+:`MGW_BANKS*STRIPE_W]),
          .st_wdata(st_write_data),
          .st_rdata(st_rdata[s*ST_STRIPE_W+:ST_STRIPE_W])
      );
    end
  endgenerate

  // Read networks
  mgw_fbuf_rd #(
      .HARD(HARD)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_next_valid   (rd_next_valid),
      .rd_next_tag     (rd_next_tag),
      .rd_valid        (rd_valid),
      .rd_tag          (rd_tag),
      .eg_rd_valid     (eg_rd_valid),
      .eg_rd_set       (eg_rd_set),
      .eg_rd_stripe    (eg_rd_stripe),
      .ch_rdata        (ch_rdata),
      .st_rdata        (st_rdata),
      .eng_in_valid    (eng_in_valid),
      .eng_in_tag      (eng_in_tag),
      .eng_in_lane     (eng_in_lane),
      .eng_in_ch       (eng_in_ch),
      .eng_in_st       (eng_in_st),
      .eg_rd_data_valid(eg_rd_data_valid),
      .eg_rd_h         (eg_rd_h)
  );

endmodule
