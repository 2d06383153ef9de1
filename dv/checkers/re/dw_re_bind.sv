// ============================================================================
// dw_re_bind.sv: binds the range encoder checker
// ============================================================================

bind dw_re dw_re_pipe_chk u_re_pipe_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .kb_valid(kb_valid),
    .kb_key  (kb_key),
    .kb_wide (kb_wide),
    .kb_prof (kb_prof),
    .kb_len  (kb_len),
    .kb_l4v  (kb_l4v),
    .re_valid(re_valid),
    .re_key  (re_key),
    .re_wide (re_wide),
    .re_prof (re_prof),
    .re_len  (re_len)
);
