// ============================================================================
// dw_sr_rbd_rd_bind.sv: binds the rebuild reader checkers
// ============================================================================

bind dw_sr_rbd_rd dw_sr_rbd_rd_chk u_rd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rb_sh_rd_req(rb_sh_rd_req),
    .sh_rb_rd_gnt(sh_rb_rd_gnt),
    .ret_valid   (ret_valid),
    .ret_pop     (ret_pop),
    .bs_ret      (bs_ret),
    .own_cur     (own_cur),
    .ret_head    (ret_head)
);
