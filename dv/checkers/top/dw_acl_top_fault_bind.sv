// ============================================================================
// dw_acl_top_fault_bind.sv: binds the fault checker into dw_acl_top
// ============================================================================

bind dw_acl_top dw_acl_top_fault_chk u_fault_chk (
    .clk         (clk),
    .rst_n       (acl_rst_n),
    .ss_slot_side(ss_slot_side),
    .rg_prof_fail(rg_prof_fail),
    .rg_cfg_bad  (rg_cfg_bad),
    .at_res_valid(at_res_valid),
    .at_res_data (at_res_data)
);
