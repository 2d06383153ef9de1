// ============================================================================
// dw_sr_rbd_bind.sv: binds the rebuild engine checkers
// ============================================================================

bind dw_sr_rbd dw_sr_rbd_chk u_rbd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rb_tok_valid(rb_tok_valid),
    .rb_tok_ready(rb_tok_ready),
    .rb_tok_data (rb_tok_data),
    .rb_rep_data (rb_rep_data),
    .sr_lock_req (sr_lock_req),
    .ue_lock_ack (ue_lock_ack),
    .rb_sh_rd_req(rb_sh_rd_req),
    .sh_rb_rd_gnt(sh_rb_rd_gnt)
);
