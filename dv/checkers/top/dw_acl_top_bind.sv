// ============================================================================
// dw_acl_top_bind.sv: binds the update checker into dw_acl_top
// ============================================================================

// Update limit of the build, from the datasheet's limits section
`ifdef DW_ACL_CFG_PROOF
`define DW_ACL_UPDATE_LIMIT 392
`else
`define DW_ACL_UPDATE_LIMIT 850
`endif

bind dw_acl_top dw_acl_top_update_chk #(
    .ROWS       (ROWS),
    .SLOTS      (SLOTS),
    .PAIR_W     (PAIR_W),
    .ROW_W      (ROW_W),
    .SLOT_W     (SLOT_W),
    .RID_W      (RID_W),
    .TOK_W      (TOK_W),
    .TOK_KIND_W (TOK_KIND_W),
    .TC_PAIR    (TC_PAIR),
    .TC_ROWEN   (TC_ROWEN),
    .TC_SLOT    (TC_SLOT),
    .TV_SET_EN  (TV_SET_EN),
    .TV_SET_ROW (TV_SET_ROW),
    .TV_SET_SLOT(TV_SET_SLOT),
    .TV_SET_WIDE(TV_SET_WIDE),
    .TV_CLR_EN  (TV_CLR_EN),
    .TV_CLR_ROW (TV_CLR_ROW),
    .TV_CLR_SLOT(TV_CLR_SLOT),
    .TV_CLR_WIDE(TV_CLR_WIDE),
    .TA_POS     (TA_POS),
    .TA_RID     (TA_RID),
    .LIMIT      (`DW_ACL_UPDATE_LIMIT)
) u_update_chk (
    .clk        (clk),
    .rst_n      (acl_rst_n),
    .slot_tok   (ss_slot_tok),
    .cmd_tvalid (s_cmd_tvalid),
    .cmd_tready (s_cmd_tready),
    .cmd_tlast  (s_cmd_tlast),
    .cpl_tvalid (m_cpl_tvalid),
    .cpl_tready (m_cpl_tready),
    .cpl_tlast  (m_cpl_tlast),
    .repair_open(sr_repair_open)
);
