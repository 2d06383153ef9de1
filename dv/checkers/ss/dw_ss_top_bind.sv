// ============================================================================
// dw_ss_top_bind.sv: binds the lookup entry checker at the top level
// ============================================================================

bind dw_acl_top dw_ss_entry_chk u_ss_entry_chk (
    .clk         (clk),
    .rst_n       (acl_rst_n),
    .kb_accept   (kb_accept),
    .s_lk_tuser  (s_lk_tuser),
    .ss_slot_side(ss_slot_side)
);
