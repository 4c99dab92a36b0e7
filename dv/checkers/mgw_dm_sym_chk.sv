// Demapper symbol unit checker

`include "mgw_dm_defs.vh"

module mgw_dm_sym_chk #(
    parameter HARD = 0
) (
    input logic                                clk,
    input logic [           `MGW_DM_SYM_W-1:0] sym,
    input logic [          `MGW_DM_MAGS_W-1:0] mag,
    input logic [         `MGW_DM_PICKS_W-1:0] pick,
    input logic [       `MGW_DM_PART_ES_W-1:0] energy,
    input logic [         `MGW_DM_SHIFT_W-1:0] shift,
    input logic [`MGW_DM_UNIT_OUT_W(HARD)-1:0] result,
    input logic [            `MGW_DM_BITS-1:0] sat
);

  localparam int LAT = `MGW_DM_SYM_LAT(HARD);
  localparam int MAG_STAGE = `MGW_DM_STAGE_MAG;
  localparam int TAB_STAGE = `MGW_DM_STAGE_TAB;
  localparam int SHIFT_STAGE = `MGW_DM_STAGE_SHIFT(HARD);
  localparam int BITS = `MGW_DM_BITS;
  localparam int LLR_W = `MGW_DM_LLR_W;
  localparam int LLR_MAX = `MGW_DM_LLR_MAX;

  // Follow whether each symbol in the pipeline had known fields at the stages that read them
  bit known[1:LAT];

  function automatic bit stage_known(int stage);
    bit ok = 1'b1;
    if (stage == 0) ok &= !$isunknown(sym);
    if (stage == MAG_STAGE) ok &= !$isunknown(mag);
    if (stage == TAB_STAGE) ok &= !$isunknown({pick, energy});
    if (HARD == 0 && stage == SHIFT_STAGE) ok &= !$isunknown(shift);
    return ok;
  endfunction

  always @(posedge clk) begin
    for (int stage = LAT; stage > 1; stage--)
    known[stage] <= known[stage-1] && stage_known(stage - 1);
    known[1] <= stage_known(0);
  end

  // Give a known result for a symbol read with known fields
  always @(posedge clk) begin
    if (known[LAT] && $isunknown({result, sat}))
      $error("demapper symbol unit: unknown result %h sat %h from known inputs", result, sat);
  end

  // Keep every LLR within -31 to 31, and a saturated one at a full 31
  always @(posedge clk) begin
    if (known[LAT]) begin
      if (HARD == 0) begin
        for (int b = 0; b < BITS; b++) begin
          int llr;
          llr = int'($signed(result[b*LLR_W+:LLR_W]));
          if (llr < -LLR_MAX) $error("demapper symbol unit: LLR %0d of bit %0d below -31", llr, b);
          if (sat[b] && llr != LLR_MAX && llr != -LLR_MAX)
            $error("demapper symbol unit: bit %0d saturated with LLR %0d", b, llr);
        end
      end else if (sat != '0) begin
        $error("demapper symbol unit: hard build with saturation flags %h", sat);
      end
    end
  end

endmodule

bind mgw_dm_sym mgw_dm_sym_chk #(
    .HARD(HARD)
) u_dm_sym_chk (
    .clk   (clk),
    .sym   (sym),
    .mag   (mag),
    .pick  (pick),
    .energy(energy),
    .shift (shift),
    .result(result),
    .sat   (sat)
);
