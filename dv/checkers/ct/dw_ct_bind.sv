// ============================================================================
// dw_ct_bind.sv: binds the counter checker
// ============================================================================

bind dw_ct dw_ct_chk #(
    .RID_W    (RID_W),
    .RULE_IDS (RULE_IDS),
    .FWD      (FWD),
    .CLR_CNT_W(CLR_CNT_W)
) u_ct_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ct_init_done   (ct_init_done),
    .hit            (ct_hit),
    .clr            (ct_clr_q),
    .clr_rid        (ct_clr_rid_q),
    .rg_snap_go     (rg_snap_go),
    .snap_pend      (ct_snap_pend_q),
    .ct_snap_done   (ct_snap_done),
    .inj_req        (ct_inj_req),
    .ct_inj_done    (ct_inj_done),
    .v_s0           (ct_v_s0),
    .inc_s0         (ct_inc_s0),
    .v_s2           (ct_v_s2),
    .fsel_s2        (ct_fsel_s2),
    .v_s5           (ct_v_s5),
    .cnt_s5         (ct_cnt_s5),
    .pend           (ct_pend_q),
    .wr_en          (ct_wr_en),
    .wr_rid         (ct_wr_rid),
    .ct_err_valid   (ct_err_valid),
    .ct_err_ded     (ct_err_ded),
    .ct_err_syndrome(ct_err_syndrome),
    .ct_err_addr    (ct_err_addr)
);
