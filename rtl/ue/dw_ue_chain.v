// ============================================================================
// dw_ue_chain.v: move chain scan and move registers
// ============================================================================

module dw_ue_chain (
    clk,
    rst_n,
    ex_state_q,
    ex_wide_q,
    ex_restore_q,
    ex_step_rows,
    ex_pred_odd,
    cm_take,
    rs_take,
    rs_fast,
    rs_side,
    rs_dst_row,
    rs_dst_slot,
    rs_src_row,
    rs_src_slot,
    pl_done,
    pl_status,
    pl_err,
    pl_down_ok,
    pl_down_row,
    pl_down_slot,
    pl_down_moves,
    pl_up_ok,
    pl_up_row,
    pl_up_slot,
    pl_up_moves,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    mv_side_q,
    mv_alt_ok_q,
    mv_at_vac_q,
    mv_cur_row_q,
    mv_cur_slot_q,
    mv_left_q,
    mv_done_q,
    mv_value_q,
    mv_mask_q,
    mv_meta_q,
    mv_src_row,
    mv_src_slot,
    mv_next_row,
    mv_next_slot,
    mv_cur_banks,
    mv_src_banks,
    mv_rd_free,
    mv_src_live,
    ex_pred_live,
    ex_rd_rid,
    ex_pred_rid,
    mv_meta,
    mv_new_value,
    mv_new_mask,
    sc_issue,
    sc_row_q,
    sc_slot_q,
    sc_check,
    sc_bad,
    sc_end,
    sc_drained
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [CPL_MOVES_W-1:0] MOVES_MAX = {CPL_MOVES_W{1'b1}};
  localparam [POS_W:0] SCAN_NONE = {(POS_W + 1) {1'b0}};

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [4:0] ex_state_q;
  input wire ex_wide_q;
  input wire ex_restore_q;
  input wire [ROWS-1:0] ex_step_rows;
  input wire ex_pred_odd;
  input wire cm_take;

  input wire rs_take;
  input wire rs_fast;
  input wire rs_side;
  input wire [ROW_W-1:0] rs_dst_row;
  input wire [SLOT_W-1:0] rs_dst_slot;
  input wire [ROW_W-1:0] rs_src_row;
  input wire [SLOT_W-1:0] rs_src_slot;

  input wire pl_done;
  input wire [1:0] pl_status;
  input wire pl_err;
  input wire pl_down_ok;
  input wire [ROW_W-1:0] pl_down_row;
  input wire [SLOT_W-1:0] pl_down_slot;
  input wire [POS_W-1:0] pl_down_moves;
  input wire pl_up_ok;
  input wire [ROW_W-1:0] pl_up_row;
  input wire [SLOT_W-1:0] pl_up_slot;
  input wire [POS_W-1:0] pl_up_moves;

  input wire sh_rec_rd_valid;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;

  output reg mv_side_q;
  output reg mv_alt_ok_q;
  output reg mv_at_vac_q;
  output reg [ROW_W-1:0] mv_cur_row_q;
  output reg [SLOT_W-1:0] mv_cur_slot_q;
  output reg [POS_W-1:0] mv_left_q;
  output reg [CPL_MOVES_W-1:0] mv_done_q;
  output reg [2*KEY_BITS-1:0] mv_value_q;
  output reg [2*KEY_BITS-1:0] mv_mask_q;
  output reg [2*SH_META_W-1:0] mv_meta_q;
  output wire [ROW_W-1:0] mv_src_row;
  output wire [SLOT_W-1:0] mv_src_slot;
  output wire [ROW_W-1:0] mv_next_row;
  output wire [SLOT_W-1:0] mv_next_slot;
  output wire [1:0] mv_cur_banks;
  output wire [1:0] mv_src_banks;
  output wire mv_rd_free;
  output wire mv_src_live;
  output wire ex_pred_live;
  output wire [RID_W-1:0] ex_rd_rid;
  output wire [RID_W-1:0] ex_pred_rid;
  output wire [SH_META_W-1:0] mv_meta;
  output wire [2*KEY_BITS-1:0] mv_new_value;
  output wire [2*KEY_BITS-1:0] mv_new_mask;

  output wire sc_issue;
  output reg [ROW_W-1:0] sc_row_q;
  output reg [SLOT_W-1:0] sc_slot_q;
  output wire sc_check;
  output wire sc_bad;
  output wire sc_end;
  output wire sc_drained;

  // ==========================================================================
  // Chain step and record checks
  // ==========================================================================

  reg [ROW_W-1:0] mv_rs_row_q;
  wire mv_rd_live;
  reg [SLOT_W-1:0] mv_rs_slot_q;
  reg [ROW_W-1:0] mv_step_row_q;
  reg [SLOT_W-1:0] mv_step_slot_q;
  reg [ROW_W-1:0] mv_vac_row_q;
  reg [SLOT_W-1:0] mv_vac_slot_q;
  wire [ROW_W+SLOT_W-1:0] mv_cur_step;
  wire [ROW_W+SLOT_W-1:0] mv_src_step;
  wire [ROW_W+SLOT_W-1:0] mv_vac_step;
  wire [ROW_W-1:0] sc_next_row;
  wire [SLOT_W-1:0] sc_next_slot;
  reg [2*KEY_BITS-1:0] pf_value_q;
  reg [2*KEY_BITS-1:0] pf_mask_q;
  reg [2*SH_META_W-1:0] pf_meta_q;
  wire pf_capture;

  // Source of the move after this one
  assign {mv_next_row, mv_next_slot} = mv_src_step;

  // Rows of the chain
  // A command's chain keeps the rows it was issued over from its first move
  // to its last. The free bitmap words are checked only up to the first move,
  // and a word damaged later would make the chain step into or over a pair.
  reg [ROWS-1:0] mv_rows_q;
  wire mv_rows_hold;
  wire [ROWS-1:0] mv_rows;

  assign mv_rows_hold = ~ex_restore_q & ((ex_state_q == EX_MV_DST) | (ex_state_q == EX_MV_OLD) |
      (((ex_state_q == EX_MV_SRC) | (ex_state_q == EX_MV_ISSUE)) &
       (mv_done_q != {CPL_MOVES_W{1'b0}})));
  assign mv_rows = mv_rows_hold ? mv_rows_q : ex_step_rows;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mv_rows_q <= {ROWS{1'b0}};
    else mv_rows_q <= mv_rows;
  end

  // The next move's record returns while this move's records are written
  assign pf_capture = sh_rec_rd_valid & ((ex_state_q == EX_MV_DST) | (ex_state_q == EX_MV_OLD) |
                                         (ex_state_q == EX_BOUND));

  dw_ue_move u_move (
      .ex_wide_q     (ex_wide_q),
      .ex_restore_q  (ex_restore_q),
      .ex_step_rows  (mv_rows),
      .mv_side_q     (mv_side_q),
      .mv_cur_row_q  (mv_cur_row_q),
      .mv_cur_slot_q (mv_cur_slot_q),
      .mv_rs_row_q   (mv_rs_row_q),
      .mv_rs_slot_q  (mv_rs_slot_q),
      .mv_step_row_q (mv_step_row_q),
      .mv_step_slot_q(mv_step_slot_q),
      .mv_vac_row_q  (mv_vac_row_q),
      .mv_vac_slot_q (mv_vac_slot_q),
      .sc_row_q      (sc_row_q),
      .sc_slot_q     (sc_slot_q),
      .mv_value_q    (mv_value_q),
      .mv_mask_q     (mv_mask_q),
      .mv_meta_q     (mv_meta_q),
      .ex_pred_odd   (ex_pred_odd),
      .sh_rec_rd_meta(sh_rec_rd_meta),
      .sh_rec_rd_ded (sh_rec_rd_ded),
      .mv_src_row    (mv_src_row),
      .mv_src_slot   (mv_src_slot),
      .mv_cur_step   (mv_cur_step),
      .mv_src_step   (mv_src_step),
      .mv_vac_step   (mv_vac_step),
      .sc_next_row   (sc_next_row),
      .sc_next_slot  (sc_next_slot),
      .mv_cur_banks  (mv_cur_banks),
      .mv_src_banks  (mv_src_banks),
      .mv_rd_live    (mv_rd_live),
      .mv_rd_free    (mv_rd_free),
      .mv_src_live   (mv_src_live),
      .ex_pred_live  (ex_pred_live),
      .ex_rd_rid     (ex_rd_rid),
      .ex_pred_rid   (ex_pred_rid),
      .mv_meta       (mv_meta),
      .mv_new_value  (mv_new_value),
      .mv_new_mask   (mv_new_mask)
  );

  // ==========================================================================
  // Scan reads
  // ==========================================================================

  // Side 0 has its vacancy before the boundary in position order and walks
  // its chain toward higher positions. Side 1 walks the other way.
  reg [POS_W-1:0] mv_moves_q;
  reg [ROW_W-1:0] mv_alt_row_q;
  reg [SLOT_W-1:0] mv_alt_slot_q;
  reg [POS_W-1:0] mv_alt_moves_q;
  reg [POS_W:0] sc_left_q;
  reg [1:0] sc_out_q;
  reg sc_drop_q;

  wire sc_ret;
  wire mv_start;
  wire mv_pick_down;

  // A read may go in the cycle an earlier one returns, so two in flight keep
  // one read per cycle. Returns left over from an abandoned side are dropped.
  assign sc_ret = (ex_state_q == EX_SCAN) & sh_rec_rd_valid;
  assign sc_check = sc_ret & ~sc_drop_q;
  assign sc_issue = (ex_state_q == EX_SCAN) & ~sc_drop_q & (sc_left_q != SCAN_NONE) &
      ((sc_out_q != 2'd2) | sc_ret);
  assign sc_bad = mv_at_vac_q ? ~mv_rd_free : ~mv_rd_live;
  assign sc_end = (mv_left_q == {POS_W{1'b0}});
  assign sc_drained = sc_drop_q & (sc_out_q == 2'd0);

  // Nearer vacancy first, the one before the boundary on a tie
  assign mv_pick_down = pl_down_ok & (~pl_up_ok | (pl_down_moves <= pl_up_moves));
  assign mv_start = (ex_state_q == EX_PLACE) & pl_done & ~pl_err & (pl_status == PL_MOVE) &
      (pl_down_ok | pl_up_ok);

  // ==========================================================================
  // Registers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_side_q <= 1'b0;
      mv_alt_ok_q <= 1'b0;
      mv_vac_row_q <= {ROW_W{1'b0}};
      mv_vac_slot_q <= {SLOT_W{1'b0}};
      mv_moves_q <= {POS_W{1'b0}};
      mv_alt_row_q <= {ROW_W{1'b0}};
      mv_alt_slot_q <= {SLOT_W{1'b0}};
      mv_alt_moves_q <= {POS_W{1'b0}};
      mv_at_vac_q <= 1'b0;
      mv_cur_row_q <= {ROW_W{1'b0}};
      mv_cur_slot_q <= {SLOT_W{1'b0}};
      mv_left_q <= {POS_W{1'b0}};
      mv_done_q <= {CPL_MOVES_W{1'b0}};
      mv_value_q <= {(2 * KEY_BITS) {1'b0}};
      mv_mask_q <= {(2 * KEY_BITS) {1'b0}};
      mv_meta_q <= {(2 * SH_META_W) {1'b0}};
      mv_rs_row_q <= {ROW_W{1'b0}};
      mv_step_row_q <= {ROW_W{1'b0}};
      mv_step_slot_q <= {SLOT_W{1'b0}};
      mv_rs_slot_q <= {SLOT_W{1'b0}};
      sc_row_q <= {ROW_W{1'b0}};
      sc_slot_q <= {SLOT_W{1'b0}};
      sc_left_q <= SCAN_NONE;
      sc_out_q <= 2'd0;
      sc_drop_q <= 1'b0;
    end else begin
      sc_out_q <= sc_out_q + {1'b0, sc_issue} - {1'b0, sc_ret};

      // Chain source: the step from the position the chain stands on, taken
      // with the new position wherever the next cycle can use it. After a
      // new start or a side change it is ready a cycle later, before the
      // first scan read returns.
      if ((sc_check && !sc_bad && !sc_end) || (ex_state_q == EX_MV_OLD))
        {mv_step_row_q, mv_step_slot_q} <= mv_src_step;
      else if (sc_check && !sc_bad) {mv_step_row_q, mv_step_slot_q} <= mv_vac_step;
      else {mv_step_row_q, mv_step_slot_q} <= mv_cur_step;

      // A restoration move is a one-move chain with its own source
      if (rs_take) begin
        mv_side_q <= rs_side;
        mv_cur_row_q <= rs_dst_row;
        mv_cur_slot_q <= rs_dst_slot;
        mv_rs_row_q <= rs_src_row;
        mv_rs_slot_q <= rs_src_slot;
        mv_left_q <= POS_ONE;
      end
      if (cm_take) mv_done_q <= {CPL_MOVES_W{1'b0}};

      if (mv_start) begin
        mv_side_q <= ~mv_pick_down;
        mv_alt_ok_q <= mv_pick_down ? pl_up_ok : pl_down_ok;
        mv_vac_row_q <= mv_pick_down ? pl_down_row : pl_up_row;
        mv_vac_slot_q <= mv_pick_down ? pl_down_slot : pl_up_slot;
        mv_moves_q <= mv_pick_down ? pl_down_moves : pl_up_moves;
        mv_alt_row_q <= mv_pick_down ? pl_up_row : pl_down_row;
        mv_alt_slot_q <= mv_pick_down ? pl_up_slot : pl_down_slot;
        mv_alt_moves_q <= mv_pick_down ? pl_up_moves : pl_down_moves;
        mv_cur_row_q <= mv_pick_down ? pl_down_row : pl_up_row;
        mv_cur_slot_q <= mv_pick_down ? pl_down_slot : pl_up_slot;
        mv_left_q <= mv_pick_down ? pl_down_moves : pl_up_moves;
        mv_at_vac_q <= 1'b1;
        sc_row_q <= mv_pick_down ? pl_down_row : pl_up_row;
        sc_slot_q <= mv_pick_down ? pl_down_slot : pl_up_slot;
        sc_left_q <= {1'b0, mv_pick_down ? pl_down_moves : pl_up_moves} + 1'b1;
        sc_drop_q <= 1'b0;
      end

      // scan reads ahead, checks in order
      if (sc_issue) begin
        sc_row_q  <= sc_next_row;
        sc_slot_q <= sc_next_slot;
        sc_left_q <= sc_left_q - 1'b1;
      end

      if (sc_drained) begin
        sc_drop_q <= 1'b0;
        sc_row_q  <= mv_vac_row_q;
        sc_slot_q <= mv_vac_slot_q;
        sc_left_q <= {1'b0, mv_moves_q} + 1'b1;
      end

      if (sc_check) begin
        if (sc_bad) begin
          sc_drop_q <= 1'b1;
          sc_left_q <= SCAN_NONE;
          if (mv_alt_ok_q) begin
            mv_side_q <= ~mv_side_q;
            mv_alt_ok_q <= 1'b0;
            mv_vac_row_q <= mv_alt_row_q;
            mv_vac_slot_q <= mv_alt_slot_q;
            mv_moves_q <= mv_alt_moves_q;
            mv_cur_row_q <= mv_alt_row_q;
            mv_cur_slot_q <= mv_alt_slot_q;
            mv_left_q <= mv_alt_moves_q;
            mv_at_vac_q <= 1'b1;
          end
        end else if (sc_end) begin
          mv_cur_row_q <= mv_vac_row_q;
          mv_cur_slot_q <= mv_vac_slot_q;
          mv_left_q <= mv_moves_q;
        end else begin
          mv_cur_row_q <= mv_src_row;
          mv_cur_slot_q <= mv_src_slot;
          mv_left_q <= mv_left_q - POS_ONE;
          mv_at_vac_q <= 1'b0;
        end
      end

      // moved rule, read now or during the move before, then the step to
      // the slot it left
      if ((ex_state_q == EX_MV_SRC) && sh_rec_rd_valid) begin
        mv_value_q <= sh_rec_rd_value;
        mv_mask_q  <= sh_rec_rd_mask;
        mv_meta_q  <= sh_rec_rd_meta;
      end else if (rs_take && rs_fast) begin
        mv_value_q <= pf_value_q;
        mv_mask_q  <= pf_mask_q;
        mv_meta_q  <= pf_meta_q;
      end

      if (ex_state_q == EX_MV_OLD) begin
        if (mv_done_q != MOVES_MAX) mv_done_q <= mv_done_q + 1'b1;
        mv_cur_row_q <= mv_src_row;
        mv_cur_slot_q <= mv_src_slot;
        mv_left_q <= mv_left_q - POS_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (pf_capture) begin
      pf_value_q <= sh_rec_rd_value;
      pf_mask_q  <= sh_rec_rd_mask;
      pf_meta_q  <= sh_rec_rd_meta;
    end
  end

endmodule
