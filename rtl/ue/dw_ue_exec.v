// ============================================================================
// dw_ue_exec.v: command execution: decode, sequencer, chain and shadow I/O
// ============================================================================

module dw_ue_exec (
    clk,
    rst_n,
    rg_prof_ctrl,
    cm_valid,
    cm_take,
    cm_header,
    cm_beats,
    cm_data,
    cm_age,
    ue_sh_rec_en,
    ue_sh_rec_key_we,
    ue_sh_rec_meta_we,
    ue_sh_rec_addr,
    ue_sh_rec_value,
    ue_sh_rec_mask,
    ue_sh_rec_meta,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    ue_sh_map_en,
    ue_sh_map_we,
    ue_sh_map_rid,
    ue_sh_map_data,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_ded,
    ue_sh_pi_wr_en,
    ue_sh_pi_wr_pos,
    ue_sh_pi_wr_prio,
    ue_sh_occ_wr_en,
    ue_sh_occ_wr_pos,
    ue_sh_occ_wr_value,
    sh_occ_bits,
    ex_occ_row_err,
    ex_occ_row_ded,
    pl_start,
    pl_bounds,
    pl_prio,
    pl_rows,
    pl_excl_en,
    pl_excl_row,
    pl_excl_slot,
    pl_bnd_row,
    pl_done,
    pl_status,
    pl_row,
    pl_slot,
    pl_down_ok,
    pl_down_row,
    pl_down_slot,
    pl_down_moves,
    pl_up_ok,
    pl_up_row,
    pl_up_slot,
    pl_up_moves,
    pl_err,
    pl_lost,
    ue_sh_hold_req,
    sh_hold_done,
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
    tk_free,
    tk_idle,
    pd_start,
    pd_row,
    pd_slot,
    pd_done,
    pd_found,
    pd_found_row,
    pd_found_slot,
    pd_err,
    rs_req,
    rs_want,
    rs_take,
    rs_done,
    rs_fail,
    rs_stale,
    rs_prof,
    rs_wide,
    rs_side,
    rs_dst_row,
    rs_dst_slot,
    rs_src_row,
    rs_src_slot,
    sr_lock_req,
    ue_lock_ack,
    ue_cpl_restore,
    ue_lost_fixed_valid,
    ue_lost_fixed_row,
    ss_bind_lost,
    rg_bind_inj_ue,
    rg_inj_addr,
    rg_inj_bit0,
    rg_inj_bit1,
    rg_inj_two,
    ss_bind_pick,
    ss_bind_copy,
    ss_bind_copy_ok,
    ss_bind_written,
    ue_bind_lost,
    ue_bind_err_valid,
    ue_bind_err_ded,
    ue_bind_err_syndrome,
    ue_bind_err_addr,
    cp_load,
    cp_resend,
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
    cp_predv,
    cp_free,
    ue_bind_state,
    ue_prof_bound,
    ex_busy
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam integer BEAT_W = 192;
  localparam integer DATA_BEATS = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire [PROFILES*PROF_CTRL_W-1:0] rg_prof_ctrl;

  input wire cm_valid;
  output wire cm_take;
  input wire [CMD_DATA_W-1:0] cm_header;
  input wire [2:0] cm_beats;
  input wire [DATA_BEATS*BEAT_W-1:0] cm_data;
  input wire [15:0] cm_age;

  output wire [1:0] ue_sh_rec_en;
  output wire [1:0] ue_sh_rec_key_we;
  output wire [1:0] ue_sh_rec_meta_we;
  output wire [SH_ADDR_W-1:0] ue_sh_rec_addr;
  output wire [2*KEY_BITS-1:0] ue_sh_rec_value;
  output wire [2*KEY_BITS-1:0] ue_sh_rec_mask;
  output wire [2*SH_META_W-1:0] ue_sh_rec_meta;
  input wire sh_rec_rd_valid;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;

  output wire ue_sh_map_en;
  output wire ue_sh_map_we;
  output wire [RID_W-1:0] ue_sh_map_rid;
  output wire [RM_DATA_W-1:0] ue_sh_map_data;
  input wire sh_map_rd_valid;
  input wire [RM_DATA_W-1:0] sh_map_rd_data;
  input wire sh_map_rd_ded;

  output wire ue_sh_pi_wr_en;
  output wire [POS_W-1:0] ue_sh_pi_wr_pos;
  output wire [PRIO_W-1:0] ue_sh_pi_wr_prio;

  output wire ue_sh_occ_wr_en;
  output wire [POS_W-1:0] ue_sh_occ_wr_pos;
  output wire ue_sh_occ_wr_value;
  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire [ROWS-1:0] ex_occ_row_err;
  input wire [ROWS-1:0] ex_occ_row_ded;

  output wire pl_start;
  output wire pl_bounds;
  output wire [PRIO_W-1:0] pl_prio;
  output reg [ROWS-1:0] pl_rows;
  output wire pl_excl_en;
  output wire [ROW_W-1:0] pl_excl_row;
  output wire [SLOT_W-1:0] pl_excl_slot;
  output wire [ROW_W-1:0] pl_bnd_row;
  input wire pl_done;
  input wire [1:0] pl_status;
  input wire [ROW_W-1:0] pl_row;
  input wire [SLOT_W-1:0] pl_slot;
  input wire pl_down_ok;
  input wire [ROW_W-1:0] pl_down_row;
  input wire [SLOT_W-1:0] pl_down_slot;
  input wire [POS_W-1:0] pl_down_moves;
  input wire pl_up_ok;
  input wire [ROW_W-1:0] pl_up_row;
  input wire [SLOT_W-1:0] pl_up_slot;
  input wire [POS_W-1:0] pl_up_moves;
  input wire pl_err;
  input wire pl_lost;
  output wire ue_sh_hold_req;
  input wire sh_hold_done;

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
  input wire tk_free;
  input wire tk_idle;

  output wire pd_start;
  output wire [ROW_W-1:0] pd_row;
  output wire [SLOT_W-1:0] pd_slot;
  input wire pd_done;
  input wire pd_found;
  input wire [ROW_W-1:0] pd_found_row;
  input wire [SLOT_W-1:0] pd_found_slot;
  input wire pd_err;

  input wire rs_req;
  input wire rs_want;
  output wire rs_take;
  output wire rs_done;
  output wire rs_fail;
  output wire rs_stale;
  input wire [PROF_W-1:0] rs_prof;
  input wire rs_wide;
  input wire rs_side;
  input wire [ROW_W-1:0] rs_dst_row;
  input wire [SLOT_W-1:0] rs_dst_slot;
  input wire [ROW_W-1:0] rs_src_row;
  input wire [SLOT_W-1:0] rs_src_slot;

  input wire [ROWS-1:0] sr_lock_req;
  output wire [ROWS-1:0] ue_lock_ack;
  output wire ue_cpl_restore;
  output wire ue_lost_fixed_valid;
  output wire [ROW_W-1:0] ue_lost_fixed_row;
  input wire [PAIRS-1:0] ss_bind_lost;
  input wire rg_bind_inj_ue;
  input wire [LOG_ADDR_W-1:0] rg_inj_addr;
  input wire [15:0] rg_inj_bit0;
  input wire [15:0] rg_inj_bit1;
  input wire rg_inj_two;
  input wire ss_bind_pick;
  input wire [PAIRS*BIND_W-1:0] ss_bind_copy;
  input wire [PAIRS-1:0] ss_bind_copy_ok;
  input wire [PAIRS-1:0] ss_bind_written;
  output wire [PAIRS-1:0] ue_bind_lost;
  output wire ue_bind_err_valid;
  output wire ue_bind_err_ded;
  output wire [LOG_SYN_W-1:0] ue_bind_err_syndrome;
  output wire [LOG_ADDR_W-1:0] ue_bind_err_addr;

  output wire cp_load;
  output wire cp_resend;
  output wire cp_move;
  output wire cp_erase;
  output wire [CPL_MOVES_W-1:0] cp_moves;
  output wire [CMD_OP_W-1:0] cp_op;
  output wire [7:0] cp_status;
  output wire [CMD_TAG_W-1:0] cp_tag;
  output wire [CMD_RID_W-1:0] cp_rid;
  output wire [CPL_POS_W-1:0] cp_pos;
  output wire [PRIO_W-1:0] cp_prio;
  output wire [PROF_W-1:0] cp_prof;
  output wire cp_wide;
  output wire [ACT_W-1:0] cp_act;
  output wire [2:0] cp_beats;
  output wire [DATA_BEATS*BEAT_W-1:0] cp_data;
  output wire [15:0] cp_age;
  output wire [CPL_PRED_W-1:0] cp_pred;
  output wire cp_predv;
  input wire cp_free;

  output wire [PAIRS*BIND_W-1:0] ue_bind_state;
  output wire [PROFILES-1:0] ue_prof_bound;
  output wire ex_busy;

  // ==========================================================================
  // Command fields
  // ==========================================================================

  wire [4:0] ex_state_q;
  wire ex_first_q;
  wire [CMD_OP_W-1:0] ex_op_q;
  wire [CMD_TAG_W-1:0] ex_tag_q;
  wire [CMD_RID_W-1:0] ex_rid_q;
  wire [PROF_W-1:0] ex_prof_q;
  wire ex_wide_q;
  wire ex_actonly_q;
  wire ex_unbind_q;
  wire [PRIO_W-1:0] ex_prio_q;
  wire [ACT_W-1:0] ex_act_q;
  wire [15:0] ex_age_q;
  wire ex_is_insert;
  wire ex_is_delete;
  wire ex_is_modify;
  wire ex_is_read;
  wire ex_is_bind;
  wire ex_is_fence;
  wire ex_malformed;
  wire [RID_W-1:0] ex_rid;
  wire [PAIR_W-1:0] ex_pair;
  wire ex_prof_wide;
  wire [ROWS-1:0] ex_rows;
  wire [ROWS-1:0] ex_step_rows;
  wire [2*KEY_BITS-1:0] ex_new_value;
  wire [2*KEY_BITS-1:0] ex_new_mask;
  wire [SH_META_W-1:0] ex_new_meta;

  // shared with the bind, target and lock logic below
  wire [ROW_W-1:0] ex_tgt_row_q;
  wire [PAIR_W-1:0] ex_lost_pair;
  wire bd_take;
  wire ex_bind_we;
  wire lk_hold;

  dw_ue_dec u_dec (
      .rg_bind_inj_ue      (rg_bind_inj_ue),
      .rg_inj_addr         (rg_inj_addr),
      .rg_inj_bit0         (rg_inj_bit0),
      .rg_inj_bit1         (rg_inj_bit1),
      .rg_inj_two          (rg_inj_two),
      .ss_bind_pick        (ss_bind_pick),
      .ss_bind_copy        (ss_bind_copy),
      .ss_bind_copy_ok     (ss_bind_copy_ok),
      .ss_bind_written     (ss_bind_written),
      .ue_bind_lost        (ue_bind_lost),
      .ue_bind_err_valid   (ue_bind_err_valid),
      .ue_bind_err_ded     (ue_bind_err_ded),
      .ue_bind_err_syndrome(ue_bind_err_syndrome),
      .ue_bind_err_addr    (ue_bind_err_addr),
      .clk                 (clk),
      .rst_n               (rst_n),
      .rg_prof_ctrl        (rg_prof_ctrl),
      .sh_occ_bits         (sh_occ_bits),
      .cm_take             (cm_take),
      .cm_header           (cm_header),
      .cm_beats            (cm_beats),
      .cm_data             (cm_data),
      .cm_age              (cm_age),
      .rs_take             (rs_take),
      .rs_prof             (rs_prof),
      .rs_wide             (rs_wide),
      .bd_take             (bd_take),
      .bd_pair             (ex_lost_pair),
      .dc_age_run          (ex_state_q != EX_IDLE),
      .dc_bind_we          (ex_bind_we),
      .dc_tgt_odd          (ex_tgt_row_q[0]),
      .ex_op_q             (ex_op_q),
      .ex_tag_q            (ex_tag_q),
      .ex_rid_q            (ex_rid_q),
      .ex_prof_q           (ex_prof_q),
      .ex_wide_q           (ex_wide_q),
      .ex_actonly_q        (ex_actonly_q),
      .ex_unbind_q         (ex_unbind_q),
      .ex_prio_q           (ex_prio_q),
      .ex_act_q            (ex_act_q),
      .ex_age_q            (ex_age_q),
      .ex_is_insert        (ex_is_insert),
      .ex_is_delete        (ex_is_delete),
      .ex_is_modify        (ex_is_modify),
      .ex_is_read          (ex_is_read),
      .ex_is_bind          (ex_is_bind),
      .ex_is_fence         (ex_is_fence),
      .ex_malformed        (ex_malformed),
      .ex_rid              (ex_rid),
      .ex_pair             (ex_pair),
      .ex_prof_wide        (ex_prof_wide),
      .ex_rows             (ex_rows),
      .ex_step_rows        (ex_step_rows),
      .ex_new_value        (ex_new_value),
      .ex_new_mask         (ex_new_mask),
      .ex_new_meta         (ex_new_meta),
      .ue_bind_state       (ue_bind_state),
      .ue_prof_bound       (ue_prof_bound)
  );

  always @(*) pl_rows = ex_rows;

  // ==========================================================================
  // Existing rule: position, record and pair
  // ==========================================================================

  wire [POS_W-1:0] ex_pos_q;
  wire [2*SH_META_W-1:0] ex_meta_q;
  wire [2*KEY_BITS-1:0] ex_value_q;
  wire [2*KEY_BITS-1:0] ex_mask_q;
  wire ex_live_q;
  wire ex_lost_even;

  wire [ROW_W-1:0] ex_pos_row;
  wire [SLOT_W-1:0] ex_pos_slot;
  wire [PAIR_W-1:0] ex_pos_pair;
  wire ex_pos_wide;
  wire [PROF_W-1:0] ex_pos_prof;
  wire [1:0] ex_pos_banks;
  wire [PRIO_W-1:0] ex_pos_prio;
  wire [ACT_W-1:0] ex_pos_act;

  // The low row bit selects the row within its pair
  /* verilator lint_save */
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PAIR_W-1:0] pair_of;
    input [ROW_W-1:0] row;
    integer row_index;
    begin
      row_index = {{(32 - ROW_W) {1'b0}}, row};
      pair_of   = row_index[PAIR_W:1];
    end
  endfunction
  /* verilator lint_restore */

  assign ex_pos_row   = ex_pos_q[POS_W-1:SLOT_W];
  assign ex_pos_slot  = ex_pos_q[SLOT_W-1:0];
  assign ex_pos_pair  = pair_of(ex_pos_row);
  assign ex_pos_wide  = ue_bind_state[ex_pos_pair*BIND_W+BD_WIDE];
  assign ex_pos_prof  = ue_bind_state[ex_pos_pair*BIND_W+BD_PROF_LSB+:PROF_W];
  assign ex_pos_banks = ex_pos_wide ? 2'b11 : (ex_pos_row[0] ? 2'b10 : 2'b01);
  assign ex_pos_prio  = ex_meta_q[ex_pos_row[0]*SH_META_W+SH_PRIO_LSB+:PRIO_W];
  assign ex_pos_act   = ex_meta_q[ex_pos_row[0]*SH_META_W+SH_ACT_LSB+:ACT_W];

  // ==========================================================================
  // Target of an insert or full modify
  // ==========================================================================

  wire [SLOT_W-1:0] ex_tgt_slot_q;
  wire [2*KEY_BITS-1:0] ex_tgt_value_q;
  wire [2*KEY_BITS-1:0] ex_tgt_mask_q;
  wire [3:0] ex_tgt_state_q;
  wire [1:0] ex_tgt_banks;

  assign ex_tgt_banks = ex_wide_q ? 2'b11 : (ex_tgt_row_q[0] ? 2'b10 : 2'b01);

  // ==========================================================================
  // Result of the checks
  // ==========================================================================

  wire [7:0] ex_status_q;
  wire [2:0] ex_prog_q;

  // ==========================================================================
  // Rule moves
  // ==========================================================================

  wire mv_side_q;
  wire mv_alt_ok_q;
  wire mv_at_vac_q;
  wire [ROW_W-1:0] mv_cur_row_q;
  wire [SLOT_W-1:0] mv_cur_slot_q;
  wire [POS_W-1:0] mv_left_q;
  wire [CPL_MOVES_W-1:0] mv_done_q;
  wire [2*KEY_BITS-1:0] mv_value_q;
  wire [2*KEY_BITS-1:0] mv_mask_q;
  wire [2*SH_META_W-1:0] mv_meta_q;
  wire [ROW_W-1:0] mv_src_row;
  wire [SLOT_W-1:0] mv_src_slot;
  wire [ROW_W-1:0] mv_next_row;
  wire [SLOT_W-1:0] mv_next_slot;
  wire mv_prefetch;
  wire rs_fast;
  wire [1:0] mv_cur_banks;
  wire [1:0] mv_src_banks;
  wire mv_rd_free;
  wire mv_src_live;
  wire ex_pred_live;
  wire [RID_W-1:0] ex_rd_rid;
  wire [RID_W-1:0] ex_pred_rid;
  wire [SH_META_W-1:0] mv_meta;
  wire [2*KEY_BITS-1:0] mv_new_value;
  wire [2*KEY_BITS-1:0] mv_new_mask;
  wire sc_issue;
  wire [ROW_W-1:0] sc_row_q;
  wire [SLOT_W-1:0] sc_slot_q;
  wire sc_check;
  wire sc_bad;
  wire sc_end;
  wire sc_drained;
  wire mv_issue;
  wire [ROWS-1:0] ex_bnd_rows_q;
  wire ex_restore_q;
  wire ex_place_err;
  wire ex_place_stop;

  // The chain starts only from a placement that the command keeps
  assign ex_place_stop = ex_place_err | pl_lost;

  // Predecessor of the new rule
  wire ex_predv_q;
  wire [RID_W-1:0] ex_pred_q;
  wire [ROW_W-1:0] ex_pred_row_q;
  wire [SLOT_W-1:0] ex_pred_slot_q;

  dw_ue_chain u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .ex_state_q     (ex_state_q),
      .ex_wide_q      (ex_wide_q),
      .ex_restore_q   (ex_restore_q),
      .ex_step_rows   (ex_step_rows),
      .ex_pred_odd    (ex_pred_row_q[0]),
      .cm_take        (cm_take),
      .rs_take        (rs_take),
      .rs_fast        (rs_fast),
      .rs_side        (rs_side),
      .rs_dst_row     (rs_dst_row),
      .rs_dst_slot    (rs_dst_slot),
      .rs_src_row     (rs_src_row),
      .rs_src_slot    (rs_src_slot),
      .pl_done        (pl_done),
      .pl_status      (pl_status),
      .pl_err         (ex_place_stop),
      .pl_down_ok     (pl_down_ok),
      .pl_down_row    (pl_down_row),
      .pl_down_slot   (pl_down_slot),
      .pl_down_moves  (pl_down_moves),
      .pl_up_ok       (pl_up_ok),
      .pl_up_row      (pl_up_row),
      .pl_up_slot     (pl_up_slot),
      .pl_up_moves    (pl_up_moves),
      .sh_rec_rd_valid(sh_rec_rd_valid),
      .sh_rec_rd_value(sh_rec_rd_value),
      .sh_rec_rd_mask (sh_rec_rd_mask),
      .sh_rec_rd_meta (sh_rec_rd_meta),
      .sh_rec_rd_ded  (sh_rec_rd_ded),
      .mv_side_q      (mv_side_q),
      .mv_alt_ok_q    (mv_alt_ok_q),
      .mv_at_vac_q    (mv_at_vac_q),
      .mv_cur_row_q   (mv_cur_row_q),
      .mv_cur_slot_q  (mv_cur_slot_q),
      .mv_left_q      (mv_left_q),
      .mv_done_q      (mv_done_q),
      .mv_value_q     (mv_value_q),
      .mv_mask_q      (mv_mask_q),
      .mv_meta_q      (mv_meta_q),
      .mv_src_row     (mv_src_row),
      .mv_src_slot    (mv_src_slot),
      .mv_next_row    (mv_next_row),
      .mv_next_slot   (mv_next_slot),
      .mv_cur_banks   (mv_cur_banks),
      .mv_src_banks   (mv_src_banks),
      .mv_rd_free     (mv_rd_free),
      .mv_src_live    (mv_src_live),
      .ex_pred_live   (ex_pred_live),
      .ex_rd_rid      (ex_rd_rid),
      .ex_pred_rid    (ex_pred_rid),
      .mv_meta        (mv_meta),
      .mv_new_value   (mv_new_value),
      .mv_new_mask    (mv_new_mask),
      .sc_issue       (sc_issue),
      .sc_row_q       (sc_row_q),
      .sc_slot_q      (sc_slot_q),
      .sc_check       (sc_check),
      .sc_bad         (sc_bad),
      .sc_end         (sc_end),
      .sc_drained     (sc_drained)
  );

  // ==========================================================================
  // Lost record rewrite
  // ==========================================================================

  wire er_issue;
  wire er_bank;

  dw_ue_rewrite u_rewrite (
      .clk                (clk),
      .rst_n              (rst_n),
      .ex_state_q         (ex_state_q),
      .ex_lost_even       (ex_lost_even),
      .ex_pos_row         (ex_pos_row),
      .tk_free            (tk_free),
      .tk_idle            (tk_idle),
      .lk_hold            (lk_hold),
      .er_issue           (er_issue),
      .er_bank            (er_bank),
      .ue_lost_fixed_valid(ue_lost_fixed_valid),
      .ue_lost_fixed_row  (ue_lost_fixed_row)
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================

  wire ex_issue;
  wire bd_issue;
  wire ex_resend_q;

  dw_ue_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cm_valid       (cm_valid),
      .cm_take        (cm_take),
      .ex_is_insert   (ex_is_insert),
      .ex_is_delete   (ex_is_delete),
      .ex_is_modify   (ex_is_modify),
      .ex_is_read     (ex_is_read),
      .ex_is_bind     (ex_is_bind),
      .ex_is_fence    (ex_is_fence),
      .ex_malformed   (ex_malformed),
      .ex_wide_q      (ex_wide_q),
      .ex_actonly_q   (ex_actonly_q),
      .ex_prof_wide   (ex_prof_wide),
      .ex_prof_q      (ex_prof_q),
      .ex_pair        (ex_pair),
      .ex_rows        (ex_rows),
      .ex_pos_row     (ex_pos_row),
      .ex_pos_prof    (ex_pos_prof),
      .ex_pos_banks   (ex_pos_banks),
      .ex_tgt_banks   (ex_tgt_banks),
      .sh_occ_bits    (sh_occ_bits),
      .ex_occ_row_err (ex_occ_row_err),
      .ex_occ_row_ded (ex_occ_row_ded),
      .sh_rec_rd_valid(sh_rec_rd_valid),
      .sh_rec_rd_value(sh_rec_rd_value),
      .sh_rec_rd_mask (sh_rec_rd_mask),
      .sh_rec_rd_meta (sh_rec_rd_meta),
      .sh_rec_rd_ded  (sh_rec_rd_ded),
      .sh_map_rd_valid(sh_map_rd_valid),
      .sh_map_rd_data (sh_map_rd_data),
      .sh_map_rd_ded  (sh_map_rd_ded),
      .pl_done        (pl_done),
      .pl_status      (pl_status),
      .pl_row         (pl_row),
      .pl_slot        (pl_slot),
      .pl_down_ok     (pl_down_ok),
      .pl_up_ok       (pl_up_ok),
      .pl_err         (pl_err),
      .pl_lost        (pl_lost),
      .pl_bnd_row     (pl_bnd_row),
      .ex_place_err   (ex_place_err),
      .ue_sh_hold_req (ue_sh_hold_req),
      .sh_hold_done   (sh_hold_done),
      .pd_done        (pd_done),
      .pd_found       (pd_found),
      .pd_found_row   (pd_found_row),
      .pd_found_slot  (pd_found_slot),
      .pd_err         (pd_err),
      .mv_side_q      (mv_side_q),
      .mv_alt_ok_q    (mv_alt_ok_q),
      .mv_at_vac_q    (mv_at_vac_q),
      .mv_cur_row_q   (mv_cur_row_q),
      .mv_cur_slot_q  (mv_cur_slot_q),
      .mv_left_q      (mv_left_q),
      .mv_done_q      (mv_done_q),
      .mv_value_q     (mv_value_q),
      .mv_mask_q      (mv_mask_q),
      .mv_src_row     (mv_src_row),
      .mv_src_slot    (mv_src_slot),
      .mv_rd_free     (mv_rd_free),
      .mv_src_live    (mv_src_live),
      .mv_next_row    (mv_next_row),
      .mv_next_slot   (mv_next_slot),
      .ex_pred_live   (ex_pred_live),
      .ex_rd_rid      (ex_rd_rid),
      .ex_pred_rid    (ex_pred_rid),
      .sc_check       (sc_check),
      .sc_bad         (sc_bad),
      .sc_end         (sc_end),
      .sc_drained     (sc_drained),
      .er_issue       (er_issue),
      .er_bank        (er_bank),
      .tk_free        (tk_free),
      .tk_idle        (tk_idle),
      .cp_free        (cp_free),
      .rs_req         (rs_req),
      .rs_want        (rs_want),
      .rs_take        (rs_take),
      .rs_done        (rs_done),
      .rs_fail        (rs_fail),
      .rs_stale       (rs_stale),
      .rs_fast        (rs_fast),
      .rs_dst_row     (rs_dst_row),
      .rs_dst_slot    (rs_dst_slot),
      .rs_src_row     (rs_src_row),
      .rs_src_slot    (rs_src_slot),
      .ue_cpl_restore (ue_cpl_restore),
      .sr_lock_req    (sr_lock_req),
      .ue_lock_ack    (ue_lock_ack),
      .lk_hold        (lk_hold),
      .ss_bind_lost   (ss_bind_lost),
      .bd_take        (bd_take),
      .ex_lost_pair   (ex_lost_pair),
      .bd_issue       (bd_issue),
      .cp_resend      (cp_resend),
      .ex_issue       (ex_issue),
      .mv_issue       (mv_issue),
      .mv_prefetch    (mv_prefetch),
      .ex_busy        (ex_busy),
      .ex_state_q     (ex_state_q),
      .ex_first_q     (ex_first_q),
      .ex_status_q    (ex_status_q),
      .ex_prog_q      (ex_prog_q),
      .ex_pos_q       (ex_pos_q),
      .ex_meta_q      (ex_meta_q),
      .ex_value_q     (ex_value_q),
      .ex_mask_q      (ex_mask_q),
      .ex_live_q      (ex_live_q),
      .ex_lost_even   (ex_lost_even),
      .ex_tgt_row_q   (ex_tgt_row_q),
      .ex_tgt_slot_q  (ex_tgt_slot_q),
      .ex_tgt_value_q (ex_tgt_value_q),
      .ex_tgt_mask_q  (ex_tgt_mask_q),
      .ex_tgt_state_q (ex_tgt_state_q),
      .ex_bnd_rows_q  (ex_bnd_rows_q),
      .ex_restore_q   (ex_restore_q),
      .ex_predv_q     (ex_predv_q),
      .ex_pred_q      (ex_pred_q),
      .ex_pred_row_q  (ex_pred_row_q),
      .ex_pred_slot_q (ex_pred_slot_q),
      .ex_resend_q    (ex_resend_q)
  );

  // ==========================================================================
  // Shadow accesses
  // ==========================================================================

  wire ex_write_rule;

  assign ex_bind_we = (ex_state_q == EX_WRITE) & (ex_prog_q == PRG_BIND) & ~ex_resend_q;

  assign ex_write_rule = (ex_prog_q == PRG_INSERT) | (ex_prog_q == PRG_MODIFY);

  dw_ue_shio u_shio (
      .ex_state_q        (ex_state_q),
      .ex_first_q        (ex_first_q),
      .ex_prog_q         (ex_prog_q),
      .ex_rid            (ex_rid),
      .ex_prio_q         (ex_prio_q),
      .ex_act_q          (ex_act_q),
      .ex_new_value      (ex_new_value),
      .ex_new_mask       (ex_new_mask),
      .ex_new_meta       (ex_new_meta),
      .ex_pos_q          (ex_pos_q),
      .ex_pos_banks      (ex_pos_banks),
      .ex_meta_q         (ex_meta_q),
      .ex_live_q         (ex_live_q),
      .ex_tgt_row_q      (ex_tgt_row_q),
      .ex_tgt_slot_q     (ex_tgt_slot_q),
      .ex_tgt_banks      (ex_tgt_banks),
      .ex_pred_row_q     (ex_pred_row_q),
      .ex_pred_slot_q    (ex_pred_slot_q),
      .sc_issue          (sc_issue),
      .sc_row_q          (sc_row_q),
      .sc_slot_q         (sc_slot_q),
      .mv_cur_row_q      (mv_cur_row_q),
      .mv_cur_slot_q     (mv_cur_slot_q),
      .mv_cur_banks      (mv_cur_banks),
      .mv_src_row        (mv_src_row),
      .mv_src_slot       (mv_src_slot),
      .mv_src_banks      (mv_src_banks),
      .mv_prefetch       (mv_prefetch),
      .mv_next_row       (mv_next_row),
      .mv_next_slot      (mv_next_slot),
      .mv_meta           (mv_meta),
      .mv_meta_q         (mv_meta_q),
      .mv_new_value      (mv_new_value),
      .mv_new_mask       (mv_new_mask),
      .ue_sh_rec_en      (ue_sh_rec_en),
      .ue_sh_rec_key_we  (ue_sh_rec_key_we),
      .ue_sh_rec_meta_we (ue_sh_rec_meta_we),
      .ue_sh_rec_addr    (ue_sh_rec_addr),
      .ue_sh_rec_value   (ue_sh_rec_value),
      .ue_sh_rec_mask    (ue_sh_rec_mask),
      .ue_sh_rec_meta    (ue_sh_rec_meta),
      .ue_sh_map_en      (ue_sh_map_en),
      .ue_sh_map_we      (ue_sh_map_we),
      .ue_sh_map_rid     (ue_sh_map_rid),
      .ue_sh_map_data    (ue_sh_map_data),
      .ue_sh_pi_wr_en    (ue_sh_pi_wr_en),
      .ue_sh_pi_wr_pos   (ue_sh_pi_wr_pos),
      .ue_sh_pi_wr_prio  (ue_sh_pi_wr_prio),
      .ue_sh_occ_wr_en   (ue_sh_occ_wr_en),
      .ue_sh_occ_wr_pos  (ue_sh_occ_wr_pos),
      .ue_sh_occ_wr_value(ue_sh_occ_wr_value)
  );

  // ==========================================================================
  // Token program, completion and placement requests
  // ==========================================================================

  dw_ue_issue u_issue (
      .ex_state_q    (ex_state_q),
      .ex_first_q    (ex_first_q),
      .ex_prog_q     (ex_prog_q),
      .ex_status_q   (ex_status_q),
      .ex_write_rule (ex_write_rule),
      .ex_bnd_rows_q (ex_bnd_rows_q),
      .ex_op_q       (ex_op_q),
      .ex_tag_q      (ex_tag_q),
      .ex_rid_q      (ex_rid_q),
      .ex_rid        (ex_rid),
      .ex_prof_q     (ex_prof_q),
      .ex_wide_q     (ex_wide_q),
      .ex_unbind_q   (ex_unbind_q),
      .ex_prio_q     (ex_prio_q),
      .ex_act_q      (ex_act_q),
      .ex_age_q      (ex_age_q),
      .ex_is_modify  (ex_is_modify),
      .ex_is_read    (ex_is_read),
      .ex_pair       (ex_pair),
      .ex_prof_wide  (ex_prof_wide),
      .ex_new_value  (ex_new_value),
      .ex_new_mask   (ex_new_mask),
      .ex_pos_q      (ex_pos_q),
      .ex_pos_row    (ex_pos_row),
      .ex_pos_slot   (ex_pos_slot),
      .ex_pos_wide   (ex_pos_wide),
      .ex_pos_prof   (ex_pos_prof),
      .ex_pos_banks  (ex_pos_banks),
      .ex_pos_prio   (ex_pos_prio),
      .ex_pos_act    (ex_pos_act),
      .ex_value_q    (ex_value_q),
      .ex_mask_q     (ex_mask_q),
      .ex_tgt_row_q  (ex_tgt_row_q),
      .ex_tgt_slot_q (ex_tgt_slot_q),
      .ex_tgt_banks  (ex_tgt_banks),
      .ex_tgt_state_q(ex_tgt_state_q),
      .ex_tgt_value_q(ex_tgt_value_q),
      .ex_tgt_mask_q (ex_tgt_mask_q),
      .ex_pred_row_q (ex_pred_row_q),
      .ex_pred_slot_q(ex_pred_slot_q),
      .ex_predv_q    (ex_predv_q),
      .ex_pred_q     (ex_pred_q),
      .ex_resend_q   (ex_resend_q),
      .ue_bind_state (ue_bind_state),
      .ex_issue      (ex_issue),
      .mv_issue      (mv_issue),
      .bd_issue      (bd_issue),
      .er_issue      (er_issue),
      .mv_cur_row_q  (mv_cur_row_q),
      .mv_cur_slot_q (mv_cur_slot_q),
      .mv_cur_banks  (mv_cur_banks),
      .mv_src_row    (mv_src_row),
      .mv_src_slot   (mv_src_slot),
      .mv_act        (mv_meta[SH_ACT_LSB+:ACT_W]),
      .mv_rid        (mv_meta[SH_RID_LSB+:RID_W]),
      .mv_new_value  (mv_new_value),
      .mv_new_mask   (mv_new_mask),
      .mv_done_q     (mv_done_q),
      .pl_start      (pl_start),
      .pl_bounds     (pl_bounds),
      .pl_prio       (pl_prio),
      .pl_excl_en    (pl_excl_en),
      .pl_excl_row   (pl_excl_row),
      .pl_excl_slot  (pl_excl_slot),
      .pl_bnd_row    (pl_bnd_row),
      .pd_start      (pd_start),
      .pd_row        (pd_row),
      .pd_slot       (pd_slot),
      .tk_start      (tk_start),
      .tk_prog       (tk_prog),
      .tk_row        (tk_row),
      .tk_slot       (tk_slot),
      .tk_wide       (tk_wide),
      .tk_old_row    (tk_old_row),
      .tk_old_slot   (tk_old_slot),
      .tk_act        (tk_act),
      .tk_rid        (tk_rid),
      .tk_rowen      (tk_rowen),
      .tk_new_value  (tk_new_value),
      .tk_new_mask   (tk_new_mask),
      .tk_old_state  (tk_old_state),
      .tk_old_value  (tk_old_value),
      .tk_old_mask   (tk_old_mask),
      .tk_bind_pair  (tk_bind_pair),
      .tk_bind_bound (tk_bind_bound),
      .tk_bind_prof  (tk_bind_prof),
      .tk_bind_wide  (tk_bind_wide),
      .cp_load       (cp_load),
      .cp_move       (cp_move),
      .cp_erase      (cp_erase),
      .cp_moves      (cp_moves),
      .cp_op         (cp_op),
      .cp_status     (cp_status),
      .cp_tag        (cp_tag),
      .cp_rid        (cp_rid),
      .cp_pos        (cp_pos),
      .cp_prio       (cp_prio),
      .cp_prof       (cp_prof),
      .cp_wide       (cp_wide),
      .cp_act        (cp_act),
      .cp_beats      (cp_beats),
      .cp_data       (cp_data),
      .cp_age        (cp_age),
      .cp_pred       (cp_pred),
      .cp_predv      (cp_predv)
  );

endmodule
