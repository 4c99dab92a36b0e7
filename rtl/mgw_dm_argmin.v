// Demapper smallest-metric label

`include "mgw_dm_defs.vh"

module mgw_dm_argmin (
    input wire clk,

    input wire [`MGW_DM_POINTS*`MGW_DM_METRIC_W-1:0] in_metric,

    output wire [`MGW_DM_BITS-1:0] out_label
);

  localparam integer W = `MGW_DM_METRIC_W;
  localparam integer BITS = `MGW_DM_BITS;

  // Every stage takes two levels of the binary tree, 64 to 16 to 4 to 1.
  // The lower label sits on the left of every node and wins a tie, so the lowest label of the
  // smallest metric comes out.
  wire [16*(W+2)-1:0] sixteen_next;
  reg  [16*(W+2)-1:0] sixteen_reg;
  wire [ 4*(W+4)-1:0] four_next;
  reg  [ 4*(W+4)-1:0] four_reg;
  wire [    BITS-1:0] label_next;
  reg  [    BITS-1:0] label_reg;

  // Reduce four entries to one, keeping the winner's position
  genvar node;
  generate
    for (node = 0; node < 16; node = node + 1) begin : g_sixteen
      wire [W-1:0] m0 = in_metric[(4*node)*W+:W];
      wire [W-1:0] m1 = in_metric[(4*node+1)*W+:W];
      wire [W-1:0] m2 = in_metric[(4*node+2)*W+:W];
      wire [W-1:0] m3 = in_metric[(4*node+3)*W+:W];
      wire         right_low = m1 < m0;
      wire         right_high = m3 < m2;
      wire [W-1:0] low = right_low ? m1 : m0;
      wire [W-1:0] high = right_high ? m3 : m2;
      wire         take_high = high < low;

      assign sixteen_next[node*(W+2)+:W+2] = take_high ? {1'b1, right_high, high}
                                                       : {1'b0, right_low, low};
    end

    for (node = 0; node < 4; node = node + 1) begin : g_four
      wire [W+1:0] e0 = sixteen_reg[(4*node)*(W+2)+:W+2];
      wire [W+1:0] e1 = sixteen_reg[(4*node+1)*(W+2)+:W+2];
      wire [W+1:0] e2 = sixteen_reg[(4*node+2)*(W+2)+:W+2];
      wire [W+1:0] e3 = sixteen_reg[(4*node+3)*(W+2)+:W+2];
      wire         right_low = e1[W-1:0] < e0[W-1:0];
      wire         right_high = e3[W-1:0] < e2[W-1:0];
      wire [W+1:0] low = right_low ? e1 : e0;
      wire [W+1:0] high = right_high ? e3 : e2;
      wire         take_high = high[W-1:0] < low[W-1:0];

      assign four_next[node*(W+4)+:W+4] = take_high ? {1'b1, right_high, high}
                                                    : {1'b0, right_low, low};
    end
  endgenerate

  // Pick the last winner
  wire [W+3:0] f0 = four_reg[0+:W+4];
  wire [W+3:0] f1 = four_reg[(W+4)+:W+4];
  wire [W+3:0] f2 = four_reg[2*(W+4)+:W+4];
  wire [W+3:0] f3 = four_reg[3*(W+4)+:W+4];
  wire         right_low = f1[W-1:0] < f0[W-1:0];
  wire         right_high = f3[W-1:0] < f2[W-1:0];
  wire [W+3:0] low = right_low ? f1 : f0;
  wire [W+3:0] high = right_high ? f3 : f2;
  wire         take_high = high[W-1:0] < low[W-1:0];

  assign label_next = take_high ? {1'b1, right_high, high[W+3:W]} : {1'b0, right_low, low[W+3:W]};

  always @(posedge clk) begin
    sixteen_reg <= sixteen_next;
    four_reg    <= four_next;
    label_reg   <= label_next;
  end

  assign out_label = label_reg;

endmodule
