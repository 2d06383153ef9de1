// ============================================================================
// dw_pr_tree.v: lowest-index select tree with payload
// ============================================================================

module dw_pr_tree (
    leaf_hit,
    leaf_data,
    tree_hit,
    tree_data
);

  parameter WIDTH = 16;
  parameter DATA_W = 4;

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam integer LEAVES = 1 << LEVELS;

  input wire [WIDTH-1:0] leaf_hit;
  input wire [WIDTH*DATA_W-1:0] leaf_data;
  output wire tree_hit;
  output wire [DATA_W-1:0] tree_data;

  // Each node passes on its lower child when that child hits, so the root
  // holds the payload of the lowest hitting leaf after LEVELS mux levels.
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = LEAVES >> level;

      wire [NODES-1:0] node_hit;
      wire [NODES*DATA_W-1:0] node_data;

      if (level == 0) begin : g_leaf
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          if (node < WIDTH) begin : g_used
            assign node_hit[node] = leaf_hit[node];
            assign node_data[node*DATA_W+:DATA_W] = leaf_data[node*DATA_W+:DATA_W];
          end else begin : g_pad
            assign node_hit[node] = 1'b0;
            assign node_data[node*DATA_W+:DATA_W] = {DATA_W{1'b0}};
          end
        end
      end else begin : g_merge
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire lower_hit;
          wire upper_hit;
          wire [DATA_W-1:0] lower_data;
          wire [DATA_W-1:0] upper_data;

          assign lower_hit = g_level[level-1].node_hit[2*node];
          assign upper_hit = g_level[level-1].node_hit[2*node+1];
          assign lower_data = g_level[level-1].node_data[2*node*DATA_W+:DATA_W];
          assign upper_data = g_level[level-1].node_data[(2*node+1)*DATA_W+:DATA_W];

          assign node_hit[node] = lower_hit | upper_hit;
          assign node_data[node*DATA_W+:DATA_W] = lower_hit ? lower_data : upper_data;
        end
      end
    end
  endgenerate

  assign tree_hit  = g_level[LEVELS].node_hit[0];
  assign tree_data = g_level[LEVELS].node_data[DATA_W-1:0];

endmodule
