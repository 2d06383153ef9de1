// ============================================================================
// dw_ct_pipe_bind.sv: binds the counter pipeline checker
// ============================================================================

bind dw_ct_pipe dw_ct_pipe_chk #(
    .RID_W    (RID_W),
    .FWD      (FWD),
    .CLR_CNT_W(CLR_CNT_W)
) u_ct_pipe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ct_init_done(ct_init_done),
    .hit         (ct_hit),
    .issue_snap  (ct_issue_snap),
    .snap_clear  (ct_snap_clear),
    .issue_inj   (ct_issue_inj),
    .v_s0        (ct_v_s0),
    .inc_s0      (ct_inc_s0),
    .v_s2        (ct_v_s2),
    .fsel_s2     (ct_fsel_s2),
    .v_s4        (ct_v_s4),
    .store_s4    (ct_store_s4),
    .v_s5        (ct_v_s5),
    .cnt_s5      (ct_cnt_s5),
    .wr_en       (ct_wr_en),
    .wr_rid      (ct_wr_rid)
);
