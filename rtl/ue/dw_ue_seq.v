// ============================================================================
// dw_ue_seq.v: command sequencer of the update engine
// ============================================================================

module dw_ue_seq (
    clk,
    rst_n,
    cm_valid,
    cm_take,
    ex_is_insert,
    ex_is_delete,
    ex_is_modify,
    ex_is_read,
    ex_is_bind,
    ex_is_fence,
    ex_malformed,
    ex_wide_q,
    ex_actonly_q,
    ex_prof_wide,
    ex_prof_q,
    ex_pair,
    ex_rows,
    ex_pos_row,
    ex_pos_prof,
    ex_pos_banks,
    ex_tgt_banks,
    sh_occ_bits,
    ex_occ_row_err,
    ex_occ_row_ded,
    sh_rec_rd_valid,
    sh_rec_rd_value,
    sh_rec_rd_mask,
    sh_rec_rd_meta,
    sh_rec_rd_ded,
    sh_map_rd_valid,
    sh_map_rd_data,
    sh_map_rd_ded,
    pl_done,
    pl_status,
    pl_row,
    pl_slot,
    pl_down_ok,
    pl_up_ok,
    pl_err,
    pl_lost,
    pl_bnd_row,
    ex_place_err,
    ue_sh_hold_req,
    sh_hold_done,
    pd_done,
    pd_found,
    pd_found_row,
    pd_found_slot,
    pd_err,
    mv_side_q,
    mv_alt_ok_q,
    mv_at_vac_q,
    mv_cur_row_q,
    mv_cur_slot_q,
    mv_left_q,
    mv_done_q,
    mv_value_q,
    mv_mask_q,
    mv_src_row,
    mv_src_slot,
    mv_rd_free,
    mv_src_live,
    mv_next_row,
    mv_next_slot,
    ex_pred_live,
    ex_rd_rid,
    ex_pred_rid,
    sc_check,
    sc_bad,
    sc_end,
    sc_drained,
    er_issue,
    er_bank,
    tk_free,
    tk_idle,
    cp_free,
    rs_req,
    rs_want,
    rs_take,
    rs_done,
    rs_fail,
    rs_stale,
    rs_fast,
    rs_dst_row,
    rs_dst_slot,
    rs_src_row,
    rs_src_slot,
    ue_cpl_restore,
    sr_lock_req,
    ue_lock_ack,
    lk_hold,
    ss_bind_lost,
    bd_take,
    ex_lost_pair,
    bd_issue,
    cp_resend,
    ex_issue,
    mv_issue,
    mv_prefetch,
    ex_busy,
    ex_state_q,
    ex_first_q,
    ex_status_q,
    ex_prog_q,
    ex_pos_q,
    ex_meta_q,
    ex_value_q,
    ex_mask_q,
    ex_live_q,
    ex_lost_even,
    ex_tgt_row_q,
    ex_tgt_slot_q,
    ex_tgt_value_q,
    ex_tgt_mask_q,
    ex_tgt_state_q,
    ex_bnd_rows_q,
    ex_restore_q,
    ex_predv_q,
    ex_pred_q,
    ex_pred_row_q,
    ex_pred_slot_q,
    ex_resend_q
);

  `include "dw_acl_defs.vh"
  `include "dw_ue_defs.vh"

  localparam [POS_W-1:0] POS_ONE = 1;

  // Restoration moves allowed ahead of a waiting command
  localparam integer RS_SHARE_W = 4;
  localparam [RS_SHARE_W-1:0] RS_SHARE = 4'd2;

  // ==========================================================================
  // Ports
  // ==========================================================================

  input wire clk;
  input wire rst_n;
  input wire cm_valid;
  output wire cm_take;
  input wire ex_is_insert;
  input wire ex_is_delete;
  input wire ex_is_modify;
  input wire ex_is_read;
  input wire ex_is_bind;
  input wire ex_is_fence;
  input wire ex_malformed;
  input wire ex_wide_q;
  input wire ex_actonly_q;
  input wire ex_prof_wide;
  input wire [PROF_W-1:0] ex_prof_q;
  input wire [PAIR_W-1:0] ex_pair;
  input wire [ROWS-1:0] ex_rows;
  input wire [ROW_W-1:0] ex_pos_row;
  input wire [PROF_W-1:0] ex_pos_prof;
  input wire [1:0] ex_pos_banks;
  input wire [1:0] ex_tgt_banks;
  input wire [POSITIONS-1:0] sh_occ_bits;
  input wire [ROWS-1:0] ex_occ_row_err;
  input wire [ROWS-1:0] ex_occ_row_ded;
  input wire sh_rec_rd_valid;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_value;
  input wire [2*KEY_BITS-1:0] sh_rec_rd_mask;
  input wire [2*SH_META_W-1:0] sh_rec_rd_meta;
  input wire [1:0] sh_rec_rd_ded;
  input wire sh_map_rd_valid;
  input wire [RM_DATA_W-1:0] sh_map_rd_data;
  input wire sh_map_rd_ded;
  input wire pl_done;
  input wire [1:0] pl_status;
  input wire [ROW_W-1:0] pl_row;
  input wire [SLOT_W-1:0] pl_slot;
  input wire pl_down_ok;
  input wire pl_up_ok;
  input wire pl_err;
  input wire pl_lost;
  input wire [ROW_W-1:0] pl_bnd_row;
  output wire ex_place_err;
  output wire ue_sh_hold_req;
  input wire sh_hold_done;
  input wire pd_done;
  input wire pd_found;
  input wire [ROW_W-1:0] pd_found_row;
  input wire [SLOT_W-1:0] pd_found_slot;
  input wire pd_err;
  input wire mv_side_q;
  input wire mv_alt_ok_q;
  input wire mv_at_vac_q;
  input wire [ROW_W-1:0] mv_cur_row_q;
  input wire [SLOT_W-1:0] mv_cur_slot_q;
  input wire [POS_W-1:0] mv_left_q;
  input wire [CPL_MOVES_W-1:0] mv_done_q;
  input wire [2*KEY_BITS-1:0] mv_value_q;
  input wire [2*KEY_BITS-1:0] mv_mask_q;
  input wire [ROW_W-1:0] mv_src_row;
  input wire [SLOT_W-1:0] mv_src_slot;
  input wire mv_rd_free;
  input wire mv_src_live;
  input wire [ROW_W-1:0] mv_next_row;
  input wire [SLOT_W-1:0] mv_next_slot;
  input wire ex_pred_live;
  input wire [RID_W-1:0] ex_rd_rid;
  input wire [RID_W-1:0] ex_pred_rid;
  input wire sc_check;
  input wire sc_bad;
  input wire sc_end;
  input wire sc_drained;
  input wire er_issue;
  input wire er_bank;
  input wire tk_free;
  input wire tk_idle;
  input wire cp_free;
  input wire rs_req;
  input wire rs_want;
  output wire rs_take;
  output wire rs_done;
  output wire rs_fail;
  output wire rs_stale;
  output wire rs_fast;
  input wire [ROW_W-1:0] rs_dst_row;
  input wire [SLOT_W-1:0] rs_dst_slot;
  input wire [ROW_W-1:0] rs_src_row;
  input wire [SLOT_W-1:0] rs_src_slot;
  output wire ue_cpl_restore;
  input wire [ROWS-1:0] sr_lock_req;
  output reg [ROWS-1:0] ue_lock_ack;
  output wire lk_hold;
  input wire [PAIRS-1:0] ss_bind_lost;
  output wire bd_take;
  output reg [PAIR_W-1:0] ex_lost_pair;
  output wire bd_issue;
  output wire cp_resend;
  output wire ex_issue;
  output wire mv_issue;
  output wire mv_prefetch;
  output wire ex_busy;
  output reg [4:0] ex_state_q;
  output reg ex_first_q;
  output reg [7:0] ex_status_q;
  output reg [2:0] ex_prog_q;
  output reg [POS_W-1:0] ex_pos_q;
  output reg [2*SH_META_W-1:0] ex_meta_q;
  output reg [2*KEY_BITS-1:0] ex_value_q;
  output reg [2*KEY_BITS-1:0] ex_mask_q;
  output reg ex_live_q;
  output wire ex_lost_even;
  output reg [ROW_W-1:0] ex_tgt_row_q;
  output reg [SLOT_W-1:0] ex_tgt_slot_q;
  output reg [2*KEY_BITS-1:0] ex_tgt_value_q;
  output reg [2*KEY_BITS-1:0] ex_tgt_mask_q;
  output reg [3:0] ex_tgt_state_q;
  output reg [ROWS-1:0] ex_bnd_rows_q;
  output reg ex_restore_q;
  output reg ex_predv_q;
  output reg [RID_W-1:0] ex_pred_q;
  output reg [ROW_W-1:0] ex_pred_row_q;
  output reg [SLOT_W-1:0] ex_pred_slot_q;
  output reg ex_resend_q;

  // ==========================================================================
  // Record checks on the read data
  // ==========================================================================

  wire ex_rd_lost;
  wire ex_rd_valid_state;
  wire [3:0] ex_rd_state;
  wire ex_tgt_bad;
  wire ex_pair_wait;
  wire ex_pair_busy;
  reg ex_chain_q;
  reg [1:0] ex_lost_q;

  assign ex_rd_lost = |(sh_rec_rd_ded & ex_pos_banks);
  assign ex_rd_valid_state =
      (sh_rec_rd_meta[ex_pos_row[0]*SH_META_W+SH_STATE_LSB+:SH_STATE_W] == SH_VALID);
  assign ex_rd_state = {
    sh_rec_rd_meta[SH_META_W+SH_STATE_LSB+:SH_STATE_W], sh_rec_rd_meta[SH_STATE_LSB+:SH_STATE_W]
  };

  // A target whose record is valid or unreadable is never written, because
  // its old column bits would be unknown or in use
  assign ex_tgt_bad = |(ex_tgt_banks & (sh_rec_rd_ded |
                                        {ex_rd_state[3:2] == SH_VALID, ex_rd_state[1:0] == SH_VALID}));

  // A free bitmap word of the pair whose rebuild waits on a lost record
  // counts as holding a valid rule, because its lost slot may hold one
  assign ex_pair_wait = |ex_occ_row_err[ex_pair*2+:2];
  assign ex_pair_busy = (|sh_occ_bits[ex_pair*2*SLOTS+:2*SLOTS]) | (|ex_occ_row_ded[ex_pair*2+:2]);
  assign ex_lost_even = ex_lost_q[0];

  // ==========================================================================
  // Free bitmap reads of the move chain
  // ==========================================================================

  // The chain steps over the rows of the profile's pairs that hold a valid
  // rule, which it takes from the free bitmap. From the start of placement
  // to the first token of the command, a double-bit error in one of those
  // words stops the command, which is placed again after the hold. A word
  // that the hold leaves damaged waits on a lost record and cannot be read,
  // so the command is then refused with LOST_RECORD.
  reg [ROWS-1:0] ex_step_pair_rows;
  reg ex_rd_err_q;
  wire ex_rd_win;
  wire ex_rd_err;
  wire ex_word_lost;
  integer step_row;

  always @(*) begin
    for (step_row = 0; step_row < ROWS; step_row = step_row + 1)
    ex_step_pair_rows[step_row] = ex_rows[step_row] | ex_rows[step_row^1];
  end

  assign ex_rd_win = ~ex_restore_q & ((ex_state_q == EX_PLACE) | (ex_state_q == EX_TARGET) |
      (ex_state_q == EX_PRED) | (ex_state_q == EX_PRED_REC) | (ex_state_q == EX_SCAN) |
      (((ex_state_q == EX_MV_SRC) | (ex_state_q == EX_MV_ISSUE)) &
       (mv_done_q == {CPL_MOVES_W{1'b0}})));
  assign ex_rd_err = ex_rd_err_q | (ex_rd_win & (|(ex_occ_row_ded & ex_step_pair_rows)));
  assign ex_word_lost = |(ex_occ_row_ded & ~ex_occ_row_err & ex_step_pair_rows);
  assign ex_place_err = pl_err | ex_rd_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ex_rd_err_q <= 1'b0;
    else if (cm_take || ((ex_state_q == EX_HOLD) && sh_hold_done)) ex_rd_err_q <= 1'b0;
    else if (ex_rd_err) ex_rd_err_q <= 1'b1;
  end

  // ==========================================================================
  // Rebuild lock
  // ==========================================================================

  // A request holds back every new token program, so a grant waits only for
  // the program in flight, its valid token and its shadow writes
  wire lk_quiet;

  assign lk_hold = (|sr_lock_req) | (|ue_lock_ack);
  assign lk_quiet = tk_idle & (ex_state_q != EX_WRITE) & (ex_state_q != EX_RETIRE) &
      (ex_state_q != EX_MV_DST) & (ex_state_q != EX_MV_OLD) & (ex_state_q != EX_ERASE_WR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ue_lock_ack <= {ROWS{1'b0}};
    else ue_lock_ack <= sr_lock_req & (ue_lock_ack | {ROWS{lk_quiet}});
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  assign mv_issue = (ex_state_q == EX_MV_ISSUE) & tk_free & ~lk_hold & ~ex_rd_err;

  // A chain reads the next rule's record as it sends this move's program.
  // So does a restoration move, whose read names the rule that the next
  // restoration move plans to take.
  assign mv_prefetch = mv_issue & (ex_restore_q | (mv_left_q != POS_ONE));

  // ==========================================================================
  // Restoration plan
  // ==========================================================================

  // A command may run between two restoration moves and delete or change
  // the planned rule, so the next move drops its source if the record read
  // there names another rule, and the planner starts again
  reg rs_pf_out_q;
  reg rs_plan_valid_q;
  reg [RID_W-1:0] rs_plan_rid_q;
  reg [ROW_W-1:0] rs_plan_row_q;
  reg [SLOT_W-1:0] rs_plan_slot_q;
  reg rs_fresh_q;
  reg [ROW_W-1:0] rs_last_row_q;
  reg [SLOT_W-1:0] rs_last_slot_q;
  wire rs_plan_bank;
  wire [1:0] rs_plan_banks;
  wire [1:0] rs_rd_valid_banks;
  wire rs_plan_live;
  wire mv_src_bank;
  wire [RID_W-1:0] mv_src_rid;

  assign rs_plan_bank = ~ex_wide_q & rs_plan_row_q[0];
  assign rs_plan_banks = ex_wide_q ? 2'b11 : (rs_plan_row_q[0] ? 2'b10 : 2'b01);
  assign rs_rd_valid_banks = {
    sh_rec_rd_meta[SH_META_W+SH_STATE_LSB+:SH_STATE_W] == SH_VALID,
    sh_rec_rd_meta[SH_STATE_LSB+:SH_STATE_W] == SH_VALID
  };
  assign rs_plan_live = ((rs_rd_valid_banks & ~sh_rec_rd_ded & rs_plan_banks) == rs_plan_banks);
  assign mv_src_bank = ~ex_wide_q & mv_src_row[0];
  assign mv_src_rid = sh_rec_rd_meta[mv_src_bank*SH_META_W+SH_RID_LSB+:RID_W];
  assign rs_stale = ex_restore_q & sh_rec_rd_valid & (ex_state_q == EX_MV_SRC) & mv_src_live &
      rs_plan_valid_q & ({mv_src_row, mv_src_slot} == {rs_plan_row_q, rs_plan_slot_q}) &
      (mv_src_rid != rs_plan_rid_q);

  // With no command since the last restoration move, the next one takes its
  // rule from that read and its vacancy from the slot the last move left,
  // so it sends its program without reading either record again
  assign rs_fast = rs_fresh_q & rs_plan_valid_q &
      ({rs_src_row, rs_src_slot} == {rs_plan_row_q, rs_plan_slot_q}) &
      ({rs_dst_row, rs_dst_slot} == {rs_last_row_q, rs_last_slot_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_pf_out_q <= 1'b0;
      rs_plan_valid_q <= 1'b0;
      rs_plan_rid_q <= {RID_W{1'b0}};
      rs_plan_row_q <= {ROW_W{1'b0}};
      rs_plan_slot_q <= {SLOT_W{1'b0}};
      rs_fresh_q <= 1'b0;
      rs_last_row_q <= {ROW_W{1'b0}};
      rs_last_slot_q <= {SLOT_W{1'b0}};
    end else begin
      if (cm_take || bd_take || lk_hold) rs_fresh_q <= 1'b0;
      else if (rs_pf_out_q && sh_rec_rd_valid) rs_fresh_q <= 1'b1;

      if ((ex_state_q == EX_MV_OLD) && ex_restore_q) begin
        rs_last_row_q  <= mv_src_row;
        rs_last_slot_q <= mv_src_slot;
      end

      if (mv_prefetch && ex_restore_q) begin
        rs_pf_out_q <= 1'b1;
        rs_plan_valid_q <= 1'b0;
        rs_plan_row_q <= mv_next_row;
        rs_plan_slot_q <= mv_next_slot;
      end else if (rs_pf_out_q && sh_rec_rd_valid) begin
        rs_pf_out_q <= 1'b0;
        rs_plan_valid_q <= rs_plan_live;
        rs_plan_rid_q <= sh_rec_rd_meta[rs_plan_bank*SH_META_W+SH_RID_LSB+:RID_W];
      end else if (rs_stale) begin
        rs_plan_valid_q <= 1'b0;
      end
    end
  end

  // A binding lost at the array entry is sent again from the engine's copy,
  // once per loss
  reg [PAIRS-1:0] ex_resent_q;
  reg [PAIRS-1:0] ex_lost_pick;
  integer lost_index;

  always @(*) begin
    ex_lost_pick = ss_bind_lost & ~ex_resent_q;
    ex_lost_pair = {PAIR_W{1'b0}};
    for (lost_index = PAIRS - 1; lost_index >= 0; lost_index = lost_index - 1)
    if (ex_lost_pick[lost_index]) ex_lost_pair = lost_index[PAIR_W-1:0];
  end

  assign bd_take   = (ex_state_q == EX_IDLE) & (|ex_lost_pick);
  assign bd_issue  = (ex_state_q == EX_RESEND) & tk_free;
  assign cp_resend = bd_issue;

  reg [PAIRS-1:0] ex_resent_set;

  always @(*) begin
    for (lost_index = 0; lost_index < PAIRS; lost_index = lost_index + 1)
    ex_resent_set[lost_index] = bd_issue & (ex_pair == lost_index[PAIR_W-1:0]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ex_resent_q <= {PAIRS{1'b0}};
    else ex_resent_q <= (ex_resent_q | ex_resent_set) & ss_bind_lost;
  end

  // Restoration takes the engine between commands while idle, and ahead of
  // a waiting command until it has made its share since the last command
  reg [RS_SHARE_W-1:0] rs_used_q;
  wire [RS_SHARE_W-1:0] rs_share;
  wire rs_ahead;

  assign rs_share = RS_SHARE;

  assign rs_ahead = (rs_used_q < rs_share);
  assign rs_take = (ex_state_q == EX_IDLE) & ~bd_take & rs_req & (~cm_valid | rs_ahead);
  assign cm_take = (ex_state_q == EX_IDLE) & cm_valid & ~bd_take & ~rs_take & ~(rs_want & rs_ahead);
  assign ex_issue = (ex_state_q == EX_ISSUE) & cp_free & tk_free & ~lk_hold & ~ex_rd_err_q;
  assign ex_busy = (ex_state_q != EX_IDLE) & ~ex_restore_q;
  assign rs_done = (ex_state_q == EX_MV_OLD) & ex_restore_q;
  assign rs_fail  = ex_restore_q & sh_rec_rd_valid &
      (((ex_state_q == EX_RS_VAC) & ~mv_rd_free) | ((ex_state_q == EX_MV_SRC) & ~mv_src_live));
  assign ue_cpl_restore = rs_done;
  assign ue_sh_hold_req = (ex_state_q == EX_HOLD) & ex_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_state_q <= EX_IDLE;
      ex_first_q <= 1'b0;
      ex_status_q <= ST_OK;
      ex_prog_q <= PRG_NONE;
      ex_pos_q <= {POS_W{1'b0}};
      ex_meta_q <= {(2 * SH_META_W) {1'b0}};
      ex_value_q <= {(2 * KEY_BITS) {1'b0}};
      ex_mask_q <= {(2 * KEY_BITS) {1'b0}};
      ex_live_q <= 1'b0;
      ex_lost_q <= 2'b00;
      ex_tgt_row_q <= {ROW_W{1'b0}};
      ex_tgt_slot_q <= {SLOT_W{1'b0}};
      ex_tgt_value_q <= {(2 * KEY_BITS) {1'b0}};
      ex_tgt_mask_q <= {(2 * KEY_BITS) {1'b0}};
      ex_tgt_state_q <= 4'd0;
      ex_bnd_rows_q <= {ROWS{1'b0}};
      ex_restore_q <= 1'b0;
      ex_chain_q <= 1'b0;
      ex_predv_q <= 1'b0;
      ex_pred_q <= {RID_W{1'b0}};
      ex_pred_row_q <= {ROW_W{1'b0}};
      ex_pred_slot_q <= {SLOT_W{1'b0}};
      rs_used_q <= {RS_SHARE_W{1'b0}};
      ex_resend_q <= 1'b0;
    end else begin
      ex_first_q <= 1'b0;

      case (ex_state_q)
        // A restoration move runs as a one-move chain with no completion
        EX_IDLE: begin
          if (bd_take) begin
            ex_resend_q <= 1'b1;
            ex_restore_q <= 1'b0;
            ex_prog_q <= PRG_BIND;
            ex_state_q <= EX_RESEND;
          end else if (rs_take) begin
            ex_resend_q <= 1'b0;
            ex_restore_q <= 1'b1;
            ex_prog_q <= PRG_NONE;
            ex_bnd_rows_q <= {ROWS{1'b0}};
            if (rs_used_q != {RS_SHARE_W{1'b1}}) rs_used_q <= rs_used_q + 1'b1;
            ex_state_q <= rs_fast ? EX_MV_ISSUE : EX_RS_VAC;
            ex_first_q <= 1'b1;
          end else if (cm_take) begin
            ex_resend_q <= 1'b0;
            ex_restore_q <= 1'b0;
            ex_chain_q <= 1'b0;
            ex_predv_q <= 1'b0;
            ex_pred_q <= {RID_W{1'b0}};
            rs_used_q <= {RS_SHARE_W{1'b0}};
            ex_status_q <= ST_OK;
            ex_prog_q <= PRG_NONE;
            ex_lost_q <= 2'b00;
            ex_bnd_rows_q <= {ROWS{1'b0}};
            ex_state_q <= EX_DECODE;
            ex_first_q <= 1'b1;
          end
        end

        EX_DECODE: begin
          ex_first_q <= 1'b1;
          if (ex_malformed) begin
            ex_status_q <= ST_MALFORMED;
            ex_state_q  <= EX_ISSUE;
          end else if (ex_is_fence) begin
            ex_state_q <= EX_ISSUE;
          end else if (ex_is_bind) begin
            ex_state_q <= EX_BIND;
          end else begin
            ex_state_q <= EX_MAP;
          end
        end

        // Rule ID map
        EX_MAP: begin
          if (sh_map_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_pos_q   <= sh_map_rd_data[RM_POS_LSB+:POS_W];
            if (sh_map_rd_ded) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else if (ex_is_insert) begin
              if (sh_map_rd_data[RM_INUSE]) begin
                ex_status_q <= ST_RID_IN_USE;
                ex_state_q  <= EX_ISSUE;
              end else if (ex_wide_q != ex_prof_wide) begin
                ex_status_q <= ST_WRONG_WIDTH;
                ex_state_q  <= EX_ISSUE;
              end else begin
                ex_state_q <= EX_PLACE;
              end
            end else if (!sh_map_rd_data[RM_INUSE]) begin
              ex_status_q <= ST_RID_UNKNOWN;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_state_q <= EX_REC;
            end
          end
        end

        // Record of an existing rule
        EX_REC: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_meta_q  <= sh_rec_rd_meta;
            ex_value_q <= sh_rec_rd_value;
            ex_mask_q  <= sh_rec_rd_mask;
            ex_live_q  <= ~ex_rd_lost & ex_rd_valid_state;
            ex_lost_q  <= sh_rec_rd_ded & ex_pos_banks;
            if (ex_is_modify && (ex_prof_q != ex_pos_prof)) begin
              ex_status_q <= ST_MALFORMED;
              ex_state_q  <= EX_ISSUE;
            end else if ((ex_is_read || ex_is_modify && ex_actonly_q) &&
                         (ex_rd_lost || !ex_rd_valid_state)) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else if (ex_is_read) begin
              ex_state_q <= EX_ISSUE;
            end else if (ex_is_delete) begin
              ex_prog_q  <= PRG_DELETE;
              ex_state_q <= EX_ISSUE;
            end else if (ex_actonly_q) begin
              ex_prog_q  <= PRG_ACTION;
              ex_state_q <= EX_ISSUE;
            end else if (ex_wide_q != ex_prof_wide) begin
              ex_status_q <= ST_WRONG_WIDTH;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_state_q <= EX_PLACE;
            end
          end
        end

        // A placement read that met a double-bit error places the rule again
        // after the hold, which waits for the rebuild
        EX_PLACE: begin
          if (pl_done) begin
            ex_first_q <= 1'b1;
            ex_tgt_row_q <= pl_row;
            ex_tgt_slot_q <= pl_slot;
            if (ex_place_err) begin
              ex_state_q <= EX_HOLD;
            end else if (pl_lost) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else if (pl_status == PL_FULL) begin
              ex_status_q <= ST_TABLE_FULL;
              ex_state_q  <= EX_ISSUE;
            end else if ((pl_status == PL_MOVE) && !pl_down_ok && !pl_up_ok) begin
              ex_status_q <= ST_TABLE_FULL;
              ex_state_q  <= EX_ISSUE;
            end else if (pl_status == PL_MOVE) begin
              ex_state_q <= EX_SCAN;
            end else begin
              ex_state_q <= EX_TARGET;
            end
          end
        end

        EX_TARGET: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_tgt_value_q <= sh_rec_rd_value;
            ex_tgt_mask_q <= sh_rec_rd_mask;
            ex_tgt_state_q <= ex_rd_state;
            ex_pred_row_q <= ex_tgt_row_q;
            ex_pred_slot_q <= ex_tgt_slot_q;
            if (ex_tgt_bad) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_prog_q  <= ex_is_insert ? PRG_INSERT : PRG_MODIFY;
              ex_state_q <= EX_PRED;
            end
          end
        end

        // Last valid rule ahead of the new one. The chain toward higher
        // positions ends at rule A, which is that rule and was read by the scan.
        EX_PRED: begin
          if (pd_done && (pd_err || ex_rd_err_q)) begin
            ex_first_q <= 1'b1;
            ex_state_q <= EX_HOLD;
          end else if (pd_done) begin
            ex_first_q <= 1'b1;
            ex_predv_q <= 1'b0;
            ex_pred_row_q <= pd_found_row;
            ex_pred_slot_q <= pd_found_slot;
            if (pd_found) ex_state_q <= EX_PRED_REC;
            else if (ex_chain_q) ex_state_q <= EX_MV_SRC;
            else ex_state_q <= EX_ISSUE;
          end
        end

        EX_PRED_REC: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_pred_q  <= ex_pred_rid;
            ex_predv_q <= 1'b1;
            if (!ex_pred_live) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_prog_q   <= PRG_NONE;
              ex_state_q  <= EX_ISSUE;
            end else if (ex_chain_q) begin
              ex_state_q <= EX_MV_SRC;
            end else begin
              ex_state_q <= EX_ISSUE;
            end
          end
        end

        // Nothing of the command has been written yet
        EX_HOLD: begin
          if (sh_hold_done) begin
            ex_first_q  <= 1'b1;
            ex_chain_q  <= 1'b0;
            ex_predv_q  <= 1'b0;
            ex_pred_q   <= {RID_W{1'b0}};
            ex_prog_q   <= PRG_NONE;
            ex_status_q <= ST_OK;
            if (ex_is_bind) begin
              ex_state_q <= EX_BIND;
            end else if (ex_word_lost) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_state_q <= EX_PLACE;
            end
          end
        end

        EX_RESEND: begin
          if (bd_issue) begin
            ex_prog_q  <= PRG_NONE;
            ex_state_q <= EX_IDLE;
          end
        end

        // Vacancy of a restoration move, whose record gives the old bits
        EX_RS_VAC: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            ex_tgt_value_q <= sh_rec_rd_value;
            ex_tgt_mask_q <= sh_rec_rd_mask;
            ex_tgt_state_q <= ex_rd_state;
            if (!mv_rd_free) ex_state_q <= EX_IDLE;
            else ex_state_q <= EX_MV_SRC;
          end
        end

        // Every record of the chain is read before anything moves, so a lost
        // record refuses the command with nothing changed. The reads are
        // issued back to back and checked in order as they return.
        EX_SCAN: begin
          if (sc_drained) begin
            ex_first_q <= 1'b1;
            if (ex_status_q != ST_OK) ex_state_q <= EX_ISSUE;
          end

          if (sc_check) begin
            ex_first_q <= 1'b1;
            if (mv_at_vac_q) begin
              ex_tgt_value_q <= sh_rec_rd_value;
              ex_tgt_mask_q  <= sh_rec_rd_mask;
              ex_tgt_state_q <= ex_rd_state;
            end
            if (sc_bad) begin
              if (!mv_alt_ok_q) ex_status_q <= ST_LOST_RECORD;
            end else if (sc_end) begin
              ex_chain_q <= 1'b1;
              ex_pred_q <= ex_rd_rid;
              ex_predv_q <= 1'b1;
              ex_pred_row_q <= mv_cur_row_q;
              ex_pred_slot_q <= mv_cur_slot_q;
              if (mv_side_q) ex_state_q <= EX_PRED;
              else ex_state_q <= EX_MV_SRC;
            end
          end
        end

        // One move: read the rule, send its program, then write its new
        // record, map entry, index entry and occupancy, and retire the old slot.
        // A record lost since the scan stops a command's chain before its rule.
        // The moves already made keep the rules in order, so the command is
        // refused with them in place, and their row bounds are refreshed after
        // the completion.
        EX_MV_SRC: begin
          if (sh_rec_rd_valid) begin
            ex_first_q <= 1'b1;
            if (ex_restore_q && (!mv_src_live || rs_stale)) begin
              ex_state_q <= EX_IDLE;
            end else if (!mv_src_live) begin
              ex_status_q <= ST_LOST_RECORD;
              ex_prog_q   <= PRG_NONE;
              ex_state_q  <= EX_ISSUE;
            end else begin
              ex_state_q <= EX_MV_ISSUE;
            end
          end
        end

        EX_MV_ISSUE: begin
          if (ex_rd_err) begin
            ex_first_q <= 1'b1;
            ex_state_q <= EX_HOLD;
          end else if (mv_issue) begin
            ex_first_q <= 1'b1;
            ex_state_q <= EX_MV_DST;
          end
        end

        // A move inside one row keeps that row's first and last rule, so only
        // a move from one row to the next needs its bounds refreshed
        EX_MV_DST: begin
          ex_first_q <= 1'b1;
          if (mv_cur_row_q != mv_src_row) begin
            ex_bnd_rows_q[mv_cur_row_q] <= 1'b1;
            ex_bnd_rows_q[mv_src_row]   <= 1'b1;
          end
          if (ex_is_modify && (ex_pos_q == {mv_src_row, mv_src_slot}))
            ex_pos_q <= {mv_cur_row_q, mv_cur_slot_q};
          ex_state_q <= EX_MV_OLD;
        end

        // The emptied slot keeps the moved rule's bits, which are the old
        // bits for the next write into it
        EX_MV_OLD: begin
          ex_first_q <= 1'b1;
          ex_tgt_value_q <= mv_value_q;
          ex_tgt_mask_q <= mv_mask_q;
          ex_tgt_state_q <= {SH_STALE, SH_STALE};
          if (ex_restore_q) begin
            ex_state_q <= EX_BOUND;
          end else if (mv_left_q == POS_ONE) begin
            ex_tgt_row_q <= mv_src_row;
            ex_tgt_slot_q <= mv_src_slot;
            ex_prog_q <= ex_is_insert ? PRG_INSERT : PRG_MODIFY;
            ex_state_q <= EX_ISSUE;
          end else begin
            ex_first_q <= 1'b0;
            ex_state_q <= EX_MV_SRC;
          end
        end

        // A damaged free bitmap word of the pair is checked again after the
        // hold, which waits for its rebuild
        EX_BIND: begin
          ex_first_q <= 1'b1;
          if (ex_pair_wait) begin
            ex_state_q <= EX_HOLD;
          end else begin
            if (ex_pair_busy) ex_status_q <= ST_PAIR_NOT_EMPTY;
            else ex_prog_q <= PRG_BIND;
            ex_state_q <= EX_ISSUE;
          end
        end

        EX_ISSUE: begin
          if (ex_rd_err_q) begin
            ex_first_q <= 1'b1;
            ex_state_q <= EX_HOLD;
          end else if (ex_issue) begin
            ex_first_q <= 1'b1;
            if (ex_prog_q != PRG_NONE) ex_state_q <= EX_WRITE;
            else if (ex_bnd_rows_q != {ROWS{1'b0}}) ex_state_q <= EX_BOUND;
            else ex_state_q <= EX_IDLE;
          end
        end

        // New record, map entry, index entry and occupancy, or the changed
        // record of the old rule
        EX_WRITE: begin
          ex_first_q <= 1'b1;
          if (ex_prog_q == PRG_BIND) begin
            ex_state_q <= EX_IDLE;
          end else if (ex_prog_q == PRG_MODIFY) begin
            ex_bnd_rows_q[ex_tgt_row_q] <= 1'b1;
            ex_state_q <= EX_RETIRE;
          end else if (ex_prog_q == PRG_ACTION) begin
            ex_state_q <= EX_IDLE;
          end else if (ex_prog_q == PRG_DELETE) begin
            ex_bnd_rows_q[ex_pos_row] <= 1'b1;
            ex_state_q <= (|ex_lost_q) ? EX_ERASE : EX_BOUND;
          end else begin
            ex_bnd_rows_q[ex_tgt_row_q] <= 1'b1;
            ex_state_q <= EX_BOUND;
          end
        end

        // Old copy of a fully modified rule
        EX_RETIRE: begin
          ex_first_q <= 1'b1;
          ex_bnd_rows_q[ex_pos_row] <= 1'b1;
          ex_state_q <= (|ex_lost_q) ? EX_ERASE : EX_BOUND;
        end

        // Lost record rewrite: clear the old slot's columns, write an empty
        // record, then tell the rebuild engine once the tokens have entered
        EX_ERASE: begin
          if (er_issue) ex_state_q <= EX_ERASE_WR;
        end

        EX_ERASE_WR: begin
          ex_state_q <= EX_FIXED;
        end

        EX_FIXED: begin
          if (tk_idle) begin
            ex_lost_q[er_bank] <= 1'b0;
            if (ex_lost_q != 2'b11) begin
              ex_first_q <= 1'b1;
              ex_state_q <= EX_BOUND;
            end
          end
        end

        // Bounds of every row written, one row at a time
        // A restoration move waits here for the read that plans the next one
        EX_BOUND: begin
          if (ex_first_q) begin
            if (ex_bnd_rows_q != {ROWS{1'b0}}) ex_bnd_rows_q[pl_bnd_row] <= 1'b0;
            else if (!rs_pf_out_q || sh_rec_rd_valid) ex_state_q <= EX_IDLE;
            else ex_first_q <= 1'b1;
          end else if (pl_done) begin
            ex_first_q <= 1'b1;
          end
        end

        default: ex_state_q <= EX_IDLE;
      endcase
    end
  end

endmodule
