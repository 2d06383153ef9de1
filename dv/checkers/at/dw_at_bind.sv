// ============================================================================
// dw_at_bind.sv: binds the action table checker
// ============================================================================

bind dw_at dw_at_chk u_at_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pr_out_hit  (pr_out_hit),
    .pr_out_side (pr_out_side),
    .at_init_done(at_init_done),
    .at_res_valid(at_res_valid),
    .at_res_data (at_res_data),
    .at_err_valid(at_err_valid),
    .at_err_ded  (at_err_ded),
    .at_err_bit  (at_err_bit)
);
