// Population count

module mgw_popcount #(
    parameter integer WIDTH = 256,
    parameter integer OUT_W = 9
) (
    input  wire [WIDTH-1:0] in_bits,
    output wire [OUT_W-1:0] out_count
);

  // Heap order: node k (1 = root) adds children 2k and 2k+1, stored at k-1
  localparam integer NODES = 2 * WIDTH - 1;

  wire [NODES*OUT_W-1:0] node_sum;

  genvar node;
  generate
    for (node = 1; node <= NODES; node = node + 1) begin : g_node
      if (node >= WIDTH) begin : g_leaf
        assign node_sum[(node-1)*OUT_W+:OUT_W] = {{(OUT_W - 1) {1'b0}}, in_bits[node-WIDTH]};
      end else begin : g_add
        assign node_sum[(node-1)*OUT_W+:OUT_W] =
            node_sum[(2*node-1)*OUT_W+:OUT_W] + node_sum[(2*node)*OUT_W+:OUT_W];
      end
    end
  endgenerate

  assign out_count = node_sum[0+:OUT_W];

endmodule
