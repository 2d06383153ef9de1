// ============================================================================
// dw_sh_first.v: lowest flagged slot and its data, balanced tree
// ============================================================================

module dw_sh_first (
    fs_flags,
    fs_data,
    fs_any,
    fs_index,
    fs_word
);

  parameter integer WIDTH = 16;
  parameter integer DATA_W = 8;

  localparam integer INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam integer NODE_W = INDEX_W + DATA_W;

  input wire [WIDTH-1:0] fs_flags;
  input wire [WIDTH*DATA_W-1:0] fs_data;
  output wire fs_any;
  output wire [INDEX_W-1:0] fs_index;
  output wire [DATA_W-1:0] fs_word;

  // Heap order: node n has children 2n (lower slots) and 2n+1
  wire [2*WIDTH-1:1] node_any;
  wire [2*WIDTH*NODE_W-1:NODE_W] node_word;

  genvar node;
  generate
    for (node = 0; node < WIDTH; node = node + 1) begin : g_leaf
      localparam [INDEX_W-1:0] LEAF_INDEX = node;
      assign node_any[WIDTH+node] = fs_flags[node];
      assign node_word[(WIDTH+node)*NODE_W+:NODE_W] = {LEAF_INDEX, fs_data[node*DATA_W+:DATA_W]};
    end

    for (node = WIDTH - 1; node >= 1; node = node - 1) begin : g_node
      assign node_any[node] = node_any[2*node] | node_any[2*node+1];
      assign node_word[node*NODE_W+:NODE_W] = node_any[2*node] ?
          node_word[2*node*NODE_W+:NODE_W] : node_word[(2*node+1)*NODE_W+:NODE_W];
    end
  endgenerate

  assign fs_any = node_any[1];
  assign {fs_index, fs_word} = node_word[NODE_W+:NODE_W];

endmodule
