// ============================================================================
// dw_ue_penc.v: lowest-set-bit encoder on a balanced tree
// ============================================================================

module dw_ue_penc (
    bits,
    any,
    index
);

  parameter WIDTH = 16;

  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire [WIDTH-1:0] bits;
  output wire any;
  output wire [IDX_W-1:0] index;

  // Heap order: node n has children 2n (lower slots) and 2n+1
  wire [2*WIDTH-1:1] node_any;
  wire [2*WIDTH*IDX_W-1:IDX_W] node_index;

  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      localparam [IDX_W-1:0] LEAF_INDEX = node;
      assign node_any[WIDTH+node] = bits[node];
      assign node_index[(WIDTH+node)*IDX_W+:IDX_W] = LEAF_INDEX;
    end

    for (node = WIDTH - 1; node >= 1; node = node - 1) begin : g_node
      assign node_any[node] = node_any[2*node] | node_any[2*node+1];
      assign node_index[node*IDX_W+:IDX_W] = node_any[2*node] ?
          node_index[2*node*IDX_W+:IDX_W] : node_index[(2*node+1)*IDX_W+:IDX_W];
    end
  endgenerate

  assign any   = node_any[1];
  assign index = node_index[IDX_W+:IDX_W];

endmodule
