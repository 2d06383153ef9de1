// ============================================================================
// dw_acl_top_cover_bind.sv: binds the test plan cover points
// ============================================================================

bind dw_acl_top dw_acl_top_cover #(
    .LK_W  (LK_DATA_W + LK_USER_W),
    .RS_W  (RS_DATA_W),
    .CMD_W (CMD_DATA_W),
    .ADDR_W(AXIL_ADDR_W)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_lk_tvalid   (s_lk_tvalid),
    .s_lk_tready   (s_lk_tready),
    .m_rs_tvalid   (m_rs_tvalid),
    .m_rs_tready   (m_rs_tready),
    .m_rs_tdata    (m_rs_tdata),
    .s_cmd_tvalid  (s_cmd_tvalid),
    .s_cmd_tready  (s_cmd_tready),
    .s_cmd_tdata   (s_cmd_tdata),
    .s_cmd_tlast   (s_cmd_tlast),
    .m_cpl_tvalid  (m_cpl_tvalid),
    .m_cpl_tready  (m_cpl_tready),
    .m_cpl_tdata   (m_cpl_tdata),
    .m_cpl_tlast   (m_cpl_tlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr)
);

bind dw_rg dw_rg_cover #(
    .TABLE_W(ERR_TABLE_W)
) u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .sr_err_valid  (sr_err_valid),
    .sr_err_ded    (sr_err_ded),
    .sr_err_table  (sr_err_table),
    .sr_repair_open(sr_repair_open),
    .sr_shadow_lost(sr_shadow_lost),
    .ue_cpl_event  (ue_cpl_event),
    .ue_cpl_refused(ue_cpl_refused),
    .ct_ctr_err    (ct_ctr_err)
);

bind dw_rg_err dw_rg_err_cover #(
    .TABLES(ERR_TABLES)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .err_valid       (err_valid),
    .err_ded         (err_ded),
    .err_irq_sec     (err_irq_sec),
    .err_irq_ded     (err_irq_ded),
    .err_irq_overflow(err_irq_overflow)
);
