// Demapper slice of symbol units
`include "mgw_dm_defs.vh"

module mgw_dm_slice #(
    parameter HARD  = 0,
    parameter UNITS = 8
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      advance,
    input  wire                                      head_first,
    input  wire [           UNITS*`MGW_DM_SYM_W-1:0] syms,
    input  wire [                `MGW_DM_MAGS_W-1:0] act_mag,
    input  wire [               `MGW_DM_PICKS_W-1:0] act_pick,
    input  wire [             `MGW_DM_PART_ES_W-1:0] act_energy,
    input  wire [               `MGW_DM_SHIFT_W-1:0] act_shift,
    output wire [UNITS*`MGW_DM_UNIT_OUT_W(HARD)-1:0] results,
    output wire [            UNITS*`MGW_DM_BITS-1:0] sats
);

  localparam SYM_W = `MGW_DM_SYM_W;
  localparam OUT_W = `MGW_DM_UNIT_OUT_W(HARD);
  localparam BITS = `MGW_DM_BITS;

  wire                         slice_clk;
  wire [   `MGW_DM_MAGS_W-1:0] mag;
  wire [  `MGW_DM_PICKS_W-1:0] pick;
  wire [`MGW_DM_PART_ES_W-1:0] energy;
  wire [  `MGW_DM_SHIFT_W-1:0] shift;

  // Clock the slice on advancing edges. The reset opens the gate too, so that the
  // synchronous reset of the table copy still acts while the pipeline stands.
  mgw_clock_gate u_gate (
      .clk    (clk),
      .en     (advance | !rst_n),
      .test_en(1'b0),
      .gclk   (slice_clk)
  );

  mgw_dm_table #(
      .HARD(HARD)
  ) u_table (
      .clk       (slice_clk),
      .rst_n     (rst_n),
      .head_first(head_first),
      .act_mag   (act_mag),
      .act_pick  (act_pick),
      .act_energy(act_energy),
      .act_shift (act_shift),
      .mag       (mag),
      .pick      (pick),
      .energy    (energy),
      .shift     (shift)
  );

  genvar unit;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      mgw_dm_sym #(
          .HARD(HARD)
      ) u_sym (
          .clk   (slice_clk),
          .sym   (syms[unit*SYM_W+:SYM_W]),
          .mag   (mag),
          .pick  (pick),
          .energy(energy),
          .shift (shift),
          .result(results[unit*OUT_W+:OUT_W]),
          .sat   (sats[unit*BITS+:BITS])
      );
    end
  endgenerate

endmodule
