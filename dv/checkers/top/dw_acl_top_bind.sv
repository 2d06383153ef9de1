// ============================================================================
// dw_acl_top_bind.sv: binds the port checkers into dw_acl_top
// ============================================================================

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(LK_DATA_W + LK_USER_W)
) u_lk_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_lk_tvalid),
    .tready(s_lk_tready),
    .tdata ({s_lk_tuser, s_lk_tdata}),
    .tlast (1'b0)
);

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(RS_DATA_W)
) u_rs_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_rs_tvalid),
    .tready(m_rs_tready),
    .tdata (m_rs_tdata),
    .tlast (1'b0)
);

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(CMD_DATA_W)
) u_cmd_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_cmd_tvalid),
    .tready(s_cmd_tready),
    .tdata (s_cmd_tdata),
    .tlast (s_cmd_tlast)
);

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(CMD_DATA_W)
) u_cpl_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_cpl_tvalid),
    .tready(m_cpl_tready),
    .tdata (m_cpl_tdata),
    .tlast (m_cpl_tlast)
);

bind dw_acl_top dw_acl_top_axil_chk u_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .awprot (s_axil_awprot),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr (s_axil_araddr),
    .arprot (s_axil_arprot),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp)
);

bind dw_acl_top dw_acl_top_reset_chk u_reset_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_lk_tready   (s_lk_tready),
    .s_cmd_tready  (s_cmd_tready),
    .m_rs_tvalid   (m_rs_tvalid),
    .m_cpl_tvalid  (m_cpl_tvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .irq           (irq)
);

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
