// ============================================================================
// dw_ss_bind.sv: binds the slot scheduler checker
// ============================================================================

bind dw_ss dw_ss_sched_chk u_ss_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .acl_init_done   (acl_init_done),
    .ro_credit_ok    (ro_credit_ok),
    .ss_lk_ready     (ss_lk_ready),
    .kb_accept       (kb_accept),
    .re_valid        (re_valid),
    .re_prof         (re_prof),
    .re_len          (re_len),
    .ue_tok_valid    (ue_tok_valid),
    .ue_tok_ready    (ue_tok_ready),
    .ue_tok_data     (ue_tok_data),
    .sr_tok_pri_valid(sr_tok_pri_valid),
    .sr_tok_pri_ready(sr_tok_pri_ready),
    .sr_tok_pri_data (sr_tok_pri_data),
    .sr_tok_bub_valid(sr_tok_bub_valid),
    .sr_tok_bub_ready(sr_tok_bub_ready),
    .sr_tok_bub_data (sr_tok_bub_data),
    .ss_slot_tok     (ss_slot_tok),
    .ss_slot_side    (ss_slot_side),
    .ss_forced_bubble(ss_forced_bubble)
);

bind dw_ss dw_ss_pair_chk u_ss_pair_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .bind_touch       (ss_bind_touch),
    .bind_double      (ss_bind_double),
    .bind_wb          (ss_bind_wb),
    .bind_repaired    (ss_bind_repaired),
    .ss_bind_bad      (ss_bind_bad),
    .ss_bind_err_valid(ss_bind_err_valid),
    .ss_bind_err_ded  (ss_bind_err_ded),
    .ss_bind_err_addr (ss_bind_err_addr),
    .ss_bind_pick     (ss_bind_pick),
    .bind_bad_q       (ss_bind_bad_q),
    .ss_bind_lost     (ss_bind_lost),
    .ue_bind_lost     (ue_bind_lost)
);
