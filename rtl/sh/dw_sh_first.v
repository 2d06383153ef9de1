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
  localparam integer LEVELS = $clog2(WIDTH);
  localparam integer NODE_W = INDEX_W + DATA_W;

  input wire [WIDTH-1:0] fs_flags;
  input wire [WIDTH*DATA_W-1:0] fs_data;
  output wire fs_any;
  output wire [INDEX_W-1:0] fs_index;
  output wire [DATA_W-1:0] fs_word;

  // Level l holds WIDTH >> l nodes, and each node passes on its lower child
  // when that child is flagged
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = WIDTH >> level;
      wire [NODES-1:0] node_any;
      wire [NODES*NODE_W-1:0] node_word;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          localparam [INDEX_W-1:0] LEAF_INDEX = node;
          assign node_any[node] = fs_flags[node];
          assign node_word[node*NODE_W+:NODE_W] = {LEAF_INDEX, fs_data[node*DATA_W+:DATA_W]};
        end else begin : g_join
          wire lower_any;
          assign lower_any = g_level[level-1].node_any[2*node];
          assign node_any[node] = lower_any | g_level[level-1].node_any[2*node+1];
          assign node_word[node*NODE_W+:NODE_W] = lower_any ?
              g_level[level-1].node_word[2*node*NODE_W+:NODE_W] :
              g_level[level-1].node_word[(2*node+1)*NODE_W+:NODE_W];
        end
      end
    end
  endgenerate

  assign fs_any = g_level[LEVELS].node_any[0];
  assign {fs_index, fs_word} = g_level[LEVELS].node_word[NODE_W-1:0];

endmodule
