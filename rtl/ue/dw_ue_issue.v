// ============================================================================
// dw_ue_issue.v: token programs, completion fields and placement requests
// ============================================================================

module dw_ue_issue (
    ex_state_q,
    ex_first_q,
    ex_prog_q,
    ex_status_q,
    ex_write_rule,
    ex_bnd_rows_q,
    ex_op_q,
    ex_tag_q,
    ex_rid_q,
    ex_rid,
    ex_prof_q,
    ex_wide_q,
    ex_unbind_q,
    ex_prio_q,
    ex_act_q,
    ex_age_q,
    ex_is_modify,
    ex_is_read,
    ex_pair,
    ex_prof_wide,
    ex_new_value,
    ex_new_mask,
    ex_pos_q,
    ex_pos_row,
    ex_pos_slot,
    ex_pos_wide,
    ex_pos_prof,
    ex_pos_banks,
    ex_pos_prio,
    ex_pos_act,
    ex_value_q,
    ex_mask_q,
    ex_tgt_row_q,
    ex_tgt_slot_q,
    ex_tgt_banks,
    ex_tgt_state_q,
    ex_tgt_value_q,
    ex_tgt_mask_q,
    ex_pred_row_q,
    ex_pred_slot_q,
    ex_predv_q,
    ex_pred_q,
    ex_resend_q,
    ue_bind_state,
    ex_issue,
    mv_issue,
    bd_issue,
    er_issue,
    mv_cur_row_q,
    mv_cur_slot_q,
    mv_cur_banks,
    mv_src_row,
    mv_src_slot,
    mv_act,
    mv_rid,
    mv_new_value,
    mv_new_mask,
    mv_done_q,
    pl_start,
    pl_bounds,
    pl_prio,
    pl_excl_en,
    pl_excl_row,
    pl_excl_slot,
    pl_bnd_row,
    pd_start,
    pd_row,
    pd_slot,
    tk_start,
    tk_prog,
    tk_row,
    tk_slot,
    tk_wide,
    tk_old_row,
    tk_old_slot,
    tk_act,
    tk_rid,
    tk_rowen,
    tk_new_value,
    tk_new_mask,
    tk_old_state,
    tk_old_value,
    tk_old_mask,
    tk_bind_pair,
    tk_bind_bound,
    tk_bind_prof,
    tk_bind_wide,
    cp_load,
    cp_move,
    cp_erase,
    cp_moves,
    cp_op,
    cp_status,
    cp_tag,
    cp_rid,
    cp_pos,
    cp_prio,
    cp_prof,
    cp_wide,
    cp_act,
    cp_beats,
    cp_data,
    cp_age,
    cp_pred,
    cp_predv
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire [4:0] ex_state_q;
  input wire ex_first_q;
  input wire [2:0] ex_prog_q;
  input wire [7:0] ex_status_q;
  input wire ex_write_rule;
  input wire [ROWS-1:0] ex_bnd_rows_q;
  input wire [CMD_OP_W-1:0] ex_op_q;
  input wire [CMD_TAG_W-1:0] ex_tag_q;
  input wire [CMD_RID_W-1:0] ex_rid_q;
  input wire [RID_W-1:0] ex_rid;
  input wire [PROF_W-1:0] ex_prof_q;
  input wire ex_wide_q;
  input wire ex_unbind_q;
  input wire [PRIO_W-1:0] ex_prio_q;
  input wire [ACT_W-1:0] ex_act_q;
  input wire [15:0] ex_age_q;
  input wire ex_is_modify;
  input wire ex_is_read;
  input wire [PAIR_W-1:0] ex_pair;
  input wire ex_prof_wide;
  input wire [2*KEY_BITS-1:0] ex_new_value;
  input wire [2*KEY_BITS-1:0] ex_new_mask;
  input wire [POS_W-1:0] ex_pos_q;
  input wire [ROW_W-1:0] ex_pos_row;
  input wire [SLOT_W-1:0] ex_pos_slot;
  input wire ex_pos_wide;
  input wire [PROF_W-1:0] ex_pos_prof;
  input wire [1:0] ex_pos_banks;
  input wire [PRIO_W-1:0] ex_pos_prio;
  input wire [ACT_W-1:0] ex_pos_act;
  input wire [2*KEY_BITS-1:0] ex_value_q;
  input wire [2*KEY_BITS-1:0] ex_mask_q;
  input wire [ROW_W-1:0] ex_tgt_row_q;
  input wire [SLOT_W-1:0] ex_tgt_slot_q;
  input wire [1:0] ex_tgt_banks;
  input wire [3:0] ex_tgt_state_q;
  input wire [2*KEY_BITS-1:0] ex_tgt_value_q;
  input wire [2*KEY_BITS-1:0] ex_tgt_mask_q;
  input wire [ROW_W-1:0] ex_pred_row_q;
  input wire [SLOT_W-1:0] ex_pred_slot_q;
  input wire ex_predv_q;
  input wire [RID_W-1:0] ex_pred_q;
  input wire ex_resend_q;
  input wire [PAIRS*BIND_W-1:0] ue_bind_state;
  input wire ex_issue;
  input wire mv_issue;
  input wire bd_issue;
  input wire er_issue;
  input wire [ROW_W-1:0] mv_cur_row_q;
  input wire [SLOT_W-1:0] mv_cur_slot_q;
  input wire [1:0] mv_cur_banks;
  input wire [ROW_W-1:0] mv_src_row;
  input wire [SLOT_W-1:0] mv_src_slot;
  input wire [ACT_W-1:0] mv_act;
  input wire [RID_W-1:0] mv_rid;
  input wire [2*KEY_BITS-1:0] mv_new_value;
  input wire [2*KEY_BITS-1:0] mv_new_mask;
  input wire [CPL_MOVES_W-1:0] mv_done_q;

  output wire pl_start;
  output wire pl_bounds;
  output wire [PRIO_W-1:0] pl_prio;
  output wire pl_excl_en;
  output wire [ROW_W-1:0] pl_excl_row;
  output wire [SLOT_W-1:0] pl_excl_slot;
  output reg [ROW_W-1:0] pl_bnd_row;
  output wire pd_start;
  output wire [ROW_W-1:0] pd_row;
  output wire [SLOT_W-1:0] pd_slot;

  output wire tk_start;
  output wire [2:0] tk_prog;
  output wire [ROW_W-1:0] tk_row;
  output wire [SLOT_W-1:0] tk_slot;
  output wire tk_wide;
  output wire [ROW_W-1:0] tk_old_row;
  output wire [SLOT_W-1:0] tk_old_slot;
  output wire [ACT_W-1:0] tk_act;
  output wire [RID_W-1:0] tk_rid;
  output wire [1:0] tk_rowen;
  output wire [2*KEY_BITS-1:0] tk_new_value;
  output wire [2*KEY_BITS-1:0] tk_new_mask;
  output wire [3:0] tk_old_state;
  output wire [2*KEY_BITS-1:0] tk_old_value;
  output wire [2*KEY_BITS-1:0] tk_old_mask;
  output wire [PAIR_W-1:0] tk_bind_pair;
  output wire tk_bind_bound;
  output wire [PROF_W-1:0] tk_bind_prof;
  output wire tk_bind_wide;

  output wire cp_load;
  output wire cp_move;
  output wire cp_erase;
  output wire [CPL_MOVES_W-1:0] cp_moves;
  output wire [CMD_OP_W-1:0] cp_op;
  output wire [7:0] cp_status;
  output wire [CMD_TAG_W-1:0] cp_tag;
  output wire [CMD_RID_W-1:0] cp_rid;
  output reg [CPL_POS_W-1:0] cp_pos;
  output wire [PRIO_W-1:0] cp_prio;
  output wire [PROF_W-1:0] cp_prof;
  output wire cp_wide;
  output wire [ACT_W-1:0] cp_act;
  output wire [2:0] cp_beats;
  output reg [DATA_BEATS*BEAT_W-1:0] cp_data;
  output wire [15:0] cp_age;
  output reg [CPL_PRED_W-1:0] cp_pred;
  output wire cp_predv;

  // ==========================================================================
  // Placement and bounds requests
  // ==========================================================================

  // Lowest row whose bounds are still to refresh
  integer bnd_index;

  always @(*) begin
    pl_bnd_row = {ROW_W{1'b0}};
    for (bnd_index = ROWS - 1; bnd_index >= 0; bnd_index = bnd_index - 1)
    if (ex_bnd_rows_q[bnd_index]) pl_bnd_row = bnd_index[ROW_W-1:0];
  end

  assign pl_start = ex_first_q & ((ex_state_q == EX_PLACE) |
                                  ((ex_state_q == EX_BOUND) & (|ex_bnd_rows_q)));
  assign pl_bounds = (ex_state_q != EX_PLACE);
  assign pl_prio = ex_prio_q;
  assign pl_excl_en = ex_is_modify;
  assign pl_excl_row = ex_pos_row;
  assign pl_excl_slot = ex_pos_slot;
  assign pd_start = ex_first_q & (ex_state_q == EX_PRED);
  assign pd_row = ex_pred_row_q;
  assign pd_slot = ex_pred_slot_q;

  // ==========================================================================
  // Token program
  // ==========================================================================

  // A move writes the rule at the current chain position and clears it at
  // the next one
  assign tk_start = ex_issue | mv_issue | bd_issue | er_issue;
  assign tk_prog = mv_issue ? PRG_MOVE : (er_issue ? PRG_ERASE : ex_prog_q);
  assign tk_row = mv_issue ? mv_cur_row_q :
      (((ex_prog_q == PRG_ACTION) | er_issue) ? ex_pos_row : ex_tgt_row_q);
  assign tk_slot = mv_issue ? mv_cur_slot_q :
      (((ex_prog_q == PRG_ACTION) | er_issue) ? ex_pos_slot : ex_tgt_slot_q);
  assign tk_wide = (ex_write_rule | mv_issue) ? ex_wide_q : ex_pos_wide;
  assign tk_old_row = mv_issue ? mv_src_row : ex_pos_row;
  assign tk_old_slot = mv_issue ? mv_src_slot : ex_pos_slot;
  assign tk_act = mv_issue ? mv_act : ex_act_q;
  assign tk_rid = mv_issue ? mv_rid : ex_rid;
  assign tk_rowen = mv_issue ? mv_cur_banks : (er_issue ? ex_pos_banks : ex_tgt_banks);
  assign tk_new_value = mv_issue ? mv_new_value : ex_new_value;
  assign tk_new_mask = mv_issue ? mv_new_mask : ex_new_mask;
  assign tk_old_state = ex_tgt_state_q;
  assign tk_old_value = ex_tgt_value_q;
  assign tk_old_mask = ex_tgt_mask_q;
  assign tk_bind_pair = ex_pair;
  assign tk_bind_bound = ex_resend_q ? ue_bind_state[ex_pair*BIND_W+BD_BOUND] : ~ex_unbind_q;
  assign tk_bind_prof = ex_resend_q ? ue_bind_state[ex_pair*BIND_W+BD_PROF_LSB+:PROF_W] :
      (ex_unbind_q ? {PROF_W{1'b0}} : ex_prof_q);
  assign tk_bind_wide = ex_resend_q ? ue_bind_state[ex_pair*BIND_W+BD_WIDE] :
      (~ex_unbind_q & ex_prof_wide);

  // ==========================================================================
  // Completion
  // ==========================================================================

  wire ex_read_ok;

  assign ex_read_ok = ex_is_read & (ex_status_q == ST_OK);
  assign cp_load = ex_issue;
  assign cp_move = mv_issue;
  assign cp_erase = er_issue;
  assign cp_moves = (ex_status_q == ST_OK) ? mv_done_q : {CPL_MOVES_W{1'b0}};
  assign cp_op = ex_op_q;
  assign cp_status = ex_status_q;
  assign cp_tag = ex_tag_q;
  assign cp_rid = ex_rid_q;
  assign cp_prio = ex_read_ok ? ex_pos_prio : {PRIO_W{1'b0}};
  assign cp_prof = ex_read_ok ? ex_pos_prof : {PROF_W{1'b0}};
  assign cp_wide = ex_read_ok & ex_pos_wide;
  assign cp_act = ex_read_ok ? ex_pos_act : {ACT_W{1'b0}};
  assign cp_beats = ex_read_ok ? (ex_pos_wide ? 3'd5 : 3'd3) : 3'd1;
  assign cp_age = ex_age_q;
  assign cp_predv = ex_write_rule & ex_predv_q & (ex_status_q == ST_OK);

  always @(*) begin
    cp_pred = {CPL_PRED_W{1'b0}};
    if (cp_predv) cp_pred[RID_W-1:0] = ex_pred_q;

    cp_pos = {CPL_POS_W{1'b0}};
    if (ex_write_rule) cp_pos[POS_W-1:0] = {ex_tgt_row_q, ex_tgt_slot_q};
    else if (ex_read_ok || (ex_prog_q == PRG_ACTION)) cp_pos[POS_W-1:0] = ex_pos_q;

    // Read data: the value with its wildcard bits cleared, then the mask
    cp_data = {(DATA_BEATS * BEAT_W) {1'b0}};
    if (ex_read_ok) begin
      if (ex_pos_wide) begin
        cp_data[0*BEAT_W+:KEY_BITS] = ex_value_q[0+:KEY_BITS] & ex_mask_q[0+:KEY_BITS];
        cp_data[1*BEAT_W+:KEY_BITS] = ex_value_q[KEY_BITS+:KEY_BITS] &
            ex_mask_q[KEY_BITS+:KEY_BITS];
        cp_data[2*BEAT_W+:KEY_BITS] = ex_mask_q[0+:KEY_BITS];
        cp_data[3*BEAT_W+:KEY_BITS] = ex_mask_q[KEY_BITS+:KEY_BITS];
      end else begin
        cp_data[0*BEAT_W+:KEY_BITS] = ex_value_q[ex_pos_row[0]*KEY_BITS+:KEY_BITS] &
            ex_mask_q[ex_pos_row[0]*KEY_BITS+:KEY_BITS];
        cp_data[1*BEAT_W+:KEY_BITS] = ex_mask_q[ex_pos_row[0]*KEY_BITS+:KEY_BITS];
      end
    end
  end

endmodule
