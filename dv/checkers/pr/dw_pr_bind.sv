// ============================================================================
// dw_pr_bind.sv: binds the priority resolver checker
// ============================================================================

bind dw_pr dw_pr_chk u_pr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .bv_out_vec (bv_out_vec),
    .bv_out_side(bv_out_side),
    .pr_out_hit (pr_out_hit),
    .pr_out_pos (pr_out_pos),
    .pr_out_ded (pr_out_ded),
    .pr_out_side(pr_out_side)
);
