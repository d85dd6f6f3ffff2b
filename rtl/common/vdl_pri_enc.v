// Lowest set bit of a vector, as a binary tree of depth IDX_W.
// Each node keeps whether its half has a set bit and, if so, the offset of the lowest one,
// preferring its lower child. index is not meaningful while found is low.
module vdl_pri_enc #(
    parameter N     = 8,
    parameter IDX_W = 3
) (
    input  wire [    N-1:0] vec,
    output wire             found,
    output wire [IDX_W-1:0] index
);

  localparam SIZE = 1 << IDX_W;

  wire [SIZE-1:0] leaves;

  genvar level;
  genvar node;

  generate
    if (N < SIZE) begin : g_pad
      assign leaves = {{(SIZE - N) {1'b0}}, vec};
    end else begin : g_full
      assign leaves = vec;
    end

    for (level = 1; level <= IDX_W; level = level + 1) begin : g_level
      localparam NODES = SIZE >> level;

      wire [      NODES-1:0] node_found;
      wire [NODES*level-1:0] node_index;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign node_found[node] = leaves[2*node] | leaves[2*node+1];
          assign node_index[node] = !leaves[2*node];
        end else begin : g_inner
          wire             low_found;
          wire             high_found;
          wire [level-2:0] low_index;
          wire [level-2:0] high_index;

          assign low_found = g_level[level-1].node_found[2*node];
          assign high_found = g_level[level-1].node_found[2*node+1];
          assign low_index = g_level[level-1].node_index[2*node*(level-1)+:(level-1)];
          assign high_index = g_level[level-1].node_index[(2*node+1)*(level-1)+:(level-1)];

          assign node_found[node] = low_found | high_found;
          assign node_index[node*level+:level] = low_found ? {1'b0, low_index} : {1'b1, high_index};
        end
      end
    end
  endgenerate

  assign found = g_level[IDX_W].node_found[0];
  assign index = g_level[IDX_W].node_index;

endmodule
