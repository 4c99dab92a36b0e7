// Lane engine

`include "mgw_defs.vh"

module mgw_engine #(
    parameter HARD  = 0,
    parameter LANES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire                                    in_valid,
    input wire [                  `MGW_TAG_W-1:0] in_tag,
    input wire [           LANES*`MGW_LANE_W-1:0] in_lane,
    input wire [LANES*`MGW_N*`MGW_CH_W(HARD)-1:0] in_ch,
    input wire [LANES*`MGW_N*`MGW_ST_W(HARD)-1:0] in_st,

    output wire                  out_early_valid,
    output wire [`MGW_TAG_W-1:0] out_early_tag,
    output wire [     LANES-1:0] out_early_ok,
    output wire [     LANES-1:0] out_early_changed,

    output wire                                    out_valid,
    output wire [                  `MGW_TAG_W-1:0] out_tag,
    output wire [LANES*`MGW_N*`MGW_ST_W(HARD)-1:0] out_st,
    output wire [                       LANES-1:0] out_ok,
    output wire [                       LANES-1:0] out_changed,
    output wire [                       LANES-1:0] out_vetoed,
    output wire [            LANES*`MGW_CNT_W-1:0] out_ones,
    output wire [            LANES*`MGW_CNT_W-1:0] out_zeros,
    output wire [        LANES*(`MGW_CNT_W-1)-1:0] res_ones_lo,
    output wire [        LANES*(`MGW_CNT_W-1)-1:0] res_zeros_lo
);

  localparam integer N = `MGW_N;
  localparam integer CH_W = `MGW_CH_W(HARD);
  localparam integer ST_W = `MGW_ST_W(HARD);
  localparam integer CNT_W = `MGW_CNT_W;
  localparam integer HALF_CNT_W = `MGW_CNT_W - 1;
  localparam integer TAG_W = `MGW_TAG_W;
  localparam integer LAT = `MGW_LANE_LAT;

  // Every lane runs the same pipeline, so lane 0 alone gives the output valid.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] lane_valid;
  wire [LANES-1:0] lane_early_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Delay the tag alongside the lanes
  reg [TAG_W-1:0] tag_reg[1:LAT];

  always @(posedge clk) begin : p_tag
    integer stage;
    tag_reg[1] <= in_tag;
    for (stage = 2; stage <= LAT; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign out_early_tag = tag_reg[`MGW_LANE_FLAG_LAT];
  assign out_tag = tag_reg[LAT];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`MGW_LANE_W-1:0] controls = in_lane[lane*`MGW_LANE_W+:`MGW_LANE_W];

      mgw_lane #(
          .HARD(HARD)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .in_valid         (in_valid),
          .in_first_lo      (controls[`MGW_LANE_FIRST_LO]),
          .in_first_hi      (controls[`MGW_LANE_FIRST_HI]),
          .in_force         (controls[`MGW_LANE_FORCE]),
          .in_weight        (controls[`MGW_LANE_WEIGHT]),
          .in_thresh        (controls[`MGW_LANE_THRESH]),
          .in_veto_en       (controls[`MGW_LANE_VETO]),
          .in_ch            (in_ch[lane*N*CH_W+:N*CH_W]),
          .in_st            (in_st[lane*N*ST_W+:N*ST_W]),
          .out_early_valid  (lane_early_valid[lane]),
          .out_early_ok     (out_early_ok[lane]),
          .out_early_changed(out_early_changed[lane]),
          .out_valid        (lane_valid[lane]),
          .out_st           (out_st[lane*N*ST_W+:N*ST_W]),
          .out_ok           (out_ok[lane]),
          .out_changed      (out_changed[lane]),
          .out_vetoed       (out_vetoed[lane]),
          .out_ones         (out_ones[lane*CNT_W+:CNT_W]),
          .out_zeros        (out_zeros[lane*CNT_W+:CNT_W]),
          .out_ones_lo      (res_ones_lo[lane*HALF_CNT_W+:HALF_CNT_W]),
          .out_zeros_lo     (res_zeros_lo[lane*HALF_CNT_W+:HALF_CNT_W])
      );
    end
  endgenerate

  assign out_early_valid = lane_early_valid[0];
  assign out_valid = lane_valid[0];

endmodule
