// ============================================================================
// dw_ct_bind.sv: binds the counter checker
// ============================================================================

bind dw_ct dw_ct_chk #(
    .RID_W   (RID_W),
    .RULE_IDS(RULE_IDS)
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
    .pend           (ct_pend_q),
    .ct_err_valid   (ct_err_valid),
    .ct_err_ded     (ct_err_ded),
    .ct_err_syndrome(ct_err_syndrome),
    .ct_err_addr    (ct_err_addr),
    .ev             ({ct_byte_ev, ct_pkt_ev}),
    .ev_ready       ({ct_byte_q_ready, ct_pkt_q_ready}),
    .drop_valid     (ct_drop_valid)
);
