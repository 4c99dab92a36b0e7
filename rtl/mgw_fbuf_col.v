// Frame-store bank column

`include "mgw_defs.vh"

module mgw_fbuf_col #(
    parameter HARD = 0,
    parameter BANK = 0
) (
    input                                            clk,
    input                                            rst_n,
    input                                            rd_req_valid,
    input  [                         `MGW_SET_W-1:0] rd_req_set,
    input                                            rd_req_column,
    input  [               $clog2(`MGW_STRIPES)-1:0] rd_req_stripe,
    input                                            rd_req_stair,
    input  [                    `MGW_SC_BLOCK_W-1:0] rd_req_pair,
    input                                            rd_req_first_lo,
    input                                            rd_req_first_hi,
    input                                            wb_valid,
    input  [                         `MGW_SET_W-1:0] wb_set,
    input                                            wb_column,
    input  [               $clog2(`MGW_STRIPES)-1:0] wb_stripe,
    input                                            wb_stair,
    input  [                    `MGW_SC_BLOCK_W-1:0] wb_pair,
    input                                            wb_we_lo,
    input                                            wb_we_hi,
    input  [`MGW_TILE*`MGW_TILE*`MGW_ST_W(HARD)-1:0] wb_rows,
    input                                            ch_wr_valid,
    input  [                         `MGW_SET_W-1:0] ch_wr_set,
    input  [               $clog2(`MGW_STRIPES)-1:0] ch_wr_stripe,
    input                                            ch_wr_stair,
    input                                            ch_wr_half,
    input  [`MGW_TILE*`MGW_TILE*`MGW_CH_W(HARD)-1:0] ch_wr_word,
    input                                            eg_rd_valid,
    input  [                         `MGW_SET_W-1:0] eg_rd_set,
    input  [               $clog2(`MGW_STRIPES)-1:0] eg_rd_stripe,
    input                                            eg_rd_stair,
    input                                            eg_rd_half,
    output [`MGW_TILE*`MGW_TILE*`MGW_CH_W(HARD)-1:0] rd_ch_rows,
    output [`MGW_TILE*`MGW_TILE*`MGW_ST_W(HARD)-1:0] rd_st_rows,
    output [                `MGW_TILE*`MGW_TILE-1:0] eg_rd_h,
    output [                          `MGW_SETS-1:0] ch_ram_en,
    output [                          `MGW_SETS-1:0] st_ram_en,
    output [     `MGW_SETS*$clog2(`MGW_STRIPES)-1:0] ch_ram_addr,
    output [     `MGW_SETS*$clog2(`MGW_STRIPES)-1:0] st_ram_addr
);

  localparam STRIPE_W = $clog2(`MGW_STRIPES);
  localparam TILE = `MGW_TILE;
  localparam CELLS = TILE * TILE;
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_WORD_W = CELLS * CH_W;
  localparam ST_WORD_W = CELLS * ST_W;
  localparam [STRIPE_W-1:0] BANK_INDEX = BANK;
  localparam BANK_HALF = BANK_INDEX[STRIPE_W-1];

  // Register the reset in the column
  // The column leaves reset a cycle after rst_n rises, so it takes no request in that cycle. It
  // also enters reset a cycle late, which the extra stage to the RAM controls covers: a request
  // copied in the first cycle of a reset is cleared before it reaches them.
  (* keep *) reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // Copy the requests into the column
  // Synthesis must keep the copies of the 16 columns apart, because a merged copy puts one net
  // back across all of them.
  (* keep *) reg rd_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] rd_set_reg;
  (* keep *) reg rd_column_reg;
  (* keep *) reg [STRIPE_W-1:0] rd_stripe_reg;
  (* keep *) reg rd_stair_reg;
  (* keep *) reg [`MGW_SC_BLOCK_W-1:0] rd_pair_reg;
  (* keep *) reg rd_first_lo_reg;
  (* keep *) reg rd_first_hi_reg;
  (* keep *) reg wb_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] wb_set_reg;
  (* keep *) reg wb_column_reg;
  (* keep *) reg [STRIPE_W-1:0] wb_stripe_reg;
  (* keep *) reg wb_stair_reg;
  (* keep *) reg [`MGW_SC_BLOCK_W-1:0] wb_pair_reg;
  (* keep *) reg wb_we_lo_reg;
  (* keep *) reg wb_we_hi_reg;
  (* keep *) reg ch_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] ch_set_reg;
  (* keep *) reg [STRIPE_W-1:0] ch_stripe_reg;
  (* keep *) reg ch_stair_reg;
  (* keep *) reg ch_half_reg;
  (* keep *) reg eg_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] eg_set_reg;
  (* keep *) reg [STRIPE_W-1:0] eg_stripe_reg;
  (* keep *) reg eg_stair_reg;
  (* keep *) reg eg_half_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      rd_valid_reg <= 1'b0;
      wb_valid_reg <= 1'b0;
      ch_valid_reg <= 1'b0;
      eg_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_req_valid;
      wb_valid_reg <= wb_valid;
      ch_valid_reg <= ch_wr_valid;
      eg_valid_reg <= eg_rd_valid;
    end
  end

  always @(posedge clk) begin
    rd_set_reg      <= rd_req_set;
    rd_column_reg   <= rd_req_column;
    rd_stripe_reg   <= rd_req_stripe;
    rd_stair_reg    <= rd_req_stair;
    rd_pair_reg     <= rd_req_pair;
    rd_first_lo_reg <= rd_req_first_lo;
    rd_first_hi_reg <= rd_req_first_hi;
    wb_set_reg      <= wb_set;
    wb_column_reg   <= wb_column;
    wb_stripe_reg   <= wb_stripe;
    wb_stair_reg    <= wb_stair;
    wb_pair_reg     <= wb_pair;
    wb_we_lo_reg    <= wb_we_lo;
    wb_we_hi_reg    <= wb_we_hi;
    ch_set_reg      <= ch_wr_set;
    ch_stripe_reg   <= ch_wr_stripe;
    ch_stair_reg    <= ch_wr_stair;
    ch_half_reg     <= ch_wr_half;
    eg_set_reg      <= eg_rd_set;
    eg_stripe_reg   <= eg_rd_stripe;
    eg_stair_reg    <= eg_rd_stair;
    eg_half_reg     <= eg_rd_half;
  end

  // Skew the engine addresses and pick each one's set
  wire [STRIPE_W-1:0] rd_addr;
  wire [`MGW_SET_W-1:0] rd_bank_set;
  wire rd_transpose;
  wire rd_high;
  wire [STRIPE_W-1:0] wb_addr;
  wire [`MGW_SET_W-1:0] wb_bank_set;
  wire wb_transpose;
  wire wb_high;

  mgw_fbuf_addr #(
      .BANK(BANK)
  ) u_rd_addr (
      .stair    (rd_stair_reg),
      .set      (rd_set_reg),
      .column   (rd_column_reg),
      .stripe   (rd_stripe_reg),
      .pair     (rd_pair_reg),
      .addr     (rd_addr),
      .bank_set (rd_bank_set),
      .transpose(rd_transpose),
      .high     (rd_high)
  );

  mgw_fbuf_addr #(
      .BANK(BANK)
  ) u_wb_addr (
      .stair    (wb_stair_reg),
      .set      (wb_set_reg),
      .column   (wb_column_reg),
      .stripe   (wb_stripe_reg),
      .pair     (wb_pair_reg),
      .addr     (wb_addr),
      .bank_set (wb_bank_set),
      .transpose(wb_transpose),
      .high     (wb_high)
  );

  // Gate the staircase users by bank half
  // A first decode leaves the state store of its half alone, because the egress copy of the
  // block sharing that group may hold it in the same cycle.
  wire rd_state = !rd_stair_reg || !(rd_high ? rd_first_hi_reg : rd_first_lo_reg);
  wire wb_write = !wb_stair_reg || (wb_high ? wb_we_hi_reg : wb_we_lo_reg);
  wire ch_here = !ch_stair_reg || (ch_half_reg == BANK_HALF);
  wire eg_here = !eg_stair_reg || (eg_half_reg == BANK_HALF);

  // Orient the write-back tile
  // Row a of the crossing is row a of a row stripe's tile and column a of a column stripe's.
  wire [ST_WORD_W-1:0] wb_tile;

  genvar a;
  genvar j;
  generate
    for (a = 0; a < TILE; a = a + 1) begin : g_wb_row
      for (j = 0; j < TILE; j = j + 1) begin : g_wb_cell
        assign wb_tile[(a*TILE+j)*ST_W+:ST_W] = wb_transpose ?
            wb_rows[(j*TILE+a)*ST_W+:ST_W] : wb_rows[(a*TILE+j)*ST_W+:ST_W];
      end
    end
  endgenerate

  // Register the write words
  // Both load every cycle, because a RAM takes them only with its write enable. Synthesis must
  // keep bits that the senders always make equal apart, because one merged register would drive
  // the data pins of all four sets and of other columns.
  (* keep *)reg [CH_WORD_W-1:0] ch_word_reg;
  (* keep *)reg [ST_WORD_W-1:0] st_word_reg;

  always @(posedge clk) begin
    ch_word_reg <= ch_wr_word;
    st_word_reg <= wb_tile;
  end

  // Register the RAM controls of each set
  // Every store has at most one user a cycle, so the set alone picks the owner of a port.
  wire [`MGW_SETS*CH_WORD_W-1:0] ch_rdata;
  wire [`MGW_SETS*ST_WORD_W-1:0] st_rdata;

  genvar s;
  generate
    for (s = 0; s < `MGW_SETS; s = s + 1) begin : g_set
      localparam [`MGW_SET_W-1:0] SET = s;

      wire ch_write_hit = ch_valid_reg && ch_here && (ch_set_reg == SET);
      wire st_write_hit = wb_valid_reg && wb_write && (wb_bank_set == SET);
      wire engine_hit = rd_valid_reg && (rd_bank_set == SET);
      wire egress_hit = eg_valid_reg && eg_here && (eg_set_reg == SET);

      (* keep *) reg ch_en_reg;
      (* keep *) reg ch_we_reg;
      (* keep *) reg [STRIPE_W-1:0] ch_addr_reg;
      (* keep *) reg st_en_reg;
      (* keep *) reg st_we_reg;
      (* keep *) reg [STRIPE_W-1:0] st_addr_reg;

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          ch_en_reg <= 1'b0;
          ch_we_reg <= 1'b0;
          st_en_reg <= 1'b0;
          st_we_reg <= 1'b0;
        end else begin
          ch_en_reg <= ch_write_hit || engine_hit;
          ch_we_reg <= ch_write_hit;
          st_en_reg <= st_write_hit || (engine_hit && rd_state) || egress_hit;
          st_we_reg <= st_write_hit;
        end
      end

      always @(posedge clk) begin
        ch_addr_reg <= ch_write_hit ? ch_stripe_reg : rd_addr;
        st_addr_reg <= st_write_hit ? wb_addr : egress_hit ? eg_stripe_reg : rd_addr;
      end

      assign ch_ram_en[s] = ch_en_reg;
      assign st_ram_en[s] = st_en_reg;
      assign ch_ram_addr[s*STRIPE_W+:STRIPE_W] = ch_addr_reg;
      assign st_ram_addr[s*STRIPE_W+:STRIPE_W] = st_addr_reg;

      // Channel and state arrays
      mgw_ram_sp #(
          .DEPTH(`MGW_STRIPES),
          .WIDTH(CH_WORD_W)
      ) u_ch_ram (
          .clk  (clk),
          .en   (ch_en_reg),
          .we   (ch_we_reg),
          .addr (ch_addr_reg),
          .wdata(ch_word_reg),
          .rdata(ch_rdata[s*CH_WORD_W+:CH_WORD_W])
      );

      mgw_ram_sp #(
          .DEPTH(`MGW_STRIPES),
          .WIDTH(ST_WORD_W)
      ) u_st_ram (
          .clk  (clk),
          .en   (st_en_reg),
          .we   (st_we_reg),
          .addr (st_addr_reg),
          .wdata(st_word_reg),
          .rdata(st_rdata[s*ST_WORD_W+:ST_WORD_W])
      );
    end
  endgenerate

  // Follow the reads to their data
  (* keep *) reg access_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] access_set_reg;
  (* keep *) reg access_transpose_reg;
  (* keep *) reg data_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] data_set_reg;
  (* keep *) reg data_transpose_reg;
  (* keep *) reg eg_access_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] eg_access_set_reg;
  (* keep *) reg eg_data_valid_reg;
  (* keep *) reg [`MGW_SET_W-1:0] eg_data_set_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      access_valid_reg    <= 1'b0;
      data_valid_reg      <= 1'b0;
      eg_access_valid_reg <= 1'b0;
      eg_data_valid_reg   <= 1'b0;
    end else begin
      access_valid_reg    <= rd_valid_reg;
      data_valid_reg      <= access_valid_reg;
      eg_access_valid_reg <= eg_valid_reg;
      eg_data_valid_reg   <= eg_access_valid_reg;
    end
  end

  always @(posedge clk) begin
    access_set_reg       <= rd_bank_set;
    access_transpose_reg <= rd_transpose;
    data_set_reg         <= access_set_reg;
    data_transpose_reg   <= access_transpose_reg;
    eg_access_set_reg    <= eg_set_reg;
    eg_data_set_reg      <= eg_access_set_reg;
  end

  // Select the set and orient the tile
  // Row a of the oriented tile goes to lane a, so a column stripe takes column a of the tile.
  wire [CH_WORD_W-1:0] ch_tile = ch_rdata[data_set_reg*CH_WORD_W+:CH_WORD_W];
  wire [ST_WORD_W-1:0] st_tile = st_rdata[data_set_reg*ST_WORD_W+:ST_WORD_W];
  wire [ST_WORD_W-1:0] eg_tile = st_rdata[eg_data_set_reg*ST_WORD_W+:ST_WORD_W];
  wire [CH_WORD_W-1:0] ch_rows;
  wire [ST_WORD_W-1:0] st_rows;
  wire [CELLS-1:0] eg_h;

  generate
    for (a = 0; a < TILE; a = a + 1) begin : g_rd_row
      for (j = 0; j < TILE; j = j + 1) begin : g_rd_cell
        localparam ROW_CELL = a * TILE + j;
        localparam COLUMN_CELL = j * TILE + a;

        assign ch_rows[ROW_CELL*CH_W+:CH_W] = data_transpose_reg ?
            ch_tile[COLUMN_CELL*CH_W+:CH_W] : ch_tile[ROW_CELL*CH_W+:CH_W];
        assign st_rows[ROW_CELL*ST_W+:ST_W] = data_transpose_reg ?
            st_tile[COLUMN_CELL*ST_W+:ST_W] : st_tile[ROW_CELL*ST_W+:ST_W];
        assign eg_h[ROW_CELL] = eg_tile[ROW_CELL*ST_W+`MGW_ST_H];
      end
    end
  endgenerate

  // Register the outputs
  reg [CH_WORD_W-1:0] rd_ch_rows_reg;
  reg [ST_WORD_W-1:0] rd_st_rows_reg;
  reg [CELLS-1:0] eg_rd_h_reg;

  always @(posedge clk) begin
    if (data_valid_reg) begin
      rd_ch_rows_reg <= ch_rows;
      rd_st_rows_reg <= st_rows;
    end
    if (eg_data_valid_reg) begin
      eg_rd_h_reg <= eg_h;
    end
  end

  assign rd_ch_rows = rd_ch_rows_reg;
  assign rd_st_rows = rd_st_rows_reg;
  assign eg_rd_h    = eg_rd_h_reg;

endmodule
