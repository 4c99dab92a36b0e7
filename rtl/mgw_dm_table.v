// Demapper table copy of one slice
`include "mgw_dm_defs.vh"

module mgw_dm_table #(
    parameter HARD = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         head_first,
    input  wire [   `MGW_DM_MAGS_W-1:0] act_mag,
    input  wire [  `MGW_DM_PICKS_W-1:0] act_pick,
    input  wire [`MGW_DM_PART_ES_W-1:0] act_energy,
    input  wire [  `MGW_DM_SHIFT_W-1:0] act_shift,
    output wire [   `MGW_DM_MAGS_W-1:0] mag,
    output wire [  `MGW_DM_PICKS_W-1:0] pick,
    output wire [`MGW_DM_PART_ES_W-1:0] energy,
    output wire [  `MGW_DM_SHIFT_W-1:0] shift
);

  localparam MAG_STAGE = `MGW_DM_STAGE_MAG;
  localparam TAB_STAGE = `MGW_DM_STAGE_TAB;
  localparam SHIFT_STAGE = `MGW_DM_STAGE_SHIFT(HARD);
  localparam LAST_STAGE = (SHIFT_STAGE > TAB_STAGE) ? SHIFT_STAGE : TAB_STAGE;
  localparam DEPTH = (LAST_STAGE > 0) ? LAST_STAGE : 1;

  reg  [            DEPTH-1:0] first_reg;
  wire [              DEPTH:0] first_at;
  reg  [   `MGW_DM_MAGS_W-1:0] mag_reg;
  reg  [  `MGW_DM_PICKS_W-1:0] pick_reg;
  reg  [`MGW_DM_PART_ES_W-1:0] energy_reg;
  reg  [  `MGW_DM_SHIFT_W-1:0] shift_reg;

  // Track the group's first word down the stages
  // Bit s is high in a cycle whose edge can move the first word into stage s. The flag for stage 0
  // comes from a register of the input, so every load enable here is a register output.
  assign first_at = {first_reg, head_first};

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= {DEPTH{1'b0}};
    end else begin
      first_reg <= first_at[DEPTH-1:0];
    end
  end

  // Load each field as the first word reaches the stage that reads it
  always @(posedge clk) begin
    if (first_at[MAG_STAGE]) mag_reg <= act_mag;
    if (first_at[TAB_STAGE]) begin
      pick_reg   <= act_pick;
      energy_reg <= act_energy;
    end
    if (first_at[SHIFT_STAGE]) shift_reg <= act_shift;
  end

  assign mag = mag_reg;
  assign pick = pick_reg;
  assign energy = energy_reg;
  assign shift = shift_reg;

endmodule
