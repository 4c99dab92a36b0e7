// Least-reliable position search

`include "mgw_defs.vh"

module mgw_lr_search #(
    parameter integer MAG_W = 6
) (
    input  wire                    clk,
    input  wire                    in_valid,
    input  wire                    mid_valid,
    input  wire [`MGW_N*MAG_W-1:0] in_mag,
    output wire [  `MGW_POS_W-1:0] out_pos
);

  localparam integer POS_W = `MGW_POS_W;
  localparam integer GROUP_W = 4;
  localparam integer GROUPS = 1 << GROUP_W;
  localparam integer LOCAL_W = POS_W - GROUP_W;
  localparam integer GROUP_SIZE = 1 << LOCAL_W;
  localparam integer GROUP_LEVELS = LOCAL_W / 2;
  localparam integer FINAL_LEVELS = GROUP_W / 2;

  wire                          mid_clk;
  wire                          out_clk;
  wire [      GROUPS*MAG_W-1:0] group_mag;
  wire [    GROUPS*LOCAL_W-1:0] group_idx;
  wire [GROUP_SIZE*LOCAL_W-1:0] local_index;
  reg  [      GROUPS*MAG_W-1:0] group_mag_reg;
  reg  [    GROUPS*LOCAL_W-1:0] group_idx_reg;
  wire [      GROUPS*POS_W-1:0] group_pos;
  wire [             POS_W-1:0] best_pos;
  reg  [             POS_W-1:0] pos_reg;

  mgw_clock_gate u_mid_gate (
      .clk    (clk),
      .en     (in_valid),
      .test_en(1'b0),
      .gclk   (mid_clk)
  );

  mgw_clock_gate u_out_gate (
      .clk    (clk),
      .en     (mid_valid),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  // Number the positions inside a group
  genvar index;
  generate
    for (index = 0; index < GROUP_SIZE; index = index + 1) begin : g_local
      localparam [POS_W-1:0] LOCAL = index;
      assign local_index[index*LOCAL_W+:LOCAL_W] = LOCAL[LOCAL_W-1:0];
    end
  endgenerate

  // Find the minimum of each group of 16
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [POS_W-1:0] GROUP = group;

      mgw_min_tree #(
          .LEVELS(GROUP_LEVELS),
          .MAG_W (MAG_W),
          .IDX_W (LOCAL_W)
      ) u_tree (
          .in_mag (in_mag[group*GROUP_SIZE*MAG_W+:GROUP_SIZE*MAG_W]),
          .in_idx (local_index),
          .out_mag(group_mag[group*MAG_W+:MAG_W]),
          .out_idx(group_idx[group*LOCAL_W+:LOCAL_W])
      );

      assign group_pos[group*POS_W+:POS_W] = {
        GROUP[GROUP_W-1:0], group_idx_reg[group*LOCAL_W+:LOCAL_W]
      };
    end
  endgenerate

  always @(posedge mid_clk) begin
    group_mag_reg <= group_mag;
    group_idx_reg <= group_idx;
  end

  // Pick the best group
  // The winning magnitude itself is not needed, only its position.
  /* verilator lint_off PINCONNECTEMPTY */
  mgw_min_tree #(
      .LEVELS(FINAL_LEVELS),
      .MAG_W (MAG_W),
      .IDX_W (POS_W)
  ) u_final (
      .in_mag (group_mag_reg),
      .in_idx (group_pos),
      .out_mag(),
      .out_idx(best_pos)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge out_clk) begin
    pos_reg <= best_pos;
  end

  assign out_pos = pos_reg;

endmodule
