// ============================================================================
// dw_ro_bind.sv: binds the result output checker
// ============================================================================

bind dw_ro dw_ro_chk u_ro_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .kb_accept    (kb_accept),
    .at_res_valid (at_res_valid),
    .at_res_data  (at_res_data),
    .ro_credit_ok (ro_credit_ok),
    .ro_credit_q  (ro_credit_q),
    .ro_fifo_ready(ro_fifo_ready),
    .ro_fifo_count(ro_fifo_count),
    .m_rs_tvalid  (m_rs_tvalid),
    .m_rs_tready  (m_rs_tready),
    .m_rs_tdata   (m_rs_tdata)
);
