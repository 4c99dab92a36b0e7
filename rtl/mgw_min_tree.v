// Minimum search tree

module mgw_min_tree #(
    parameter integer LEVELS = 2,
    parameter integer MAG_W  = 6,
    parameter integer IDX_W  = 4
) (
    input  wire [(1<<(2*LEVELS))*MAG_W-1:0] in_mag,
    input  wire [(1<<(2*LEVELS))*IDX_W-1:0] in_idx,
    output wire [                MAG_W-1:0] out_mag,
    output wire [                IDX_W-1:0] out_idx
);

  localparam integer WAYS = 1 << (2 * LEVELS);
  localparam integer NODES = (4 * WAYS - 1) / 3;
  localparam integer FIRST_LEAF = (WAYS - 1) / 3;

  // Radix-4 heap: node k has children 4k+1 to 4k+4, leaves last in input order
  wire [NODES*MAG_W-1:0] node_mag;
  wire [NODES*IDX_W-1:0] node_idx;

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      if (node >= FIRST_LEAF) begin : g_leaf
        assign node_mag[node*MAG_W+:MAG_W] = in_mag[(node-FIRST_LEAF)*MAG_W+:MAG_W];
        assign node_idx[node*IDX_W+:IDX_W] = in_idx[(node-FIRST_LEAF)*IDX_W+:IDX_W];
      end else begin : g_pick
        wire [MAG_W-1:0] mag_a = node_mag[(4*node+1)*MAG_W+:MAG_W];
        wire [MAG_W-1:0] mag_b = node_mag[(4*node+2)*MAG_W+:MAG_W];
        wire [MAG_W-1:0] mag_c = node_mag[(4*node+3)*MAG_W+:MAG_W];
        wire [MAG_W-1:0] mag_d = node_mag[(4*node+4)*MAG_W+:MAG_W];

        // Compare every pair at once, the earlier input winning a tie
        wire b_below_a = mag_b < mag_a;
        wire c_below_a = mag_c < mag_a;
        wire d_below_a = mag_d < mag_a;
        wire c_below_b = mag_c < mag_b;
        wire d_below_b = mag_d < mag_b;
        wire d_below_c = mag_d < mag_c;

        wire win_a = !b_below_a && !c_below_a && !d_below_a;
        wire win_b = b_below_a && !c_below_b && !d_below_b;
        wire win_c = c_below_a && c_below_b && !d_below_c;
        wire win_d = d_below_a && d_below_b && d_below_c;

        // Select the one winner
        assign node_mag[node*MAG_W+:MAG_W] = ({MAG_W{win_a}} & mag_a) | ({MAG_W{win_b}} & mag_b)
                                           | ({MAG_W{win_c}} & mag_c) | ({MAG_W{win_d}} & mag_d);
        assign node_idx[node*IDX_W+:IDX_W] =
            ({IDX_W{win_a}} & node_idx[(4*node+1)*IDX_W+:IDX_W])
            | ({IDX_W{win_b}} & node_idx[(4*node+2)*IDX_W+:IDX_W])
            | ({IDX_W{win_c}} & node_idx[(4*node+3)*IDX_W+:IDX_W])
            | ({IDX_W{win_d}} & node_idx[(4*node+4)*IDX_W+:IDX_W]);
      end
    end
  endgenerate

  assign out_mag = node_mag[0+:MAG_W];
  assign out_idx = node_idx[0+:IDX_W];

endmodule
