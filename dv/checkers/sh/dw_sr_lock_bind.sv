// ============================================================================
// dw_sr_lock_bind.sv: binds the rebuild lock checker to the top
// ============================================================================

bind dw_acl_top dw_sr_lock_chk u_sr_lock_chk (
    .clk         (clk),
    .rst_n       (acl_rst_n),
    .ue_tok_valid(ue_tok_valid),
    .ue_tok_ready(ue_tok_ready),
    .ue_tok_data (ue_tok_data),
    .sr_lock_req (sr_lock_req),
    .ue_lock_ack (ue_lock_ack)
);
