// ============================================================================
// dw_ue_bind.sv: binds the update engine checkers
// ============================================================================

bind dw_ue dw_ue_stream_chk #(
    .CmdW(CMD_DATA_W),
    .TokW(TOK_W)
) u_stream_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .acl_init_done(acl_init_done),
    .s_cmd_tvalid (s_cmd_tvalid),
    .s_cmd_tready (s_cmd_tready),
    .s_cmd_tdata  (s_cmd_tdata),
    .s_cmd_tlast  (s_cmd_tlast),
    .m_cpl_tvalid (m_cpl_tvalid),
    .m_cpl_tready (m_cpl_tready),
    .m_cpl_tdata  (m_cpl_tdata),
    .m_cpl_tlast  (m_cpl_tlast),
    .ue_tok_valid (ue_tok_valid),
    .ue_tok_ready (ue_tok_ready),
    .ue_tok_data  (ue_tok_data)
);

bind dw_ue dw_ue_move_chk #(
    .TokW(TOK_W)
) u_move_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ue_tok_valid(ue_tok_valid),
    .ue_tok_ready(ue_tok_ready),
    .ue_tok_data (ue_tok_data)
);

bind dw_ue dw_ue_lock_chk #(
    .Rows (ROWS),
    .TokW (TOK_W),
    .CmdW (CMD_DATA_W),
    .AddrW(SH_ADDR_W),
    .SlotW(SLOT_W)
) u_lock_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sr_lock_req      (sr_lock_req),
    .ue_lock_ack      (ue_lock_ack),
    .ue_cpl_restore   (ue_cpl_restore),
    .ue_tok_valid     (ue_tok_valid),
    .ue_tok_ready     (ue_tok_ready),
    .ue_tok_data      (ue_tok_data),
    .ue_sh_rec_en     (ue_sh_rec_en),
    .ue_sh_rec_key_we (ue_sh_rec_key_we),
    .ue_sh_rec_meta_we(ue_sh_rec_meta_we),
    .ue_sh_rec_addr   (ue_sh_rec_addr),
    .m_cpl_tvalid     (m_cpl_tvalid),
    .m_cpl_tready     (m_cpl_tready),
    .m_cpl_tdata      (m_cpl_tdata),
    .m_cpl_tlast      (m_cpl_tlast)
);

bind dw_ue_chain dw_ue_chain_chk #(
    .ScanState     (EX_SCAN),
    .MoveSrcState  (EX_MV_SRC),
    .MoveIssueState(EX_MV_ISSUE),
    .MoveDstState  (EX_MV_DST),
    .MoveOldState  (EX_MV_OLD),
    .BoundState    (EX_BOUND),
    .Rows          (ROWS),
    .RowW          (ROW_W),
    .SlotW         (SLOT_W),
    .MovesW        (CPL_MOVES_W)
) u_chain_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ex_state_q     (ex_state_q),
    .sh_rec_rd_valid(sh_rec_rd_valid),
    .sh_rec_rd_ded  (sh_rec_rd_ded),
    .sc_out_q       (sc_out_q),
    .rs_take        (rs_take),
    .rs_fast        (rs_fast),
    .mv_src_banks   (mv_src_banks),
    .ex_restore_q   (ex_restore_q),
    .ex_step_rows   (ex_step_rows),
    .mv_side_q      (mv_side_q),
    .mv_cur_row_q   (mv_cur_row_q),
    .mv_cur_slot_q  (mv_cur_slot_q),
    .mv_src_row     (mv_src_row),
    .mv_src_slot    (mv_src_slot),
    .mv_done_q      (mv_done_q)
);

bind dw_ue dw_ue_lost_chk #(
    .Rows (ROWS),
    .TokW (TOK_W),
    .AddrW(SH_ADDR_W),
    .SlotW(SLOT_W),
    .RowW (ROW_W),
    .MetaW(SH_META_W)
) u_lost_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ue_tok_valid       (ue_tok_valid),
    .ue_tok_ready       (ue_tok_ready),
    .ue_tok_data        (ue_tok_data),
    .ue_lock_ack        (ue_lock_ack),
    .ue_sh_rec_en       (ue_sh_rec_en),
    .ue_sh_rec_key_we   (ue_sh_rec_key_we),
    .ue_sh_rec_meta_we  (ue_sh_rec_meta_we),
    .ue_sh_rec_addr     (ue_sh_rec_addr),
    .ue_sh_rec_meta     (ue_sh_rec_meta),
    .ue_lost_fixed_valid(ue_lost_fixed_valid),
    .ue_lost_fixed_row  (ue_lost_fixed_row)
);

