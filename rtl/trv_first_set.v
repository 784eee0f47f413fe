// ============================================================================
// trv_first_set.v : lowest set bit by a binary tree
// ============================================================================

module trv_first_set #(
    parameter WIDTH   = 8,
    parameter INDEX_W = 3
) (
    input  wire [  WIDTH-1:0] bits,
    output wire               found,
    output wire [INDEX_W-1:0] index
);

  // Heap-ordered tree, one multiplexer level per index bit. WIDTH must be a
  // power of two, so that the leaves sit on one level in bit order.
  wire [            2*WIDTH-2:0] node_any;
  wire [(2*WIDTH-1)*INDEX_W-1:0] node_index;

  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      localparam [INDEX_W-1:0] POSITION = node;
      assign node_any[WIDTH-1+node] = bits[node];
      assign node_index[(WIDTH-1+node)*INDEX_W+:INDEX_W] = POSITION;
    end
    for (node = 0; node < WIDTH - 1; node = node + 1) begin : g_node
      assign node_any[node] = node_any[2*node+1] || node_any[2*node+2];
      assign node_index[node*INDEX_W+:INDEX_W] = node_any[2*node+1] ?
          node_index[(2*node+1)*INDEX_W+:INDEX_W] : node_index[(2*node+2)*INDEX_W+:INDEX_W];
    end
  endgenerate

  assign found = node_any[0];
  assign index = node_index[0+:INDEX_W];

endmodule
