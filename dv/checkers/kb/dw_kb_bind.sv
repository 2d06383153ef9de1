// ============================================================================
// dw_kb_bind.sv: binds the key builder checker
// ============================================================================

bind dw_kb dw_kb_pipe_chk u_kb_pipe_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_lk_tvalid(s_lk_tvalid),
    .s_lk_tuser (s_lk_tuser),
    .ss_lk_ready(ss_lk_ready),
    .kb_accept  (kb_accept),
    .kb_valid   (kb_valid),
    .kb_key     (kb_key),
    .kb_wide    (kb_wide),
    .kb_prof    (kb_prof),
    .kb_len     (kb_len)
);
