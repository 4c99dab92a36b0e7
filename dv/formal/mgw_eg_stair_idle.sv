// Idle staircase egress for the queue proof

`include "mgw_defs.vh"

// The queue proof drives product frames only, and the decoder never holds frames and staircase
// blocks together, so the staircase side of egress stands idle. Its own checks are the staircase
// egress checker and unit bench.
module mgw_eg_stair (
    input                            clk,
    input                            rst_n,
    input  [       `MGW_STAMP_W-1:0] time_now,
    input                            copy_valid,
    input  [    `MGW_SC_BLOCK_W-1:0] copy_block,
    input  [         `MGW_SEQ_W-1:0] copy_seq,
    input  [       `MGW_STAMP_W-1:0] copy_stamp,
    input  [                    3:0] copy_decodes,
    input                            copy_chain_start,
    input                            copy_chain_end,
    input                            copy_status_valid,
    input  [         `MGW_CNT_W-1:0] copy_fails,
    input                            copy_forced,
    output                           rd_valid,
    output [         `MGW_SET_W-1:0] rd_set,
    output [                    3:0] rd_stripe,
    output                           rd_half,
    output                           rd_returns,
    input  [`MGW_STRIPES*`MGW_N-1:0] rd_rows,
    input                            out_free,
    input                            out_done,
    output                           active,
    output                           load,
    output [        `MGW_INFO_W-1:0] load_data,
    output [  `MGW_INFO_TUSER_W-1:0] load_user,
    output                           load_last,
    output                           load_uncorrectable,
    output                           drop
);

  assign rd_valid           = 1'b0;
  assign rd_set             = '0;
  assign rd_stripe          = '0;
  assign rd_half            = 1'b0;
  assign rd_returns         = 1'b0;
  assign active             = 1'b0;
  assign load               = 1'b0;
  assign load_data          = '0;
  assign load_user          = '0;
  assign load_last          = 1'b0;
  assign load_uncorrectable = 1'b0;
  assign drop               = 1'b0;

endmodule
