// Population count tree
module kn_flk_count #(
    parameter integer WIDTH   = 128,
    parameter integer COUNT_W = 8
) (
    flags,
    count
);

  input wire [WIDTH-1:0] flags;
  output wire [COUNT_W-1:0] count;

  // Node k sums its children 2k and 2k + 1, and flag i is leaf WIDTH + i. WIDTH must be a power
  // of two.
  localparam integer NODES = 2 * WIDTH;

  wire [NODES*COUNT_W-1:COUNT_W] node_count;

  genvar leaf;
  genvar node;

  // Place the flags at the leaves
  generate
    for (leaf = 0; leaf < WIDTH; leaf = leaf + 1) begin : g_leaf
      assign node_count[(WIDTH+leaf)*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, flags[leaf]};
    end
  endgenerate

  // Add pairs of subtrees level by level
  generate
    for (node = 1; node < WIDTH; node = node + 1) begin : g_node
      assign node_count[node*COUNT_W+:COUNT_W] = node_count[2*node*COUNT_W+:COUNT_W] +
          node_count[(2*node+1)*COUNT_W+:COUNT_W];
    end
  endgenerate

  assign count = node_count[COUNT_W+:COUNT_W];

endmodule
