// ============================================================================
// dw_rg_first.v: lowest set request, balanced tree encoder
// ============================================================================

module dw_rg_first (
    first_req,
    first_found,
    first_index
);

  parameter WIDTH = 8;

  localparam INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam SPAN = 1 << INDEX_W;

  input wire [WIDTH-1:0] first_req;
  output wire first_found;
  output wire [INDEX_W-1:0] first_index;

  // Node 1 is the root and nodes SPAN to 2*SPAN-1 are the leaves
  wire [2*SPAN-1:1] first_node_found;
  wire [2*SPAN*INDEX_W-1:INDEX_W] first_node_index;

  genvar node;
  generate
    for (node = SPAN; node < 2 * SPAN; node = node + 1) begin : g_leaf
      localparam integer LEAF = node - SPAN;
      localparam [INDEX_W-1:0] LEAF_INDEX = LEAF[INDEX_W-1:0];
      if (node - SPAN < WIDTH) begin : g_used
        assign first_node_found[node] = first_req[node-SPAN];
      end else begin : g_pad
        assign first_node_found[node] = 1'b0;
      end
      assign first_node_index[node*INDEX_W+:INDEX_W] = LEAF_INDEX;
    end

    for (node = 1; node < SPAN; node = node + 1) begin : g_inner
      assign first_node_found[node] = first_node_found[2*node] | first_node_found[2*node+1];
      assign first_node_index[node*INDEX_W+:INDEX_W] = first_node_found[2*node] ?
          first_node_index[2*node*INDEX_W+:INDEX_W] : first_node_index[(2*node+1)*INDEX_W+:INDEX_W];
    end
  endgenerate

  assign first_found = first_node_found[1];
  assign first_index = first_node_index[INDEX_W+:INDEX_W];

endmodule
