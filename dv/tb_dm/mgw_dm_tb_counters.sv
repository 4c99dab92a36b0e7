// Demapper counter placement

`define MGW_DM_TB_COUNTER(i) mgw_dm_regs.u_counters.g_counter[i]

module mgw_dm_tb_counters (
    input logic clk
);
  timeunit 1ps; timeprecision 1ps;

  import mgw_dm_tb_pkg::*;

  // Split each value as the counter holds it, with no carry pending
  always @(negedge clk) begin
    if (place_request) begin
      `MGW_DM_TB_COUNTER(0).low_reg = place_values[0][23:0];
      `MGW_DM_TB_COUNTER(0).high_reg = place_values[0][47:24];
      `MGW_DM_TB_COUNTER(0).carry_reg = 1'b0;
      `MGW_DM_TB_COUNTER(1).low_reg = place_values[1][23:0];
      `MGW_DM_TB_COUNTER(1).high_reg = place_values[1][47:24];
      `MGW_DM_TB_COUNTER(1).carry_reg = 1'b0;
      `MGW_DM_TB_COUNTER(2).low_reg = place_values[2][23:0];
      `MGW_DM_TB_COUNTER(2).high_reg = place_values[2][47:24];
      `MGW_DM_TB_COUNTER(2).carry_reg = 1'b0;
      `MGW_DM_TB_COUNTER(3).low_reg = place_values[3][23:0];
      `MGW_DM_TB_COUNTER(3).high_reg = place_values[3][47:24];
      `MGW_DM_TB_COUNTER(3).carry_reg = 1'b0;
      place_request = 0;
      place_served++;
    end
  end
endmodule

bind mgw_dm_regs mgw_dm_tb_counters u_counter_place (.clk(clk));
