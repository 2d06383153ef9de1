// ============================================================================
// dw_sr_rbd_rd_bind.sv: binds the rebuild reader checkers
// ============================================================================

bind dw_sr_rbd_rd dw_sr_rbd_rd_chk u_rd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .own_done      (own_done),
    .rb_sh_rd_req  (rb_sh_rd_req),
    .sh_rb_rd_gnt  (sh_rb_rd_gnt),
    .sh_rb_rd_valid(sh_rb_rd_valid),
    .ret_pop       (ret_pop)
);
