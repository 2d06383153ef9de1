// ============================================================================
// dw_pr.v: pair merge, row encoders and cross-row merge
// ============================================================================

module dw_pr (
    clk,
    rst_n,
    bv_out_vec,
    bv_out_ded,
    bv_out_side,
    pr_out_hit,
    pr_out_pos,
    pr_out_ded,
    pr_out_side
);

  `include "dw_acl_defs.vh"

  // ==========================================================================
  // Encoder geometry
  // ==========================================================================

  localparam integer PR_GROUP_SLOTS = (SLOTS > 16) ? 16 : SLOTS;
  localparam integer PR_GROUPS = SLOTS / PR_GROUP_SLOTS;
  localparam integer PR_INDEX_W = (PR_GROUP_SLOTS > 1) ? $clog2(PR_GROUP_SLOTS) : 1;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;

  input wire [ROWS*SLOTS-1:0] bv_out_vec;
  input wire [ROWS-1:0] bv_out_ded;
  input wire [SIDE_W-1:0] bv_out_side;

  output reg pr_out_hit;
  output reg [POS_W-1:0] pr_out_pos;
  output reg pr_out_ded;
  output reg [SIDE_W-1:0] pr_out_side;

  // ==========================================================================
  // Pair merge
  // ==========================================================================

  wire [ROWS-1:0] pr_row_mask;
  wire [PAIRS-1:0] pr_pair_wide;
  wire [ROWS*SLOTS-1:0] pr_merged_vec;
  wire [ROWS-1:0] pr_merged_ded;

  assign pr_row_mask  = bv_out_side[SD_ROWMASK+:ROWS];
  assign pr_pair_wide = bv_out_side[SD_WIDE+:PAIRS];

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire [SLOTS-1:0] even_vec;
      wire [SLOTS-1:0] odd_vec;

      assign even_vec = bv_out_vec[(2*pair)*SLOTS+:SLOTS];
      assign odd_vec = bv_out_vec[(2*pair+1)*SLOTS+:SLOTS];

      // A wide rule matches on the even row only, and only when both halves do
      assign pr_merged_vec[(2*pair)*SLOTS+:SLOTS] =
          (even_vec & (pr_pair_wide[pair] ? odd_vec : {SLOTS{1'b1}})) &
          {SLOTS{pr_row_mask[2*pair]}};
      assign pr_merged_vec[(2*pair+1)*SLOTS+:SLOTS] =
          odd_vec & {SLOTS{~pr_pair_wide[pair] & pr_row_mask[2*pair+1]}};

      assign pr_merged_ded[2*pair] = bv_out_ded[2*pair] |
          (pr_pair_wide[pair] & bv_out_ded[2*pair+1]);
      assign pr_merged_ded[2*pair+1] = ~pr_pair_wide[pair] & bv_out_ded[2*pair+1];
    end
  endgenerate

  // ==========================================================================
  // Stage 1: group encoders
  // ==========================================================================

  wire [ROWS*PR_GROUPS-1:0] pr_grp_hit_s0;
  wire [ROWS*PR_GROUPS*PR_INDEX_W-1:0] pr_grp_index_s0;
  reg [ROWS*PR_GROUPS-1:0] pr_grp_hit_s1;
  reg [ROWS*PR_GROUPS*PR_INDEX_W-1:0] pr_grp_index_s1;
  reg pr_ded_s1;
  reg [SIDE_W-1:0] pr_side_s1;

  genvar row;
  genvar group;
  genvar leaf;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row_enc
      for (group = 0; group < PR_GROUPS; group = group + 1) begin : g_group
        wire [PR_GROUP_SLOTS*PR_INDEX_W-1:0] leaf_index;

        for (leaf = 0; leaf < PR_GROUP_SLOTS; leaf = leaf + 1) begin : g_leaf
          localparam [PR_INDEX_W-1:0] LEAF_INDEX = leaf;
          assign leaf_index[leaf*PR_INDEX_W+:PR_INDEX_W] = LEAF_INDEX;
        end

        dw_pr_tree #(
            .WIDTH (PR_GROUP_SLOTS),
            .DATA_W(PR_INDEX_W)
        ) u_group_tree (
            .leaf_hit (pr_merged_vec[row*SLOTS+group*PR_GROUP_SLOTS+:PR_GROUP_SLOTS]),
            .leaf_data(leaf_index),
            .tree_hit (pr_grp_hit_s0[row*PR_GROUPS+group]),
            .tree_data(pr_grp_index_s0[(row*PR_GROUPS+group)*PR_INDEX_W+:PR_INDEX_W])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_grp_hit_s1 <= {(ROWS * PR_GROUPS) {1'b0}};
      pr_ded_s1 <= 1'b0;
      pr_side_s1 <= {SIDE_W{1'b0}};
    end else begin
      pr_grp_hit_s1 <= pr_grp_hit_s0;
      pr_ded_s1 <= |(pr_merged_ded & pr_row_mask);
      pr_side_s1 <= bv_out_side;
    end
  end

  always @(posedge clk) begin
    pr_grp_index_s1 <= pr_grp_index_s0;
  end

  // ==========================================================================
  // Stage 2: group select per row
  // ==========================================================================

  wire [ROWS-1:0] pr_row_hit_s1;
  wire [ROWS*SLOT_W-1:0] pr_row_slot_s1;
  reg [ROWS-1:0] pr_row_hit_s2;
  reg [ROWS*SLOT_W-1:0] pr_row_slot_s2;
  reg pr_ded_s2;
  reg [SIDE_W-1:0] pr_side_s2;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row_sel
      if (PR_GROUPS == 1) begin : g_single
        assign pr_row_hit_s1[row] = pr_grp_hit_s1[row];
        assign pr_row_slot_s1[row*SLOT_W+:SLOT_W] = pr_grp_index_s1[row*PR_INDEX_W+:PR_INDEX_W];
      end else begin : g_tree
        localparam integer GROUP_W = SLOT_W - PR_INDEX_W;

        wire [PR_GROUPS*SLOT_W-1:0] group_slot;

        for (group = 0; group < PR_GROUPS; group = group + 1) begin : g_group
          localparam [GROUP_W-1:0] GROUP_INDEX = group;
          assign group_slot[group*SLOT_W+:SLOT_W] = {
            GROUP_INDEX, pr_grp_index_s1[(row*PR_GROUPS+group)*PR_INDEX_W+:PR_INDEX_W]
          };
        end

        dw_pr_tree #(
            .WIDTH (PR_GROUPS),
            .DATA_W(SLOT_W)
        ) u_row_tree (
            .leaf_hit (pr_grp_hit_s1[row*PR_GROUPS+:PR_GROUPS]),
            .leaf_data(group_slot),
            .tree_hit (pr_row_hit_s1[row]),
            .tree_data(pr_row_slot_s1[row*SLOT_W+:SLOT_W])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_row_hit_s2 <= {ROWS{1'b0}};
      pr_ded_s2 <= 1'b0;
      pr_side_s2 <= {SIDE_W{1'b0}};
    end else begin
      pr_row_hit_s2 <= pr_row_hit_s1;
      pr_ded_s2 <= pr_ded_s1;
      pr_side_s2 <= pr_side_s1;
    end
  end

  always @(posedge clk) begin
    pr_row_slot_s2 <= pr_row_slot_s1;
  end

  // ==========================================================================
  // Stage 3: cross-row merge
  // ==========================================================================

  wire [ROWS*POS_W-1:0] pr_row_pos_s2;
  wire pr_hit_s2;
  wire [POS_W-1:0] pr_pos_s2;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row_pos
      localparam [ROW_W-1:0] ROW_INDEX = row;
      assign pr_row_pos_s2[row*POS_W+:POS_W] = {ROW_INDEX, pr_row_slot_s2[row*SLOT_W+:SLOT_W]};
    end
  endgenerate

  dw_pr_tree #(
      .WIDTH (ROWS),
      .DATA_W(POS_W)
  ) u_cross_tree (
      .leaf_hit (pr_row_hit_s2),
      .leaf_data(pr_row_pos_s2),
      .tree_hit (pr_hit_s2),
      .tree_data(pr_pos_s2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_out_hit  <= 1'b0;
      pr_out_ded  <= 1'b0;
      pr_out_side <= {SIDE_W{1'b0}};
    end else begin
      pr_out_hit  <= pr_hit_s2;
      pr_out_ded  <= pr_ded_s2;
      pr_out_side <= pr_side_s2;
    end
  end

  always @(posedge clk) begin
    pr_out_pos <= pr_pos_s2;
  end

endmodule
