// ============================================================================
// dw_bv_stage_bind.sv: binds the stage checker
// ============================================================================

bind dw_bv_stage dw_bv_stage_chk u_bv_stage_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bv_inj_data_s1(bv_inj_data_s1),
    .bv_inj_defer  (bv_inj_defer),
    .bv_def_valid_q(bv_def_valid_q),
    .bv_def_go     (bv_def_go)
);
