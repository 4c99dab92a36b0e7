// Frame-store lane end

`include "mgw_defs.vh"

module mgw_fbuf_lane #(
    parameter HARD = 0
) (
    input                                             clk,
    input                                             rst_n,
    input                                             rd_valid,
    input  [                $clog2(`MGW_STRIPES)-1:0] rd_stripe,
    input                                             rd_stair,
    input                                             rd_odd,
    input  [                         `MGW_LANE_W-1:0] rd_lane,
    input  [`MGW_BANKS*`MGW_TILE*`MGW_CH_W(HARD)-1:0] rd_ch_words,
    input  [`MGW_BANKS*`MGW_TILE*`MGW_ST_W(HARD)-1:0] rd_st_words,
    input  [                $clog2(`MGW_STRIPES)-1:0] wb_stripe,
    input                                             wb_stair,
    input                                             wb_odd,
    input  [              `MGW_N*`MGW_ST_W(HARD)-1:0] wb_st,
    output [              `MGW_N*`MGW_CH_W(HARD)-1:0] eng_in_ch,
    output [              `MGW_N*`MGW_ST_W(HARD)-1:0] eng_in_st,
    output [                         `MGW_LANE_W-1:0] eng_in_lane,
    output [`MGW_BANKS*`MGW_TILE*`MGW_ST_W(HARD)-1:0] wb_words
);

  localparam STRIPE_W = $clog2(`MGW_STRIPES);
  localparam CH_W = `MGW_CH_W(HARD);
  localparam ST_W = `MGW_ST_W(HARD);
  localparam CH_LANE_W = `MGW_N * CH_W;
  localparam ST_LANE_W = `MGW_N * ST_W;
  localparam CH_WORD_W = `MGW_TILE * CH_W;
  localparam ST_WORD_W = `MGW_TILE * ST_W;
  localparam WORDS = `MGW_BANKS;

  // Register the reset in the lane end
  // rst_n then ends at one register in each lane end, so its tree across the store has the whole
  // cycle, as in the bank columns. The lane end leaves reset a cycle after rst_n rises,
  // while rd_valid is still held low. It also enters reset a cycle late, so a read under way may
  // still load the data registers, which the store's eng_in_valid no longer marks valid.
  (* keep *) reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // Copy the read controls into the lane end
  // Synthesis must keep the copies of the 16 lane ends apart, because a merged copy puts one
  // select net back across all of them.
  (* keep *) reg in_valid_reg;
  (* keep *) reg [STRIPE_W-1:0] in_stripe_reg;
  (* keep *) reg in_stair_reg;
  (* keep *) reg in_odd_reg;
  (* keep *) reg [`MGW_LANE_W-1:0] in_lane_reg;
  (* keep *) reg rotate_valid_reg;
  (* keep *) reg [STRIPE_W-2:0] rotate_amount_reg;
  (* keep *) reg [`MGW_BANKS-1:0] rotate_level8_reg;
  (* keep *) reg [`MGW_LANE_W-1:0] rotate_lane_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      in_valid_reg     <= 1'b0;
      rotate_valid_reg <= 1'b0;
    end else begin
      in_valid_reg     <= rd_valid;
      rotate_valid_reg <= in_valid_reg;
    end
  end

  // Find the half swaps of the read and the write-back
  wire [WORDS-1:0] read_level8;
  wire [WORDS-1:0] write_level8;

  mgw_fbuf_level8 #(
      .INVERSE(0)
  ) u_read_level8 (
      .stair (in_stair_reg),
      .odd   (in_odd_reg),
      .stripe(in_stripe_reg),
      .level8(read_level8)
  );

  mgw_fbuf_level8 #(
      .INVERSE(1)
  ) u_write_level8 (
      .stair (wb_stair),
      .odd   (wb_odd),
      .stripe(wb_stripe),
      .level8(write_level8)
  );

  // Pass the stripe and lane controls down
  always @(posedge clk) begin
    in_stripe_reg     <= rd_stripe;
    in_stair_reg      <= rd_stair;
    in_odd_reg        <= rd_odd;
    in_lane_reg       <= rd_lane;
    rotate_amount_reg <= in_stripe_reg[STRIPE_W-2:0];
    rotate_level8_reg <= read_level8;
    rotate_lane_reg   <= in_lane_reg;
  end

  // Register the crossing
  reg [CH_LANE_W-1:0] in_ch_reg;
  reg [ST_LANE_W-1:0] in_st_reg;

  always @(posedge clk) begin
    if (in_valid_reg) begin
      in_ch_reg <= rd_ch_words;
      in_st_reg <= rd_st_words;
    end
  end

  // Rotate the bank words into codeword order
  wire [CH_LANE_W-1:0] rotated_ch;
  wire [ST_LANE_W-1:0] rotated_st;

  mgw_fbuf_rot #(
      .WORD_W (CH_WORD_W),
      .INVERSE(0)
  ) u_ch_rot (
      .amount  (rotate_amount_reg),
      .level8  (rotate_level8_reg),
      .data_in (in_ch_reg),
      .data_out(rotated_ch)
  );

  mgw_fbuf_rot #(
      .WORD_W (ST_WORD_W),
      .INVERSE(0)
  ) u_st_rot (
      .amount  (rotate_amount_reg),
      .level8  (rotate_level8_reg),
      .data_in (in_st_reg),
      .data_out(rotated_st)
  );

  // Register the lane inputs
  reg [  CH_LANE_W-1:0] out_ch_reg;
  reg [  ST_LANE_W-1:0] out_st_reg;
  (* keep *)reg [`MGW_LANE_W-1:0] out_lane_reg;

  always @(posedge clk) begin
    if (rotate_valid_reg) begin
      out_ch_reg <= rotated_ch;
      out_st_reg <= rotated_st;
    end
  end

  always @(posedge clk) begin
    out_lane_reg <= rotate_lane_reg;
  end

  assign eng_in_ch   = out_ch_reg;
  assign eng_in_st   = out_st_reg;
  assign eng_in_lane = out_lane_reg;

  // Copy the write-back stripe into the lane end
  // It comes from the engine's tag a cycle ahead of the lanes' data, so that the rotation
  // selects load from this copy and not from one net across all 16 lane ends.
  (* keep *)reg [  STRIPE_W-2:0] wb_amount_reg;
  (* keep *)reg [`MGW_BANKS-1:0] wb_level8_reg;

  always @(posedge clk) begin
    wb_amount_reg <= wb_stripe[STRIPE_W-2:0];
    wb_level8_reg <= write_level8;
  end

  // Rotate the write-back into bank order
  wire [ST_LANE_W-1:0] wb_banks;

  mgw_fbuf_rot #(
      .WORD_W (ST_WORD_W),
      .INVERSE(1)
  ) u_wb_rot (
      .amount  (wb_amount_reg),
      .level8  (wb_level8_reg),
      .data_in (wb_st),
      .data_out(wb_banks)
  );

  // Register the write-back
  // It loads every cycle, because the bank columns write it only with their write enables.
  // Synthesis must keep bits that the lanes always make equal apart, because a merged register
  // would drive the words of other lane ends.
  (* keep *) reg [ST_LANE_W-1:0] wb_words_reg;

  always @(posedge clk) begin
    wb_words_reg <= wb_banks;
  end

  assign wb_words = wb_words_reg;

endmodule
