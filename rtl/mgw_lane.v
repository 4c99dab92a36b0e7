// Decoder lane

`include "mgw_defs.vh"

module mgw_lane #(
    parameter HARD = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                              in_valid,
    input wire                              in_first_lo,
    input wire                              in_first_hi,
    input wire                              in_force,
    input wire [         `MGW_WEIGHT_W-1:0] in_weight,
    input wire [         `MGW_THRESH_W-1:0] in_thresh,
    input wire                              in_veto_en,
    input wire [`MGW_N*`MGW_CH_W(HARD)-1:0] in_ch,
    input wire [`MGW_N*`MGW_ST_W(HARD)-1:0] in_st,

    output wire out_early_valid,
    output wire out_early_ok,
    output wire out_early_changed,

    output wire                              out_valid,
    output wire [`MGW_N*`MGW_ST_W(HARD)-1:0] out_st,
    output wire                              out_ok,
    output wire                              out_changed,
    output wire                              out_vetoed,
    output wire [            `MGW_CNT_W-1:0] out_ones,
    output wire [            `MGW_CNT_W-1:0] out_zeros,
    output wire [            `MGW_CNT_W-2:0] out_ones_lo,
    output wire [            `MGW_CNT_W-2:0] out_zeros_lo
);

  wire                  y_valid;
  wire [    `MGW_N-1:0] y;
  wire [`MGW_POS_W-1:0] lr_pos;
  wire                  bdd_valid;
  wire                  a_ok;
  wire                  a_flip0_en;
  wire [`MGW_POS_W-1:0] a_flip0_pos;
  wire                  a_flip1_en;
  wire [`MGW_POS_W-1:0] a_flip1_pos;
  wire                  b_ok;
  wire                  b_flip0_en;
  wire [`MGW_POS_W-1:0] b_flip0_pos;
  wire                  b_flip1_en;
  wire [`MGW_POS_W-1:0] b_flip1_pos;

  mgw_sabm #(
      .HARD(HARD)
  ) u_sabm (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_first_lo      (in_first_lo),
      .in_first_hi      (in_first_hi),
      .in_force         (in_force),
      .in_weight        (in_weight),
      .in_thresh        (in_thresh),
      .in_veto_en       (in_veto_en),
      .in_ch            (in_ch),
      .in_st            (in_st),
      .y_valid          (y_valid),
      .y                (y),
      .lr_pos           (lr_pos),
      .bdd_valid        (bdd_valid),
      .a_ok             (a_ok),
      .a_flip0_en       (a_flip0_en),
      .a_flip0_pos      (a_flip0_pos),
      .a_flip1_en       (a_flip1_en),
      .a_flip1_pos      (a_flip1_pos),
      .b_ok             (b_ok),
      .b_flip0_en       (b_flip0_en),
      .b_flip0_pos      (b_flip0_pos),
      .b_flip1_en       (b_flip1_en),
      .b_flip1_pos      (b_flip1_pos),
      .out_early_valid  (out_early_valid),
      .out_early_ok     (out_early_ok),
      .out_early_changed(out_early_changed),
      .out_valid        (out_valid),
      .out_st           (out_st),
      .out_ok           (out_ok),
      .out_changed      (out_changed),
      .out_vetoed       (out_vetoed),
      .out_ones         (out_ones),
      .out_zeros        (out_zeros),
      .out_ones_lo      (out_ones_lo),
      .out_zeros_lo     (out_zeros_lo)
  );

  mgw_bdd #(
      .HARD(HARD)
  ) u_bdd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (y_valid),
      .in_y       (y),
      .in_lr      (lr_pos),
      .out_valid  (bdd_valid),
      .a_ok       (a_ok),
      .a_flip0_en (a_flip0_en),
      .a_flip0_pos(a_flip0_pos),
      .a_flip1_en (a_flip1_en),
      .a_flip1_pos(a_flip1_pos),
      .b_ok       (b_ok),
      .b_flip0_en (b_flip0_en),
      .b_flip0_pos(b_flip0_pos),
      .b_flip1_en (b_flip1_en),
      .b_flip1_pos(b_flip1_pos)
  );

endmodule
