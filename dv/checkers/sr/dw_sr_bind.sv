// ============================================================================
// dw_sr_bind.sv: binds the scrubber checker
// ============================================================================

bind dw_sr_core dw_sr_chk u_sr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .acl_init_done   (acl_init_done),
    .pd_entry_state  (pd_entry_state),
    .pd_entry_key    (pd_entry_key),
    .pd_wb_valid     (pd_wb_valid),
    .pd_ded_valid    (pd_ded_valid),
    .pd_ded_ready    (pd_ded_ready),
    .pd_ded_table    (pd_ded_table),
    .pd_ded_row      (pd_ded_row),
    .pd_ded_stage    (pd_ded_stage),
    .pd_ded_word     (pd_ded_word),
    .pd_ded_pos      (pd_ded_pos),
    .sr_err_valid    (sr_err_valid),
    .sr_err_table    (sr_err_table),
    .sr_err_addr     (sr_err_addr),
    .sr_scrub_pass   (sr_scrub_pass),
    .sr_tok_pri_valid(sr_tok_pri_valid),
    .sr_tok_pri_ready(sr_tok_pri_ready),
    .sr_tok_pri_data (sr_tok_pri_data),
    .sr_tok_bub_valid(sr_tok_bub_valid),
    .sr_tok_bub_ready(sr_tok_bub_ready),
    .sr_tok_bub_data (sr_tok_bub_data),
    .in_tok_valid    (in_tok_valid),
    .in_tok_ready    (in_tok_ready),
    .in_tok_data     (in_tok_data),
    .in_busy_q       (u_inj.in_busy_q)
);

bind dw_sr_pend dw_sr_pend_chk #(
    .KEY_W   (PEND_KEY_W),
    .FIELDS_W(SH_EV_W)
) u_pend_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sh_err_valid  (sh_err_valid),
    .sh_err_ready  (sh_err_ready),
    .sh_err_fields ({sh_err_ded, sh_err_table, sh_err_addr, sh_err_syndrome}),
    .sh_queue_count(sh_queue_count),
    .sh_head_pop   (sh_head_pop),
    .ev_sh_win     (ev_win[SRC_SH]),
    .win_any       (win_any),
    .win_new       (win_new),
    .win_key       (win_key),
    .pe_any_free   (pe_any_free),
    .sr_err_valid  (sr_err_valid),
    .sr_drop_valid (sr_drop_valid)
);
