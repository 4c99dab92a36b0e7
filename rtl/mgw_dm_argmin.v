// Demapper smallest-metric label

`include "mgw_dm_defs.vh"

module mgw_dm_argmin (
    input wire clk,

    input wire [`MGW_DM_POINTS*`MGW_DM_METRIC_W-1:0] in_metric,

    output wire [`MGW_DM_BITS-1:0] out_label
);

  localparam integer W = `MGW_DM_METRIC_W;
  localparam integer BITS = `MGW_DM_BITS;

  // The first stage takes two levels of the binary tree, 64 to 16, and every later stage one.
  // The lower label sits on the left of every node and wins a tie, so the lowest label of the
  // smallest metric comes out. Every entry carries the label bits decided so far above its metric.
  wire [16*(W+2)-1:0] sixteen_next;
  reg  [16*(W+2)-1:0] sixteen_reg;
  wire [ 8*(W+3)-1:0] eight_next;
  reg  [ 8*(W+3)-1:0] eight_reg;
  wire [ 4*(W+4)-1:0] four_next;
  reg  [ 4*(W+4)-1:0] four_reg;
  wire [ 2*(W+5)-1:0] two_next;
  reg  [ 2*(W+5)-1:0] two_reg;
  wire [    BITS-1:0] label_next;
  reg  [    BITS-1:0] label_reg;

  // Reduce four metrics to one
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

    // Halve the entries
    for (node = 0; node < 8; node = node + 1) begin : g_eight
      wire [W+1:0] left = sixteen_reg[(2*node)*(W+2)+:W+2];
      wire [W+1:0] right = sixteen_reg[(2*node+1)*(W+2)+:W+2];
      wire         take_right = right[W-1:0] < left[W-1:0];

      assign eight_next[node*(W+3)+:W+3] = take_right ? {1'b1, right} : {1'b0, left};
    end

    for (node = 0; node < 4; node = node + 1) begin : g_four
      wire [W+2:0] left = eight_reg[(2*node)*(W+3)+:W+3];
      wire [W+2:0] right = eight_reg[(2*node+1)*(W+3)+:W+3];
      wire         take_right = right[W-1:0] < left[W-1:0];

      assign four_next[node*(W+4)+:W+4] = take_right ? {1'b1, right} : {1'b0, left};
    end

    for (node = 0; node < 2; node = node + 1) begin : g_two
      wire [W+3:0] left = four_reg[(2*node)*(W+4)+:W+4];
      wire [W+3:0] right = four_reg[(2*node+1)*(W+4)+:W+4];
      wire         take_right = right[W-1:0] < left[W-1:0];

      assign two_next[node*(W+5)+:W+5] = take_right ? {1'b1, right} : {1'b0, left};
    end
  endgenerate

  // Pick the last winner's label
  wire [W+4:0] last_left = two_reg[0+:W+5];
  wire [W+4:0] last_right = two_reg[(W+5)+:W+5];
  wire         last_take_right = last_right[W-1:0] < last_left[W-1:0];

  assign label_next = last_take_right ? {1'b1, last_right[W+4:W]} : {1'b0, last_left[W+4:W]};

  always @(posedge clk) begin
    sixteen_reg <= sixteen_next;
    eight_reg   <= eight_next;
    four_reg    <= four_next;
    two_reg     <= two_next;
    label_reg   <= label_next;
  end

  assign out_label = label_reg;

endmodule
