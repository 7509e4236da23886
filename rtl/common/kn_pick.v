// Priority pick tree
module kn_pick #(
    parameter integer WIDTH   = 256,
    parameter integer INDEX_W = 8,
    parameter integer HIGHEST = 0
) (
    flags,
    found,
    index
);

  input wire [WIDTH-1:0] flags;
  output wire found;
  output wire [INDEX_W-1:0] index;

  // Node k has children 2k and 2k + 1, and flag i is leaf WIDTH + i, so the lower half of every
  // subtree is its left child
  localparam integer NODES = 2 * WIDTH;

  wire [NODES-1:1] node_found;
  wire [NODES*INDEX_W-1:INDEX_W] node_index;

  genvar leaf;
  genvar node;

  // Place the flags at the leaves
  generate
    for (leaf = 0; leaf < WIDTH; leaf = leaf + 1) begin : g_leaf
      localparam [INDEX_W-1:0] LEAF_INDEX = leaf;

      assign node_found[WIDTH+leaf] = flags[leaf];
      assign node_index[(WIDTH+leaf)*INDEX_W+:INDEX_W] = LEAF_INDEX;
    end
  endgenerate

  // Merge pairs of subtrees level by level
  generate
    for (node = 1; node < WIDTH; node = node + 1) begin : g_node
      wire take_left = HIGHEST != 0 ? !node_found[2*node+1] : node_found[2*node];

      assign node_found[node] = node_found[2*node] || node_found[2*node+1];
      assign node_index[node*INDEX_W+:INDEX_W] = take_left ? node_index[2*node*INDEX_W+:INDEX_W] :
          node_index[(2*node+1)*INDEX_W+:INDEX_W];
    end
  endgenerate

  assign found = node_found[1];
  assign index = node_index[INDEX_W+:INDEX_W];

endmodule
