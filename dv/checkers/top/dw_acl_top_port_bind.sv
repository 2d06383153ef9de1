// ============================================================================
// dw_acl_top_port_bind.sv: port checkers bound into dw_acl_top
// ============================================================================

// Widths come from the testbench package, because the synthesized netlist
// keeps the block's ports but not its localparams.

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(acl_tb_pkg::LK_DATA_W + acl_tb_pkg::LK_USER_W)
) u_lk_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_lk_tvalid),
    .tready(s_lk_tready),
    .tdata ({s_lk_tuser, s_lk_tdata}),
    .tlast (1'b0)
);

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(acl_tb_pkg::RS_DATA_W)
) u_rs_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_rs_tvalid),
    .tready(m_rs_tready),
    .tdata (m_rs_tdata),
    .tlast (1'b0)
);

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(acl_tb_pkg::CMD_DATA_W)
) u_cmd_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_cmd_tvalid),
    .tready(s_cmd_tready),
    .tdata (s_cmd_tdata),
    .tlast (s_cmd_tlast)
);

bind dw_acl_top dw_acl_top_axis_chk #(
    .DATA_W(acl_tb_pkg::CMD_DATA_W)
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