bind dw_ue dw_ue_late_chk #(
    .Rows          (ROWS),
    .Slots         (SLOTS),
    .OccWords      (OCC_WORDS),
    .MovesW        (CPL_MOVES_W),
    .IdleState     (EX_IDLE),
    .PlaceState    (EX_PLACE),
    .TargetState   (EX_TARGET),
    .ScanState     (EX_SCAN),
    .MoveSrcState  (EX_MV_SRC),
    .MoveIssueState(EX_MV_ISSUE),
    .MoveOldState  (EX_MV_OLD),
    .PredState     (EX_PRED),
    .PredRecState  (EX_PRED_REC),
    .NoProgram     (PRG_NONE)
) u_late_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pl_start         (pl_start),
    .pl_bounds        (pl_bounds),
    .pl_done          (pl_done),
    .pl_rows          (pl_rows),
    .pd_start         (pd_start),
    .pd_done          (pd_done),
    .ue_sh_pi_ld_en   (ue_sh_pi_ld_en),
    .sh_pi_row_err    (sh_pi_row_err),
    .sh_pb_err        (sh_pb_err),
    .sh_occ_err       (sh_occ_err),
    .sh_occ_ded       (sh_occ_ded),
    .occ_row_err      (ue_occ_row_err),
    .ex_state_q       (u_exec.ex_state_q),
    .ex_restore_q     (u_exec.ex_restore_q),
    .mv_done_q        (u_exec.mv_done_q),
    .rs_state_q       (u_rst.rs_state_q),
    .rs_take          (rs_take),
    .tk_start         (tk_start),
    .tk_prog          (tk_prog),
    .ue_sh_rec_en     (ue_sh_rec_en),
    .ue_sh_rec_key_we (ue_sh_rec_key_we),
    .ue_sh_rec_meta_we(ue_sh_rec_meta_we),
    .ue_sh_map_en     (ue_sh_map_en),
    .ue_sh_map_we     (ue_sh_map_we),
    .ue_sh_pi_wr_en   (ue_sh_pi_wr_en),
    .ue_sh_occ_wr_en  (ue_sh_occ_wr_en)
);

bind dw_ue_rst dw_ue_quiet_chk #(
    .Positions(POSITIONS),
    .Blocks   (NBLK),
    .PickState(RS_PICK)
) u_quiet_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rs_clear  (rs_clear),
    .rs_idle   (rs_idle),
    .rs_want   (rs_want),
    .rs_done   (rs_done),
    .rs_state_q(rs_state_q)
);

bind dw_ue_place dw_ue_bound_chk #(
    .Rows      (ROWS),
    .Slots     (SLOTS),
    .LoadState (ST_B_LOAD),
    .WriteState(ST_B_WRITE),
    .WaitState (ST_B_WAIT)
) u_bound_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pl_state_q     (pl_state_q),
    .pl_bnd_row_q   (pl_bnd_row_q),
    .sh_occ_bits    (sh_occ_bits),
    .pl_occ_row_err (pl_occ_row_err),
    .pl_occ_row_ded (pl_occ_row_ded),
    .sh_pi_row_err  (sh_pi_row_err),
    .sh_pi_row_ded  (sh_pi_row_ded),
    .ue_sh_pb_wr_en (ue_sh_pb_wr_en),
    .ue_sh_pb_wr_unk(ue_sh_pb_wr_unk)
);

bind dw_ue dw_ue_pair_chk #(
    .Slots    (SLOTS),
    .WordW    (VAL_DATA_W),
    .OccWords (OCC_WORDS),
    .PairW    (PAIR_W),
    .BindState(EX_BIND),
    .HoldState(EX_HOLD),
    .ProgBind (PRG_BIND),
    .NotEmpty (ST_PAIR_NOT_EMPTY)
) u_pair_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ex_state_q (u_exec.ex_state_q),
    .ex_prog_q  (u_exec.ex_prog_q),
    .ex_status_q(u_exec.ex_status_q),
    .ex_pair    (u_exec.ex_pair),
    .sh_occ_ded (sh_occ_ded),
    .sh_occ_err (sh_occ_err)
);

bind dw_ue_place dw_ue_place_chk #(
    .Rows        (ROWS),
    .Slots       (SLOTS),
    .IdleState   (ST_IDLE),
    .ExclCmpState(ST_X_CMP),
    .ACmpState   (ST_A_CMP),
    .BCmpState   (ST_K_CMP)
) u_place_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pl_state_q     (pl_state_q),
    .pl_bnd_mode_q  (pl_bnd_mode_q),
    .pl_rows_q      (pl_rows_q),
    .pl_excl_en_q   (pl_excl_en_q),
    .pl_excl_row_q  (pl_excl_row_q),
    .pl_excl_slot_q (pl_excl_slot_q),
    .pl_has_a_q     (pl_has_a_q),
    .pl_done        (pl_done),
    .pl_lost        (pl_lost),
    .sh_occ_bits    (sh_occ_bits),
    .sh_pb_err      (sh_pb_err),
    .sh_pb_ded      (sh_pb_ded),
    .sh_pi_row_err  (sh_pi_row_err),
    .sh_pi_row_ded  (sh_pi_row_ded),
    .ue_sh_pi_ld_en (ue_sh_pi_ld_en),
    .ue_sh_pi_ld_row(ue_sh_pi_ld_row)
);

bind dw_ue dw_ue_hold_chk #(
    .Rows      (ROWS),
    .Slots     (SLOTS),
    .OccWords  (OCC_WORDS),
    .PlaceState(EX_PLACE),
    .IssueState(EX_ISSUE),
    .HoldState (EX_HOLD),
    .LostRecord(ST_LOST_RECORD)
) u_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cm_take      (cm_take),
    .ex_state_q   (u_exec.ex_state_q),
    .ex_status_q  (u_exec.ex_status_q),
    .ex_place_err (u_exec.ex_place_err),
    .pl_done      (pl_done),
    .pl_lost      (pl_lost),
    .sh_hold_done (sh_hold_done),
    .sh_pb_err    (sh_pb_err),
    .sh_pi_row_err(sh_pi_row_err),
    .sh_occ_err   (sh_occ_err),
    .sh_occ_ded   (sh_occ_ded)
);
