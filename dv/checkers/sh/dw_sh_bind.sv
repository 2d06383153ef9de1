// ============================================================================
// dw_sh_bind.sv: binds the rule shadow checkers
// ============================================================================

bind dw_sh_port dw_sh_port_chk u_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_en    (init_en),
    .write_back (pt_wb),
    .engine_gnt (pt_en & ~pt_wb & ~pt_rb_gnt & ~pt_mt_gnt),
    .repair_req (rb_rd_req),
    .repair_gnt (pt_rb_gnt),
    .maint_gnt  (pt_mt_gnt),
    .queue_push (eq_push),
    .queue_full (eq_full),
    .engine_wait(eq_cur_valid & ~eng_ok),
    .yield_count(yield_count_q)
);

bind dw_sh_map dw_sh_map_chk u_map_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_en      (init_en),
    .engine_go    (eng_go),
    .write_back_go(wb_go),
    .maint_go     (mt_go)
);

bind dw_sh_hold dw_sh_hold_chk u_hold_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .hold_busy        (hd_busy),
    .engine_map_answer(map_rd_valid | ue_hold_req),
    .engine_index_load(ue_sh_pi_ld_en),
    .answer           (sh_map_rd_valid | hd_hold_done),
    .open_words       (hd_open)
);
