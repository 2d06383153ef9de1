// ============================================================================
// dw_bv_stage_bind.sv: binds the stage checker
// ============================================================================

bind dw_bv_stage dw_bv_stage_chk u_bv_stage_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bv_lk_s0     (bv_lk_s0),
    .bv_col_op_s0 (bv_col_op_s0),
    .bv_word_en_s0(bv_word_en_s0),
    .bv_inj_op_s0 (bv_inj_op_s0),
    .bv_pend_en_s1(bv_pend_en_s1)
);
