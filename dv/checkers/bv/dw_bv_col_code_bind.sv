// ============================================================================
// dw_bv_col_code_bind.sv: binds the column code checker
// ============================================================================

bind dw_bv_stage dw_bv_col_code_chk u_bv_col_code_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bv_col_op_s0 (bv_col_op_s0),
    .bv_bit0_s0   (bv_bit0_s0),
    .bv_flag_s0   (bv_flag_s0),
    .bv_stride_s0 (bv_stride_s0),
    .bv_check_base(bv_check_base)
);
