// Find-first-set encoder: index of the lowest set bit, as a binary tree of
// 2:1 merges so that the depth grows with log2(N)
module bth_ffs #(
    parameter int N = 128,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic [          N-1:0] vector,
    output logic [INDEX_WIDTH-1:0] index,
    output logic                   found
);

  localparam int LEVELS = $clog2(N);
  localparam int LEAVES = 1 << LEVELS;

  // Level 0 holds the padded input; node j of level k covers bits
  // [j*2^k, (j+1)*2^k) and its index carries k valid low bits
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = LEAVES >> level;

    logic [      NODES-1:0] node_found;
    logic [INDEX_WIDTH-1:0] node_index [NODES];

    if (level == 0) begin : g_leaves
      for (genvar leaf = 0; leaf < NODES; leaf++) begin : g_leaf
        if (leaf < N) begin : g_bit
          assign node_found[leaf] = vector[leaf];
        end else begin : g_pad
          assign node_found[leaf] = 1'b0;
        end
        assign node_index[leaf] = '0;
      end
    end else begin : g_merge
      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic                   left_found;
        logic                   right_found;
        logic [INDEX_WIDTH-1:0] left_index;
        logic [INDEX_WIDTH-1:0] right_index;

        assign left_found = g_level[level-1].node_found[2*node];
        assign right_found = g_level[level-1].node_found[2*node+1];
        assign left_index = g_level[level-1].node_index[2*node];
        assign right_index = g_level[level-1].node_index[2*node+1];

        assign node_found[node] = left_found || right_found;
        assign node_index[node] = left_found ? left_index
            : (right_index | INDEX_WIDTH'(1 << (level - 1)));
      end
    end
  end

  assign found = g_level[LEVELS].node_found[0];
  assign index = g_level[LEVELS].node_index[0];

endmodule
