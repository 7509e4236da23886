// Binary multiplexer tree
module kn_flk_mux #(
    parameter integer WIDTH   = 64,
    parameter integer INPUTS  = 64,
    parameter integer INDEX_W = 6
) (
    data,
    index,
    out
);

  input wire [INPUTS*WIDTH-1:0] data;
  input wire [INDEX_W-1:0] index;
  output wire [WIDTH-1:0] out;

  // Node k selects between its children 2k and 2k + 1 with the index bit of its level, and input
  // i is leaf INPUTS + i. INPUTS must be 2 ** INDEX_W.
  localparam integer NODES = 2 * INPUTS;

  wire [NODES*WIDTH-1:WIDTH] node_data;

  genvar leaf;
  genvar level;
  genvar node;

  // Place the inputs at the leaves
  generate
    for (leaf = 0; leaf < INPUTS; leaf = leaf + 1) begin : g_leaf
      assign node_data[(INPUTS+leaf)*WIDTH+:WIDTH] = data[leaf*WIDTH+:WIDTH];
    end
  endgenerate

  // Select level by level, the root with the top index bit
  generate
    for (level = 0; level < INDEX_W; level = level + 1) begin : g_level
      for (node = 2 ** level; node < 2 ** (level + 1); node = node + 1) begin : g_node
        assign node_data[node*WIDTH+:WIDTH] = index[INDEX_W-1-level] ?
            node_data[(2*node+1)*WIDTH+:WIDTH] : node_data[2*node*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign out = node_data[WIDTH+:WIDTH];

endmodule
