// ============================================================================
// dw_bv_bind.sv: binds the array checker
// ============================================================================

bind dw_bv dw_bv_chk u_bv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ss_slot_tok    (ss_slot_tok),
    .ss_slot_side   (ss_slot_side),
    .sr_rep_data    (sr_rep_data),
    .bv_init_done   (bv_init_done),
    .bv_out_side    (bv_out_side),
    .bv_row_ev_valid(bv_row_ev_valid),
    .bv_err_valid   (bv_err_valid),
    .bv_err_ded     (bv_err_ded),
    .bv_err_table   (bv_err_table),
    .bv_err_row     (bv_err_row),
    .bv_err_stage   (bv_err_stage),
    .bv_err_word    (bv_err_word),
    .bv_err_bit     (bv_err_bit),
    .bv_err_value   (bv_err_value),
    .bv_err_syndrome(bv_err_syndrome)
);
